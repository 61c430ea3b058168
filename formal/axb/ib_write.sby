[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL --top ptm_axb_ib_write_formal ptm_axb_pkg.sv ptm_axb_cfg_if.sv ptm_axb_event_if.sv ptm_axb_status_if.sv ptm_axb_order_if.sv ptm_axb_rxw_if.sv ptm_ram_1rw.sv ptm_fifo.sv ptm_axb_linebuf.sv ptm_axb_ib_write.sv ptm_axb_ib_write_formal.sv
prep -top ptm_axb_ib_write_formal
flatten
# The gate waits for room in the W job queue too. We cut that flag loose, so the proof covers
# every order of the W path, and the line buffer and the W beats drop out of the model.
cutpoint w:u_ib_write.job_full
# The record queue is read as a memory with a write port per entry, so we drop its unused bits
# and map it here, before the model is built from it.
opt -full
opt_mem
memory_map
opt -full

[files]
rtl/pkg/ptm_axb_pkg.sv
rtl/if/ptm_axb_cfg_if.sv
rtl/if/ptm_axb_event_if.sv
rtl/if/ptm_axb_status_if.sv
rtl/if/ptm_axb_order_if.sv
rtl/if/ptm_axb_rxw_if.sv
rtl/lib/ptm_ram_1rw.sv
rtl/lib/ptm_fifo.sv
rtl/lib/ptm_axb_linebuf.sv
rtl/axb/ptm_axb_ib_write.sv
formal/axb/ptm_axb_ib_write_formal.sv
