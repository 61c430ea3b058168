dv/unit/dllp_tx/ptm_dllp_tx_tb.sv
dv/unit/dllp_tx/ptm_dllp_tx_cover.sv
