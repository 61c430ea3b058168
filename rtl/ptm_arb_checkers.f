rtl/check/ptm_arb_ingress_checker.sv
rtl/check/ptm_arb_flit_tx_checker.sv
rtl/check/ptm_arb_dllp_tx_checker.sv
rtl/check/ptm_arb_rx_checker.sv
rtl/check/ptm_arb_vlink_checker.sv
rtl/check/ptm_arb_ctrl_checker.sv
