# Patmos-D2D

Patmos-D2D is the link layer of a die-to-die adapter for 256-byte PCIe and
CXL.io flits, written in SystemVerilog for ASAP7 at 360 MHz. It sits between
the protocol layer (FDI) and the physical layer (RDI) with a 128-byte beat in
each direction. It keeps every flit in a 64-entry retry buffer until the far
adapter acknowledges it, replays go-back-N under CRC-32, inserts DLLPs from 16
slots into whichever flit leaves next, and hands each received flit to the
protocol layer exactly once and in order. The flit layout, the CRC and the
DLLP classification are the house's own, and the block claims no UCIe
conformance.

```
            FDI (protocol layer)                              RDI (physical layer)
 fdi_lp_data ──► ptm_fdi_tx ──► ptm_retry ─────────► ptm_rdi_tx ──► rdi_lp_data
 fdi_lp_dllp ──► ptm_dllp_tx    (arbiter, 2 x 64 x 1024   (CRC-32, output FIFO,
 fdi_pl_nio_req ◄──┘  │          retry SRAM, seq, ack)     late DLP pick) ◄── rdi_pl_trdy
                      └── DLLP pick ──────────────────────────┘
                                    ▲ ack / Nak
 fdi_pl_data ◄── ptm_dlp_rx ◄────── ptm_rdi_rx ◄───────────────────────── rdi_pl_data
 fdi_pl_dllp ◄──┘ (holds,           (CRC check, sequence window,
                   serializer)        Nak scheduling)
                 ptm_ctrl: APB registers, classification table, timers, counters,
                 error log, irq, link-state sequencing (rdi_pl_state_sts / rdi_lp_state_req)
```

The repository also holds the first companion block, the two-stack arbiter
`ptm_stack_arb`. It sits on FDI in front of one adapter and lets two
protocol stacks share it. Each stack sees the adapter's own FDI, the two
stacks' flits are interleaved a whole flit at a time under a weighted round
robin, their DLLPs are rewritten through a map table into codes of their own
and merged, and each stack has a virtual link state that the two ends agree
on with message flits in the adapter's reliable stream. An arbiter at each
end of the link splits the traffic again. The arbiter has its own top, file
list (`rtl/ptm_stack_arb.f`), part of the specification, register header
(`sw/ptm_arb_regs.h`), tests and sign-off, and the adapter is unchanged.

```
 stack 0 FDI (s0_*) ──► ptm_arb_ingress ─┐                      ┌──► ad_lp_data ──► adapter FDI
 stack 1 FDI (s1_*) ──► ptm_arb_ingress ─┴─► ptm_arb_flit_tx ───┘      (ptm_adapter fdi_*)
                                             (messages first, WRR,  ◄── ad_pl_trdy
                                              stack bits, output register)
 s0/s1 lp_dllp ──► ptm_arb_dllp_tx (deserialize, map, queue of 4 per stack, merge) ──► ad_lp_dllp
 s0/s1 pl_data, pl_dllp ◄── ptm_arb_rx (route by stack bit, messages out, restore) ◄── ad_pl_data, ad_pl_dllp
                  ptm_arb_ctrl: APB registers, enables, weights, map rows, counters, irq,
                  ptm_arb_vlink per stack (ACTIVE/RESET handshake)
```

The second companion block, the PCIe-to-AXI bridge `ptm_axi_bridge`, sits
above a protocol stack's transaction layer, on its TLP interface, and
connects it to an AXI4 fabric in both directions. Outbound, AXI reads and
writes from the die's masters become MRd and MWr TLPs and the completions
return on R. Inbound, memory requests from the link are issued on an AXI4
master port and read data goes back as completions. Its main job is PCIe
transaction ordering across AXI's independent read and write channels. It
needs neither the adapter nor the arbiter and has its own file list
(`rtl/ptm_axi_bridge.f`), part of the specification, register header
(`sw/ptm_axb_regs.h`) and tests.

```
 s_axi AW/W ──► ptm_axb_ob_write (windows, cuts, posted buffer) ──► P ──┐
 s_axi AR   ──► ptm_axb_ob_read  (windows, MRd split, tags, space) ► NP ──┼─► ptm_axb_tx_arb ──► tl_tx
 s_axi R/B  ◄── ptm_axb_cpl_rx   (tag table, completion buffer, gate) ◄─┐│   (ordering, credits)
                                   ptm_axb_ib_read ──────────────► Cpl ─┼┘
 tl_rx ──► ptm_axb_rx_parse ──► ptm_axb_ib_write (posted buffer, window wait) ──► m_axi AW/W/B
           (checks, credits)──► ptm_axb_ib_read  (NP queue, read gate, CplD) ──► m_axi AR/R
                            └─► ptm_axb_cpl_rx
           ptm_axb_ctrl: APB registers, windows, MPS/MRRS/RCB, timeout, counters, error log, irq
```

## Release

This is release 1.0. Every feature of the requirements is built, wired into
`ptm_adapter` and tested at the top level against the reference model, and
no known data corruption or hang stands. Its sign-off passed: the whole
adapter is laid out at both corners with no negative slack and no router DRC
violation (`make pnr`), the routed netlist is proved equal to the RTL
(`make equiv`), and the synthesized netlist passes the gate-level runs
(`make gls`). One target is missed: at `DLLP_W` 32 a few accepted
Update_FCs take a third flit while another DLLP is already waiting. That,
the layout's hold buffers and the other open points are listed in
`doc/known_issues.rst`.

The two-stack arbiter is at its release 1.0. Every feature of its plan is
built, wired into `ptm_stack_arb` and tested against its reference model in
the standalone bench and in the looped system with two adapters, and no
known data corruption or hang stands. Its sign-off passed: the whole arbiter
is laid out at both corners with no negative slack and no router DRC
violation (`make pnr BLOCK=arb`), its routed netlist is proved equal to its
RTL (`make equiv BLOCK=arb`), and its synthesized netlist passes the
gate-level runs (`make gls BLOCK=arb`). Its open points, among them its
size against the plan and a full layout core, are in the arbiter's section
of `doc/known_issues.rst`.

The bridge is not released yet. Its units are built, wired into
`ptm_axi_bridge` and tested in its standalone and looped benches, and its
layout sign-off passed (`make pnr BLOCK=axb`, `make equiv BLOCK=axb`, `make
gls BLOCK=axb`), and `make formal` proves its ordering, tags and buffer space,
some of it only to a bounded depth. Its coverage is still to come (see the
bridge's section of `doc/known_issues.rst`).

## Features

- Flat FDI, RDI and APB ports, one clock and one synchronous reset, and a
  `DLLP_W` parameter of 16 or 32.
- Retry buffer of two 64 x 1024 banks behind a RAM wrapper, which maps each
  bank onto four ASAP7 `fakeram7_64x256` macros. The arbiter takes a pending
  replay first, then a new flit, then a NOP flit.
- Go-back-N replay on Nak or timeout, with 8-bit sequence numbers and a
  piggybacked cumulative ack in every flit. A Nak run or a run of receive-side
  Nak retries requests Retrain.
- CRC-32 (IEEE 802.3, as zlib's `crc32`) over bytes 0 to 251. The CRC is
  computed without the DLP, so the DLLP is picked as beat 0 loads the RDI
  output register and the CRC is patched in beat 1.
- DLLP store with 16 slots, stale replacement and oldest-first order. DLP
  receive holds feed a `fdi_pl_dllp` serializer with no gap between DLLPs.
  Both sides use a 32-row classification table, with rows 0 to 15 for DLLPs
  and rows 16 to 31 for Optimized_Update_FCs.
- Ack delay, Nak retry, replay timeout and DLLP refresh periods and the
  Nak-run threshold in registers, each with a rule exact to the clock edge at
  the ports. A value of 0 turns a timer or the Retrain request off, and 0
  for the ack delay sends an owed ack without waiting.
- Flit_Marker handling in standard and latency-optimized modes. Every bad
  input from either side has a defined action, a counter, a sticky error bit
  and an entry in the first-error log, and none of them hangs the link.
- APB register map with a C header, `sw/ptm_regs.h`, that the testbench
  includes.

The arbiter adds:

- Two flat stack-side FDIs (`s0_*`, `s1_*`) with the adapter's signal
  names, the adapter's FDI (`ad_*`), APB and `irq`, on the adapter's clock
  and reset.
- A buffer of two flits per stack and a weighted round robin over complete
  flits with weights of 1 to 15, which starts a flit every two cycles from
  one stack or both with no gap between stacks. Byte 0 bits 7 and 6 carry
  the stack and mark message flits on the link.
- A map table of 8 rows that rewrites byte 0 of each stack's DLLPs on the
  way out and restores it on the way in, a queue of four DLLPs per stack
  that replaces only its newest entry in place, and a round-robin merge at
  the adapter's full `lp_dllp` rate.
- A virtual link state per stack, agreed with the far end through ACTIVE
  and RESET message flits, so that one stack can be disabled or reset while
  the other runs on. The handshake was model-checked before its RTL.
- Receive routing that never hands a stack a lone beat 0, per-stack
  `pl_dllp` serializers, and `pl_nio_req` passed to the Active stacks.
- A defined action, a counter and a sticky error bit for every bad input,
  and map writes refused with `pslverr` while a named stack is Active.

The bridge adds:

- Flat AXI4 slave (`s_axi_*`) and master (`m_axi_*`) ports with 256-bit data
  and 48-bit addresses, the transaction layer's TLP ports (`tl_tx_*`,
  `tl_rx_*`) with transmit credit limits and receive credit returns, APB and
  `irq`, on one clock and one synchronous reset.
- Four outbound and four inbound address windows of 4 KB to 2^47 bytes that
  translate by replacing the upper address bits, with RO and No Snoop per
  outbound window.
- Outbound writes cut into MWr TLPs at 4 KB, at MPS and wherever the
  strobes break PCIe's byte-enable rules, so that every strobed byte is
  written exactly once, with narrow and unaligned INCR bursts. B returns in
  AW order once the burst's TLPs are queued.
- Outbound reads split at 4 KB and MRRS, 32 tags handed out in FIFO order,
  completion space reserved before each MRd, completion checks, R in AR
  order, a completion timeout with quarantine of the timed-out tag.
- Inbound writes issued as Device non-bufferable bursts with one AWID, in
  order, with a wait for every B before a write to another window; inbound
  reads held until every earlier posted write has its B, and completions
  cut at RCB and MPS.
- PCIe ordering on `tl_tx` (P never waits; NP and Cpl without RO after
  every earlier P; Cpl may pass NP) and on AXI R (a completion's data after
  every earlier inbound write's B unless RO), with credit gating and a round
  robin among the classes that may go.
- Link down and up with discards, SLVERR for outstanding reads, and
  `tl_rx_buffers_empty` guarding the fixed initial credits of the next
  session. Every bad input has a defined action, a counter and an error
  class, and TLP errors go to a first-error log.
- Ten 64 x 256 macros behind the RAM wrapper, two banks each buffer split
  by line parity with a one-line write skid.
- The ordering model-checked in Murphi before its RTL
  (`model/ptm_axb_order.m`).

The specification is in `doc/interface.rst` (the arbiter in its section
"Two-stack arbiter", the bridge in "PCIe-to-AXI bridge"), the
microarchitecture in
`doc/architecture.rst`, the design review in `doc/design_review.rst`, the
test plan with its cover points in `doc/test_plan.rst` and the open points in
`doc/known_issues.rst`.

## Measured results

### Adapter

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Throughput, error-free, RTT 100, a DLLP offered every flit | at least 0.98 flits per two cycles each way | 1.0000 each way at `DLLP_W` 16 and 32, no DLLP dropped | `make test TEST=throughput`, `TEST=throughput_w32` |
| Goodput at a flit error rate of 1e-3, RTT 100 | at least 85% of the error-free figure | 95.0% A to B and 94.7% B to A (seed 3), nothing lost, duplicated or reordered | `make test TEST=replay_storm SEED=3 BER=1e-3 RTT=100` |
| FDI-to-RDI latency per beat, no replay | at most 6 cycles | 4 back to back, 5 after idle with an ack owed | `make test TEST=latency` |
| RDI-to-FDI latency per beat, no replay | at most 6 cycles | 4 | `make test TEST=latency` |
| Accepted Update_FC on the wire | within two flits | `DLLP_W` 16: none of 8,060 took more than two flits, at most 2. `DLLP_W` 32: 18 of 8,061 took a third flit, at most 3, so the target is missed there (see the known issues) | `make test TEST=throughput`, `TEST=throughput_w32` |
| Line and branch coverage of `rtl/core` and `rtl/lib` | 90% each | 99.9% lines, 98.9% branches | `make coverage` |
| Cover points of the test plan | every row hit by the tests it names | the adapter's 98 rows, all hit by the tests they name; 173 cover properties of both blocks, all hit | `make coverage` |
| Replay ordering at 4 entries and 3-bit sequences | proved | proved unbounded (abc pdr) | `make formal` |
| Link protocol and transmit pipeline models | no error, each under five minutes | no error: 5,481,013 and 411,699 states, 113 s and 167 s on a machine busy with other runs | `make model` |
| Planted one-line faults (deliberate test bugs on copies of the RTL) | 30 caught, at most two waived | 29 of the 30 drawn caught, 1 waived with its reason; the one placed by hand on the receive Nak retry run (m97) caught | `make mutants` |
| Full adapter synthesized for the ASAP7 slow corner | 2.78 ns | 102,151 cells (25,058 registers, 8 macros), met with 135 ps to spare by synthesis's layout estimate (the reset is timed from the clock tree on) | `make synth` |
| Layout of the whole adapter: cells and area | hold buffers a few percent of the cells; core at most 75% full after repair | 116,723 standard cells, 3,702 of them (3.2%) hold buffers (tap and fill cells not counted), and 8 macros, 29,341 µm² of cells, taps and macros in a 39,855 µm² core, 73.6% utilization | `make pnr` |
| Layout: worst setup slack after routing, slow (WC) and fast (BC) corner, every input driven through a BUFx2 and every output loaded with 4 fF | no negative slack at 2.78 ns | WC 558.4 ps, BC 661.7 ps | `make pnr` |
| Layout: worst hold slack after routing | no negative slack | WC 15.1 ps, BC 5.8 ps; the retry macros are timed at both corners with the platform's one typical view of them, so the BC figure, which is on a register into a macro input, rests on typical macro timing (see the known issues) | `make pnr` |
| Layout: routing | every net routed, no router DRC violation | every net routed, 0 DRC violations | `make pnr` |
| Routed netlist against the RTL, the macros compared at their pins | proved equal | proved equal (the checker's exit 0) | `make equiv` |
| Synthesized netlist from X, with the cell models | every control output known from the first cycle after `rst_n` rises; one top-level test passes | every control output known in the 200 cycles checked; `replay_storm_macro` passes, goodput 95.5% A to B and 94.2% B to A | `make gls` |

### Two-stack arbiter

Each figure is from the named test at seed 1 unless the command gives
another seed. A latency is counted from the cycle a beat is on one port to
the cycle it is on the other.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Adapter-side throughput | at least 0.98 flits per two cycles, from one stack and from both | 1.000 from stack 0 alone and from both | `make test TEST=arb_throughput_one`, `TEST=arb_throughput_both` |
| Shares with both stacks saturated, 12,000 flits | within 1% of weight / (sum of weights) | 0.5000, 0.7500 and 0.9375 for stack 0 at 1:1, 3:1 and 15:1, exact | `make test TEST=arb_share_1_1`, `TEST=arb_share_3_1`, `TEST=arb_share_15_1` |
| Longest wait of a complete flit | the specification's bound (the other stack's weight) | 1, 3 and 15 flits of the other stack at 1:1, 3:1 and 15:1 | the same tests |
| Latency per beat, no contention, adapter ready | at most 2 cycles each way | 2 cycles on transmit and 2 on receive | `make test TEST=arb_latency` |
| Latency of a DLLP | at most 2 cycles plus its beats each way | transmit 4 at `DLLP_W` 16 and 3 at 32, receive 3 and 2 | `make test TEST=arb_latency`, `TEST=arb_latency_w32` |
| DLLPs dropped with both stacks offering one per 32 / `DLLP_W` cycles | none | none of 5,000 at `DLLP_W` 16 and none of 10,000 at 32 | `make test TEST=arb_dllp_rate`, `TEST=arb_dllp_rate_w32` |
| Replaceable DLLPs | never sent older than one the arbiter accepted from that stack | checked on every DLLP by the scoreboard and the queue checker; 721 replacements, 20 of them in the cycle the entry was taken, none stale | `make test TEST=arb_dllp_replace`, `TEST=stack_dllp_fresh` |
| Looped system at a flit error rate of 1e-3, RTT 100: each stack's goodput | at least 85% of its error-free figure, nothing lost, duplicated, reordered or misrouted | 96.1% A to B and 93.5% B to A for each stack (seed 3), every flit and DLLP checked | `make test TEST=stack_storm SEED=3 BER=1e-3 RTT=100` |
| The same while stack 1 is disabled and re-enabled at one end | stack 0 at least 85% | stack 0 103.9% A to B and 100.4% B to A (it takes stack 1's share while stack 1 is off), seed 3 | `make test TEST=stack_storm_toggle SEED=3 BER=1e-3 RTT=100` |
| Planted one-line faults in the arbiter (deliberate test bugs on copies of the RTL) | 30 caught, at most two waived | 30 of 30 caught | `make mutants` |
| Port ownership, per-stack order and start bound of the flit path; DLLP queue order | proved | proved unbounded (abc pdr) at 40-bit flit beats and 16-bit DLLP beats, every weight pair 1 to 15; the queue checker's freshness forms bounded at depth 20 | `make formal` |
| Line and branch coverage of `rtl/arb` | 90% each | 99.8% lines (443 of 444), 99.5% branches (195 of 196); one exclusion with its reason | `make coverage` |
| Cover points of the arbiter's test plan rows | every row hit by the tests it names | 65 rows on 59 cover points, all hit by the tests they name | `make coverage` |
| Per-stack handshake model | no error, under five minutes | no error, 3,957,244 states, 25 s | `make model` |
| Whole arbiter synthesized for the ASAP7 slow corner | 2.78 ns | 52,339 cells (14,488 registers, no macros), met with 167 ps to spare by synthesis's layout estimate (the reset is timed from the clock tree on) | `make synth BLOCK=arb` |
| Layout of the whole arbiter: cells and area | core at most 75% full after repair | 61,120 standard cells, 31 of them hold buffers (tap and fill cells not counted), 8,374.7 µm² of cells and taps in an 11,687.3 µm² core, 71.7% utilization | `make pnr BLOCK=arb` |
| Arbiter layout: worst setup slack after routing, slow (WC) and fast (BC) corner, every input driven through a BUFx2 and every output loaded with 4 fF | no negative slack at 2.78 ns | WC 450.2 ps, BC 668.6 ps | `make pnr BLOCK=arb` |
| Arbiter layout: worst hold slack after routing | no negative slack | WC 38.2 ps, BC 7.9 ps | `make pnr BLOCK=arb` |
| Arbiter layout: routing | every net routed, no router DRC violation | every net routed, 0 DRC violations | `make pnr BLOCK=arb` |
| Arbiter's routed netlist against its RTL | proved equal | proved equal (the checker's exit 0) | `make equiv BLOCK=arb` |
| Arbiter's synthesized netlist from X, with the cell models | every control output known from the first cycle after `rst_n` rises; one standalone test passes | every control output known in the 200 cycles checked, through both stacks reaching Active over a looped-back adapter; `arb_smoke` passes | `make gls BLOCK=arb` |

### PCIe-to-AXI bridge

Each figure is from the named test at seed 1 unless the command gives
another seed. A latency is counted from the edge at which the first beat
transfers to the first edge that samples the resulting beat valid.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Outbound writes, 256-byte aligned bursts, MPS 256, infinite credits | at least 0.95 payload beats per cycle on `tl_tx` | 1.0000 | `make test TEST=axb_perf_ob_write` |
| Outbound reads, 256-byte bursts, MRRS 256, completer latency 100, completions of 64 bytes | at least 0.95 R beats per cycle | 1.0000 | `make test TEST=axb_perf_ob_read` |
| Inbound writes, 256-byte MWr at full rate, B latency 50 | at least 0.95 W beats per cycle | 1.0000 | `make test TEST=axb_perf_ib_write` |
| Inbound reads, 256-byte MRd, AXI read latency 50 | at least 0.9 CplD payload beats per cycle | 1.0000 | `make test TEST=axb_perf_ib_read` |
| All four at once | at least 0.9 summed on `tl_tx`, MWr and CplD each at least 0.4, `tl_rx` drained at full rate | 0.9667 summed (MWr 0.5335, CplD 0.4332), `tl_rx` 1.0000 beats per cycle taken | `make test TEST=axb_perf_mixed` |
| Latency: AR to MRd `sop`, last W beat (or its AW where that comes later) to MWr `sop`, `tl_rx` `eop` to AWVALID and to ARVALID, final completion beat to RVALID, R beat completing a CplD to its `sop` | at most 4 cycles each | 4, 4, 3, 3, 4 and 3; the write latency is 4 for bursts of 1, 2 and 8 beats with W from 3 cycles before its AW to 5 cycles after, and held W beats are taken back to back | `make test TEST=axb_latency`, `TEST=axb_latency_w_order` |
| Looped storm of two bridges, RTT 100 | every transaction once, in order where PCIe requires it, every read seeing every write ordered before it, at least 20,000 transactions | 20,015 AXI transactions, 8,423,817 ordering checks over 851,997 DWs read, none failed; 0.40 payload beats per cycle on each link direction (seed 3) | `make test TEST=axb_loop_storm SEED=3 RTT=100` |
| Ordering model | no error, under five minutes | no error, 2,876,842 states, 127 s | `make model` |
| Bridge's ordering, tag and buffer proofs | proved; a bounded proof states its depth | unbounded (abc pdr or induction): the `tl_tx` take order, cuts, eligibility, credits and round-robin bound of the transmit arbiter, its queue order up to the take, the inbound AW window gate and AR read gate, the AR descriptors' buffer lines, and the tag table at 4 tags with its timeout tick at full width. Bounded (abc bmc3): the queue order seen on `tl_tx` to 10 cycles, the completion buffer space to 12 and the tag table at 32 tags to 22 | `make formal` |
| Planted one-line faults in the bridge (deliberate test bugs on copies of the RTL) | 30 caught, at most two waived | 27 caught, 2 proved equivalent by synthesizing the mutated copy and checking it against the RTL (`dv/mutants/equiv.sh`, outside CI), 1 waived with its reason | `make mutants` |
| Whole bridge synthesized for the ASAP7 slow corner | 2.78 ns; about 50,000 cells besides ten macros | 131,251 cells (31,883 registers), met with 4 ps to spare by synthesis's layout estimate; the cell count is missed (see the known issues) | `make synth BLOCK=axb` |
| Layout of the whole bridge: cells and area | core at most 75% full after repair | 142,827 standard cells, 2,152 of them (1.5%) hold buffers (tap and fill cells not counted), and 10 macros, 35,863 µm² of cells, taps and macros in a 57,627 µm² core, 62.2% utilization | `make pnr BLOCK=axb` |
| Bridge layout: worst setup slack after routing, slow (WC) and fast (BC) corner, every input driven through a BUFx2 and every output loaded with 4 fF | no negative slack at 2.78 ns | WC 233.5 ps, BC 523.0 ps | `make pnr BLOCK=axb` |
| Bridge layout: worst hold slack after routing | no negative slack | WC 27.8 ps, BC 11.0 ps; the macros are timed at both corners with the platform's one typical view of them (see the known issues) | `make pnr BLOCK=axb` |
| Bridge layout: routing | every net routed, no router DRC violation | every net routed, 0 DRC violations | `make pnr BLOCK=axb` |
| Bridge's routed netlist against its RTL, the macros compared at their pins | proved equal | proved equal (the checker's exit 0) | `make equiv BLOCK=axb` |
| Bridge's synthesized netlist from X, with the cell models | every control output known from the first cycle after `rst_n` rises; one standalone test passes | every control output known in the 200 cycles checked, with an MWr, an MRd and its CplD looped through the transaction layer; `axb_smoke` passes | `make gls BLOCK=axb` |

## Running

```
make lint      # Verilator -Wall and slang, DLLP_W 16 and 32
make test      # the adapter's top-level and unit lists, the arbiter's and the bridge's standalone and looped lists
make elab      # synthesis lint: no latch, loop, undriven or multiply driven net
make coverage  # line and branch coverage in Verilator
make formal    # replay-ordering proof, the arbiter's flit and DLLP proofs, the bridge's order, tag and buffer proofs
make model     # the four Murphi protocol models (outside CI)
make synth     # synthesis of the adapter, the arbiter and the bridge at the slow corner (outside CI)
make pnr       # layout of the whole adapter, then of the whole arbiter, at both corners (outside CI)
make equiv     # the routed netlists of the last make pnr against the RTL (outside CI)
make gls       # gate-level runs of the synthesized netlists (outside CI)
make mutants   # planted one-line faults against their tests
make test TEST=replay_storm SEED=3 BER=1e-3 RTT=100
make test TEST=stack_storm SEED=3 BER=1e-3 RTT=100
make pnr BLOCK=arb
make test TEST=axb_loop_storm SEED=3 RTT=100
make synth BLOCK=axb
```

`make test` prints one line per test and closes with the pass and fail count.
A single run (`TEST=`) prints the measurements, every replay and the counters
read back over APB. CI runs `.ci/run`, which installs the Debian packages the
build uses and calls `make lint test elab coverage formal mutants`.

`make synth`, `make pnr`, `make equiv` and `make gls` run outside CI. Each
takes the adapter, the arbiter and the bridge in turn, and `BLOCK=adapter`,
`BLOCK=arb` or `BLOCK=axb` takes one of them. `make pnr` synthesizes each
block and lays it out whole, not unit by unit, in the stock
OpenROAD-flow-scripts flow for asap7, the adapter from `syn/config.mk` and
`syn/constraints.sdc`, and the arbiter and the bridge from the files of the
same names in `syn/arb/` and `syn/axb/`. The layouts run one after the
other. Every input is driven through a BUFx2 and every output is loaded
with 4 fF. Until the clock tree is built, the port delays count from an ideal
virtual clock. From then on they count from the clock's arrival at the
register of median insertion delay (`syn/port_delays.tcl`), so at each corner
the blocks on either side are taken to launch and sample through a tree like
this one. Each layout closes with `syn/pnr_report.py`, which prints the
figures above from the flow's reports and fails on a missing report, an
unreadable line or a missed figure. The equivalence checks are a target of
their own and take the routed netlists that the last `make pnr` left.
`make gls` runs the synthesized netlists from X with the platform's cell
models and the project's macro model, leaving out the bound checkers because
they bind into units that the flat netlist lacks. Here, on a machine busy
with other runs, the flow's stages after synthesis took 203 s on six cores
for the adapter, 89 s for the arbiter and 559 s for the bridge, the
equivalence checks about one minute for the adapter and the arbiter and
twelve for the bridge, and the gate-level runs, synthesis included, about
eight minutes for the adapter, five for the arbiter and one for the bridge.

The simulator, synthesis, the router and the equivalence checker are reached
only through `tools/`, whose `README.rst` lists the tools, their versions and
the step each one runs.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | packages, interfaces, the adapter's units (`core/`), the arbiter's units (`arb/`), the bridge's units (`axb/`), library blocks, bound checkers, file lists |
| `dv/` | C reference models, the adapter's looped testbench and unit testbenches, the arbiter's standalone (`arb/`) and looped-system (`sys/`) testbenches, the bridge's standalone (`axb/`) and looped (`axbloop/`) testbenches, gate-level benches, test lists, coverage, mutant and gate-level scripts |
| `formal/` | replay-ordering proof of the retry unit, flit-path and DLLP-queue proofs of the arbiter, order, gate, tag and buffer proofs of the bridge |
| `model/` | Murphi models of the link protocol, the transmit pipeline, the arbiter's per-stack handshake and the bridge's ordering |
| `doc/` | specification, architecture, design review, test plan, known issues |
| `sw/` | C register headers of the adapter, the arbiter and the bridge |
| `syn/` | timing constraints, layout settings and hooks, layout report reader |
| `tools/` | tool adapters and their notes |
