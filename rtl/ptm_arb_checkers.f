rtl/check/ptm_apb_checker.sv
rtl/check/ptm_arb_ingress_checker.sv
rtl/check/ptm_arb_flit_tx_checker.sv
rtl/check/ptm_arb_dllp_tx_checker.sv
rtl/check/ptm_arb_rx_checker.sv
rtl/check/ptm_arb_vlink_checker.sv
rtl/check/ptm_arb_ctrl_checker.sv
formal/arb/ptm_arb_flit_order_sva.sv
formal/arb/ptm_arb_dllp_order_sva.sv
