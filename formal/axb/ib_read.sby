[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
# yices does not finish the induction step over the sixteen queue entries in the time we have,
# and bitwuzla takes seconds.
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D FORMAL --top ptm_axb_ib_read_formal ptm_axb_pkg.sv ptm_axb_cfg_if.sv ptm_axb_event_if.sv ptm_axb_status_if.sv ptm_axb_order_if.sv ptm_axb_np_if.sv ptm_axb_tlp_if.sv ptm_ram_1rw.sv ptm_fifo.sv ptm_axb_linebuf.sv ptm_axb_wait_fifo.sv ptm_axb_ib_read.sv ptm_axb_ib_read_formal.sv
prep -top ptm_axb_ib_read_formal
flatten
# A read also waits for its lines in the completion buffer and for a job slot. We cut both flags
# loose, so the proof covers every order of R and of the completions, and that part of the unit
# drops out of the model.
cutpoint w:u_ib_read.space_ok w:u_ib_read.job_room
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
rtl/if/ptm_axb_np_if.sv
rtl/if/ptm_axb_tlp_if.sv
rtl/lib/ptm_ram_1rw.sv
rtl/lib/ptm_fifo.sv
rtl/lib/ptm_axb_linebuf.sv
rtl/axb/ptm_axb_wait_fifo.sv
rtl/axb/ptm_axb_ib_read.sv
formal/axb/ptm_axb_ib_read_formal.sv
