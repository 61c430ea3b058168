rtl/pkg/ptm_pkg.sv
rtl/pkg/ptm_arb_pkg.sv
rtl/pkg/ptm_apb_pkg.sv
rtl/if/ptm_arb_flit_if.sv
rtl/if/ptm_arb_cfg_if.sv
rtl/if/ptm_arb_msg_if.sv
rtl/if/ptm_arb_event_if.sv
rtl/arb/ptm_arb_map.sv
rtl/arb/ptm_arb_ingress.sv
rtl/arb/ptm_arb_flit_tx.sv
rtl/arb/ptm_arb_dllp_tx.sv
rtl/arb/ptm_arb_rx.sv
rtl/arb/ptm_arb_vlink.sv
rtl/arb/ptm_arb_ctrl.sv
rtl/arb/ptm_stack_arb.sv
