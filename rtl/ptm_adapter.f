rtl/pkg/ptm_pkg.sv
rtl/pkg/ptm_crc_pkg.sv
rtl/pkg/ptm_crc_block_pkg.sv
rtl/pkg/ptm_apb_pkg.sv
rtl/if/ptm_ingress_if.sv
rtl/if/ptm_txbeat_if.sv
rtl/if/ptm_pick_if.sv
rtl/if/ptm_ack_if.sv
rtl/if/ptm_rxflit_if.sv
rtl/if/ptm_ctrl_if.sv
rtl/if/ptm_event_if.sv
rtl/lib/ptm_ram_1rw.sv
rtl/lib/ptm_fifo.sv
rtl/lib/ptm_dllp_classify.sv
rtl/core/ptm_fdi_tx.sv
rtl/core/ptm_dllp_slots.sv
rtl/core/ptm_dllp_tx.sv
rtl/core/ptm_retry.sv
rtl/core/ptm_rdi_tx.sv
rtl/core/ptm_rdi_rx.sv
rtl/core/ptm_dlp_rx.sv
rtl/core/ptm_ctrl.sv
rtl/core/ptm_adapter.sv
