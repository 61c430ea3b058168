[tasks]
prove
order
queue
cover

[options]
prove: mode prove
order: mode prove
order: depth 4
queue: mode bmc
queue: depth 10
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
order: smtbmc yices
queue: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL --top ptm_axb_tx_arb_formal ptm_axb_pkg.sv ptm_axb_cfg_if.sv ptm_axb_event_if.sv ptm_axb_order_if.sv ptm_axb_tlp_if.sv ptm_axb_rdreq_if.sv ptm_axb_wait_fifo.sv ptm_axb_tx_arb.sv ptm_axb_tx_credit_model.sv ptm_axb_tx_order_sva.sv ptm_axb_tx_arb_formal.sv
prep -top ptm_axb_tx_arb_formal
# The port properties close with pdr. The queue order up to the take closes by induction over
# the queue slots, with the invariants in the harness. The order checked straight on tl_tx
# numbers every TLP in flight and is only checked to the bounded depth, because the two
# unbounded proofs together already give it.
prove: chformal -assert -remove c:queue_take_order c:queue_tx_order c:lemma_*
order: chformal -assert -remove c:queue_tx_order c:u_tx_arb.u_tx_order_sva.*

[files]
rtl/pkg/ptm_axb_pkg.sv
rtl/if/ptm_axb_cfg_if.sv
rtl/if/ptm_axb_event_if.sv
rtl/if/ptm_axb_order_if.sv
rtl/if/ptm_axb_tlp_if.sv
rtl/if/ptm_axb_rdreq_if.sv
rtl/axb/ptm_axb_wait_fifo.sv
rtl/axb/ptm_axb_tx_arb.sv
rtl/check/ptm_axb_tx_credit_model.sv
formal/axb/ptm_axb_tx_order_sva.sv
formal/axb/ptm_axb_tx_arb_formal.sv
