rtl/check/ptm_apb_checker.sv
rtl/check/ptm_axb_ctrl_checker.sv
rtl/check/ptm_axb_ob_read_checker.sv
rtl/check/ptm_axb_rx_parse_checker.sv
rtl/check/ptm_axb_ob_write_checker.sv
rtl/check/ptm_axb_tx_credit_model.sv
rtl/check/ptm_axb_tx_arb_checker.sv
rtl/check/ptm_axb_cpl_rx_checker.sv
rtl/check/ptm_axb_ib_read_checker.sv
rtl/check/ptm_axb_ib_write_checker.sv
rtl/check/ptm_axb_wait_fifo_checker.sv
formal/axb/ptm_axb_tx_order_sva.sv
formal/axb/ptm_axb_ib_write_order_sva.sv
formal/axb/ptm_axb_ib_read_order_sva.sv
formal/axb/ptm_axb_tags_sva.sv
formal/axb/ptm_axb_space_sva.sv
