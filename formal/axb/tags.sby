[tasks]
prove
cover
full
timer

[options]
prove: mode prove
cover: mode cover
cover: depth 12
full: mode bmc
full: depth 22
timer: mode prove
timer: depth 2

[engines]
prove: abc pdr
cover: smtbmc yices
full: abc bmc3
timer: smtbmc yices

[script]
prove:
read_slang -D FORMAL --no-implicit-memories --top ptm_axb_tags_formal -G TAGS=4 ptm_axb_pkg.sv ptm_axb_cpl_tags.sv ptm_axb_tags_formal.sv
prep -top ptm_axb_tags_formal
cover:
read_slang -D FORMAL --no-implicit-memories --top ptm_axb_tags_formal -G TAGS=4 ptm_axb_pkg.sv ptm_axb_cpl_tags.sv ptm_axb_tags_formal.sv
prep -top ptm_axb_tags_formal
full:
read_slang -D FORMAL --no-implicit-memories --top ptm_axb_tags_formal ptm_axb_pkg.sv ptm_axb_cpl_tags.sv ptm_axb_tags_formal.sv
prep -top ptm_axb_tags_formal
timer:
read_slang -D FORMAL --no-implicit-memories --top ptm_axb_tags_timer_formal ptm_axb_pkg.sv ptm_axb_cpl_tags.sv ptm_axb_tags_timer_formal.sv
prep -top ptm_axb_tags_timer_formal
--

[files]
rtl/pkg/ptm_axb_pkg.sv
rtl/axb/ptm_axb_cpl_tags.sv
formal/axb/ptm_axb_tags_formal.sv
formal/axb/ptm_axb_tags_timer_formal.sv
