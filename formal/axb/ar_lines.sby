[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 8

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --no-implicit-memories --top ptm_axb_ar_lines_formal ptm_axb_pkg.sv ptm_axb_cfg_if.sv ptm_axb_event_if.sv ptm_axb_order_if.sv ptm_axb_tlp_if.sv ptm_axb_rdreq_if.sv ptm_axb_wait_fifo.sv ptm_axb_ob_read.sv ptm_axb_ar_lines_formal.sv
prep -top ptm_axb_ar_lines_formal

[files]
rtl/pkg/ptm_axb_pkg.sv
rtl/if/ptm_axb_cfg_if.sv
rtl/if/ptm_axb_event_if.sv
rtl/if/ptm_axb_order_if.sv
rtl/if/ptm_axb_tlp_if.sv
rtl/if/ptm_axb_rdreq_if.sv
rtl/axb/ptm_axb_wait_fifo.sv
rtl/axb/ptm_axb_ob_read.sv
formal/axb/ptm_axb_ar_lines_formal.sv
