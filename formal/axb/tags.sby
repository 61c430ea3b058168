[tasks]
bounded
cover

[options]
bounded: mode bmc
bounded: depth 22
cover: mode cover
cover: depth 24

[engines]
bounded: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL --no-implicit-memories --top ptm_axb_tags_formal ptm_axb_pkg.sv ptm_axb_cpl_tags.sv ptm_axb_tags_formal.sv
prep -top ptm_axb_tags_formal

[files]
rtl/pkg/ptm_axb_pkg.sv
rtl/axb/ptm_axb_cpl_tags.sv
formal/axb/ptm_axb_tags_formal.sv
