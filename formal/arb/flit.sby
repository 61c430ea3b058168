[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top ptm_arb_flit_formal ptm_pkg.sv ptm_arb_pkg.sv ptm_arb_flit_if.sv ptm_arb_cfg_if.sv ptm_arb_msg_if.sv ptm_arb_event_if.sv ptm_arb_ingress.sv ptm_arb_flit_tx.sv ptm_arb_ingress_checker.sv ptm_arb_flit_tx_checker.sv ptm_arb_flit_formal.sv
prep -top ptm_arb_flit_formal

[files]
rtl/pkg/ptm_pkg.sv
rtl/pkg/ptm_arb_pkg.sv
rtl/if/ptm_arb_flit_if.sv
rtl/if/ptm_arb_cfg_if.sv
rtl/if/ptm_arb_msg_if.sv
rtl/if/ptm_arb_event_if.sv
rtl/arb/ptm_arb_ingress.sv
rtl/arb/ptm_arb_flit_tx.sv
rtl/check/ptm_arb_ingress_checker.sv
rtl/check/ptm_arb_flit_tx_checker.sv
formal/arb/ptm_arb_flit_formal.sv
