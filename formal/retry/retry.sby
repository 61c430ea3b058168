[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top ptm_retry_formal ptm_pkg.sv ptm_crc_pkg.sv ptm_ingress_if.sv ptm_txbeat_if.sv ptm_pick_if.sv ptm_ack_if.sv ptm_rxflit_if.sv ptm_ctrl_if.sv ptm_event_if.sv ptm_ram_1rw.sv ptm_fifo.sv ptm_retry.sv ptm_retry_formal.sv
prep -top ptm_retry_formal

[files]
rtl/pkg/ptm_pkg.sv
rtl/pkg/ptm_crc_pkg.sv
rtl/if/ptm_ingress_if.sv
rtl/if/ptm_txbeat_if.sv
rtl/if/ptm_pick_if.sv
rtl/if/ptm_ack_if.sv
rtl/if/ptm_rxflit_if.sv
rtl/if/ptm_ctrl_if.sv
rtl/if/ptm_event_if.sv
rtl/lib/ptm_ram_1rw.sv
rtl/lib/ptm_fifo.sv
rtl/core/ptm_retry.sv
formal/retry/ptm_retry_formal.sv
