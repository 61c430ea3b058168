[tasks]
bounded
cover

[options]
bounded: mode bmc
bounded: depth 12
cover: mode cover
cover: depth 12

[engines]
bounded: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL --no-implicit-memories --top ptm_axb_space_formal ptm_axb_pkg.sv ptm_axb_cfg_if.sv ptm_axb_event_if.sv ptm_axb_status_if.sv ptm_axb_order_if.sv ptm_axb_rdreq_if.sv ptm_axb_rxc_if.sv ptm_ram_1rw.sv ptm_fifo.sv ptm_axb_linebuf.sv ptm_axb_cpl_tags.sv ptm_axb_cpl_slots.sv ptm_axb_cpl_rd.sv ptm_axb_cpl_rx.sv ptm_axb_space_formal.sv
prep -top ptm_axb_space_formal

[files]
rtl/pkg/ptm_axb_pkg.sv
rtl/if/ptm_axb_cfg_if.sv
rtl/if/ptm_axb_event_if.sv
rtl/if/ptm_axb_status_if.sv
rtl/if/ptm_axb_order_if.sv
rtl/if/ptm_axb_rdreq_if.sv
rtl/if/ptm_axb_rxc_if.sv
rtl/lib/ptm_ram_1rw.sv
rtl/lib/ptm_fifo.sv
rtl/lib/ptm_axb_linebuf.sv
rtl/axb/ptm_axb_cpl_tags.sv
rtl/axb/ptm_axb_cpl_slots.sv
rtl/axb/ptm_axb_cpl_rd.sv
rtl/axb/ptm_axb_cpl_rx.sv
formal/axb/ptm_axb_space_formal.sv
