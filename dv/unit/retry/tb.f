formal/retry/ptm_retry_order_sva.sv
dv/unit/retry/ptm_retry_tb.sv
dv/unit/retry/ptm_retry_cover.sv
