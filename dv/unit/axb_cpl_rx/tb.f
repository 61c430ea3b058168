rtl/pkg/ptm_axb_pkg.sv
rtl/if/ptm_axb_cfg_if.sv
rtl/if/ptm_axb_event_if.sv
rtl/if/ptm_axb_status_if.sv
rtl/if/ptm_axb_order_if.sv
rtl/if/ptm_axb_rdreq_if.sv
rtl/if/ptm_axb_rxc_if.sv
rtl/lib/ptm_axb_linebuf.sv
rtl/axb/ptm_axb_cpl_tags.sv
rtl/axb/ptm_axb_cpl_slots.sv
rtl/axb/ptm_axb_cpl_rd.sv
rtl/axb/ptm_axb_cpl_rx.sv
rtl/check/ptm_axb_cpl_rx_checker.sv
dv/unit/axb_cpl_rx/ptm_axb_cpl_rx_tb.sv
