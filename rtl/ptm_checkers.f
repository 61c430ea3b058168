rtl/check/ptm_apb_checker.sv
rtl/check/ptm_ctrl_checker.sv
rtl/check/ptm_dllp_tx_checker.sv
rtl/check/ptm_dlp_rx_checker.sv
rtl/check/ptm_fdi_tx_checker.sv
rtl/check/ptm_fifo_checker.sv
rtl/check/ptm_rdi_rx_checker.sv
rtl/check/ptm_rdi_tx_checker.sv
rtl/check/ptm_retry_checker.sv
