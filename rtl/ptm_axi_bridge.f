rtl/pkg/ptm_axb_pkg.sv
rtl/pkg/ptm_apb_pkg.sv
rtl/if/ptm_axb_cfg_if.sv
rtl/if/ptm_axb_event_if.sv
rtl/if/ptm_axb_status_if.sv
rtl/if/ptm_axb_order_if.sv
rtl/if/ptm_axb_tlp_if.sv
rtl/if/ptm_axb_rdreq_if.sv
rtl/if/ptm_axb_rxw_if.sv
rtl/if/ptm_axb_np_if.sv
rtl/if/ptm_axb_rxc_if.sv
rtl/lib/ptm_ram_1rw.sv
rtl/lib/ptm_fifo.sv
rtl/lib/ptm_axb_linebuf.sv
rtl/axb/ptm_axb_wait_fifo.sv
rtl/axb/ptm_axb_ob_write_src.sv
rtl/axb/ptm_axb_ob_write.sv
rtl/axb/ptm_axb_ob_read.sv
rtl/axb/ptm_axb_cpl_tags.sv
rtl/axb/ptm_axb_cpl_slots.sv
rtl/axb/ptm_axb_cpl_rd.sv
rtl/axb/ptm_axb_cpl_rx.sv
rtl/axb/ptm_axb_rx_parse.sv
rtl/axb/ptm_axb_ib_write.sv
rtl/axb/ptm_axb_ib_read.sv
rtl/axb/ptm_axb_tx_arb.sv
rtl/axb/ptm_axb_ctrl.sv
rtl/axb/ptm_axi_bridge.sv
