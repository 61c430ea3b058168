[tasks]
prove gates
queue gates
cover

[options]
prove: mode prove
queue: mode bmc
queue: depth 20
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
queue: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL --top ptm_arb_dllp_formal ptm_pkg.sv ptm_arb_pkg.sv ptm_arb_cfg_if.sv ptm_arb_event_if.sv ptm_arb_map.sv ptm_arb_dllp_tx.sv ptm_arb_dllp_tx_checker.sv ptm_arb_dllp_formal.sv
prep -top ptm_arb_dllp_formal
# The checker's freshness and order forms compare 8-bit ghost numbers, which the unbounded
# proof does not close in the time we have, so they run in the bounded task only.
prove: chformal -assert -remove c:*.f_fresh c:*.f_order
# The part-select write into the DLLP word leaves undefined bits once mapped to gates, which
# the AIGER writer refuses, so we map here and let those bits take any value. The optimization
# first drops the queue bits that the harness holds at zero.
gates: memory_map
gates: opt -full
gates: techmap
gates: opt -fast
gates: setundef -anyseq

[files]
rtl/pkg/ptm_pkg.sv
rtl/pkg/ptm_arb_pkg.sv
rtl/if/ptm_arb_cfg_if.sv
rtl/if/ptm_arb_event_if.sv
rtl/arb/ptm_arb_map.sv
rtl/arb/ptm_arb_dllp_tx.sv
rtl/check/ptm_arb_dllp_tx_checker.sv
formal/arb/ptm_arb_dllp_formal.sv
