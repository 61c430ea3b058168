Known issues
============

This list holds every failing test, missed target, unbuilt feature and known
weakness of the adapter, the two-stack arbiter and the PCIe-to-AXI bridge
as they stand. The arbiter's and the bridge's own points are in the last two
sections. A test named in ``dv/known_failing.list``
is reported by ``make test`` but does not fail it.

Failing tests
-------------

No test in the adapter's top-level or unit lists, in the arbiter's
standalone or system lists or in the bridge's standalone, looped or unit
lists fails at its listed seed, and ``dv/known_failing.list`` is empty.

Sign-off
--------

The sign-off steps below ran on the whole adapter and on the whole arbiter,
each in one piece, at ``DLLP_W`` 16, with every input driven through a BUFx2
and every output loaded with 4 fF. This table says what each one showed and
what was left out.

The platform gives the 64 x 256 RAM macro one timing view, typical at
1.0 V and 25 °C, with a fixed setup and hold time of 50 ps. Both corners
time the macros with that view, so every path into or out of a retry macro
(and into or out of the bridge's buffers) is timed at WC and BC with typical
macro figures. The platform has no slow or fast view of the macro, and the
layout cannot close that gap.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - State
   * - Place and route (``make pnr``)
     - Ran and passed. Every net is routed with no router DRC violation, and
       after extraction the worst setup slack is 558.4 ps at the slow
       corner (WC) and 661.7 ps at the fast one (BC), the worst hold slack
       15.1 ps and 5.8 ps. The worst setup path at both corners runs from
       ``rst_n`` to ``fdi_pl_trdy``. The worst hold path at BC runs from a
       register of the FDI transmit beat buffer into a retry macro input,
       whose hold time comes from the macro's typical view (see above).
       The layout has 116,723 standard cells, of which 3,702 are hold
       buffers (see the weaknesses below). The core is sized for 70% so
       that it ends at most 75% full after repair and an engineering change
       finds room: it ends at 73.6% (cells, taps and macros over the
       39,855.3 µm² core, fill left out). Hold repair aims 15 ps past zero,
       because the wires after detailed routing take back a few picoseconds
       and the register-to-macro paths have the least to give.
   * - Equivalence of the routed netlist to the RTL
     - Ran and proved (``make equiv``). The macros are compared at their
       pins, registers are matched freely rather than one to one, an x in
       the RTL may match any value (the RTL has x only where a unique or
       priority choice selects no arm), and the check covers no clock
       crossing, of which the design has none.
   * - Gate-level simulation
     - Ran on the synthesized netlist (``make gls``), from X with the cell
       models and with timing checks off. Started from X and reset for three
       cycles, every control output was known in each of the 200 cycles
       checked after ``rst_n`` rose, through link-up and flits leaving on
       RDI. ``replay_storm_macro`` passed on two netlist copies, with goodput
       of 95.5% and 94.2%. The bound
       checkers were left out, because they bind into units that the flat
       netlist lacks. Not run: the routed netlist, any other test, the
       netlist at ``DLLP_W`` 32, and simulation with back-annotated delays.
   * - Physical verification beyond the router
     - Not run: the flow's KLayout DRC on the merged GDS and its LVS. The
       flow's static IR-drop analysis did run inside ``make pnr`` and shows
       a worst drop of 2.3 mV on VDD and 2.2 mV on VSS at the slow corner,
       which the report reader does not check.
   * - Arbiter synthesis (``make synth BLOCK=arb``)
     - Ran. The arbiter has 52,339 cells, 14,488 of them registers, and meets
       2.78 ns at the slow corner with 167 ps to spare by synthesis's layout
       estimate. As in the adapter, that estimate leaves the reset out until
       the clock tree is built. The latest path runs from ``ad_pl_valid`` to
       a counter of the control unit. The plan had about 30,000 cells. Not
       run: a build at ``DLLP_W`` 32.
   * - Arbiter place and route (``make pnr BLOCK=arb``)
     - Ran and passed. Every net is routed with no router DRC violation.
       After extraction the worst setup slack is 450.2 ps at WC and 668.6 ps
       at BC, both on paths from ``rst_n``, and the worst hold slack 38.2 ps
       at WC (``ad_pl_data`` into the receive stage register) and 7.9 ps at
       BC (between two registers of the receive serializer). The layout has
       61,120 standard cells, 31 of them hold buffers. The core is sized for
       65% so that it ends at most 75% full after repair: 8,374.7 µm² of
       cells and taps in an 11,687.3 µm² core, 71.7%. Repair adds about a
       tenth to the arbiter's cell area, which is why its setting is lower
       than the adapter's. The arbiter has 6,358 pins, more than the die
       holds at the flow's default of every second track, so they are placed
       on every track.
   * - Arbiter equivalence of the routed netlist to the RTL
     - Ran and proved (``make equiv BLOCK=arb``), with the same rules as the
       adapter's check. The arbiter has no macros and no clock crossing.
   * - Arbiter gate-level simulation
     - Ran on the synthesized netlist (``make gls BLOCK=arb``), from X with
       the cell models and with timing checks off. Started from X and reset
       for three cycles, every control output was known in each of the 200
       cycles checked after ``rst_n`` rose. The reset bench loops the
       adapter's FDI back to itself, so each stack's ACTIVE message returns
       as the far end's, both stacks reached Active, and 84 and 82 beats were
       delivered to stacks 0 and 1. ``arb_smoke`` passed, with 7,266 beats
       checked by the bench's scoreboard. The bound checkers were left out,
       because they bind into units that the flat netlist lacks. The bench's
       own cover module stays. Not run: the routed netlist, any other test,
       the netlist at ``DLLP_W`` 32, and simulation with back-annotated
       delays.
   * - Arbiter physical verification beyond the router
     - Not run: KLayout DRC on the merged GDS and LVS. The flow's static
       IR-drop analysis shows a worst drop of 1.0 mV on VDD and 1.1 mV on VSS
       at the slow corner, which the report reader does not check.

Missed targets
--------------

* An accepted Update_FC is on the wire within two flits, as the requirements
  ask, only when no older DLLP is waiting. The specification states the rule
  with that condition, because a flit carries one DLLP and a DLLP that
  arrives while another waits in a different slot must wait its turn. At
  ``DLLP_W`` 32 a DLLP takes one cycle on ``fdi_lp_dllp``, so two can arrive
  within one flit time, and in ``throughput_w32`` at seed 1 18 of 4,030
  accepted Update_FCs from A to B took a third flit (none from B to A).
  ``throughput`` at ``DLLP_W`` 16 has none over two flits.

Weaknesses
----------

Design
~~~~~~

* The layout has 3,702 hold buffers, 3.2% of its standard cells. In the
  netlist that ``make pnr`` leaves, 679 of them pad 629 bits of
  ``rdi_pl_data``, which reach the receive assembly register through their
  input buffer alone. At the slow corner the flop's hold time of about 25 ps
  and the hold uncertainty of 20 ps use up most of the 50 ps minimum input
  delay, so a flop that the tree reaches later than the reference register
  needs padding. Most of the others sit in front of wide registers fed by
  short register-to-register paths, which the 15 ps repair margin reaches:
  about 830 before the RDI receive output register, 460 before the RDI
  transmit output buffer and 150 before the beat register of its CRC
  stage. The port
  delays count from the clock's arrival at the register of median insertion
  delay, not from a latency on the virtual clock, because such a latency is
  one figure for both corners while the tree is about 130 ps faster at BC
  (the reference register's clock arrives 284.2 ps into the tree at WC and
  156.4 ps at BC). One figure would leave either the inputs short of hold
  at WC or the outputs at BC.
* The reset is one unbuffered net to all 25,058 registers until placement
  buffers it, so synthesis and the layout time the data ports alone until
  the clock tree step, and the reset's half cycle from there on. ``make
  synth``'s figure therefore leaves the reset out, and the worst setup path
  after routing is the reset's.
* The plan's area budget of roughly 60,000 cells is exceeded. ``make synth``
  gives about 102,000 cells, a quarter of them registers. Most of the excess
  is the RDI transmit output buffer of four whole flits (8,192 flops with
  their enable and read multiplexers) and the datapath registers of the two
  CRC pipelines. Synthesis without clock gating keeps an enable multiplexer
  on every storage flop.
* A Nak that asks for a replay in the cycle a new flit starts makes that flit
  leave twice, once new and once as the last flit of the replay. The
  receiver drops the first copy as go-back-N fill, so one flit time is lost
  and nothing is delivered twice.
* The Nak retry timer starts at the start edge of the flit that carries the
  Nak, not at its commit point, because RDI receive cannot see the RDI output
  register. The port rule for ``NAK_RETRY`` therefore holds only while the
  transmit path is unloaded. Under ``rdi_pl_trdy`` backpressure, or with a
  backlog in the output buffer, the retried Nak can leave sooner after the
  previous one than ``NAK_RETRY`` + 1 cycles.
* The receive holds never replace or drop a DLLP at ``DLLP_W`` 16 or 32,
  because the ``fdi_pl_dllp`` serializer drains a hold as fast as DLPs can
  arrive. ``CNT_DLLP_RX_REPLACED``, ``CNT_DLLP_RX_DROP_NOREPLACE`` and
  ``ERR_DLLP_RX_DROP`` therefore cannot be raised from the ports. The test
  plan covers only the attempt (row B17). The shared slot logic behind them
  is exercised in the transmit store.

Verification
~~~~~~~~~~~~

* Counter saturation is not exercised. It takes 2^32 events, so no
  simulation reaches the saturating branch of the counters, which is the one
  line of ``ptm_ctrl`` that coverage reports unreached. The same holds for
  the 16-bit saturation of the ack timer and of a DLLP slot's age.
* The replay proof constrains the replay timeout to 1 to 12 cycles, the ack
  delay to 1 to 8 and the Nak-run threshold to 1 to 6, so that timeouts
  happen within reach of the prover. The settings of 0 are not in the proof.
  They are tested in the retry unit tests and in ``timers_zero``.
* The top-level ``timers`` and ``timers_zero`` tests check each timer to the
  edge at the ports, but in directed cases on an idle link, one lost flit or
  ack at a time. ``retry_run_good_flit`` checks the receive Nak retry run to
  the edge while CRC-good flits still arrive, with a retry request on the
  decision edge of one of them, between two, and one edge before the last
  of them, whose decision starts the run again, and with a lone flit
  decided at the second request's edge. The other top-level tests
  predict Nak retries (below) but not ``fdi_pl_nio_req`` or
  ``rdi_lp_state_req``. The unit tests check the timers to the cycle in
  every test of both benches.
* Twenty-two one-line faults in the receive Nak retry timer and run, planted
  by hand outside the mutant table, were run against the top-level tests at
  seed 1. Ten are caught, three of them by ``retry_run_good_flit``, which
  catches each fault tried that changes the run at a CRC-good flit's
  decision edge. Five were judged equivalent, because the retry timer runs
  exactly while an episode is open and its Nak has left (a property proved
  on the unit with SymbiYosys), which makes the terms they change redundant.
  For two of the five the judgement rests on that argument alone, since an
  equivalence run did not finish. Six more pass every test although the
  ports can show them, each in a case that no test makes: a retry request at
  the edge where an accepted flit closes the episode or at the end of the
  first cycle outside Active, retry requests before the first CRC-good flit
  after link-up, further retry requests while the physical layer still
  reports Active after the adapter's own Retrain request, and a nonzero
  ``NAK_RUN`` written after more than 255 retry requests made with
  ``NAK_RUN`` = 0. One more, the retry timer's stop at its top value, shows
  only after more than 65,535 cycles with ``NAK_RETRY`` = 0 and a later
  nonzero write, where the specification does not say whether the write
  applies to the stopped timer.
* Probe runs outside the suite found the receive model and the design apart
  at ``NAK_RETRY`` = 1, where the model counts fewer retries, and after
  ``NAK_RETRY`` is written from 0 to a nonzero value during an open Nak
  episode, where the model expects no retry and the design makes one. Which
  side the specification supports is not settled, and no test of the suite
  makes these cases.
* Nak retries are predicted from the start edge of each Nak flit, which is
  its commit point minus three on an unloaded transmit path, and
  ``CNT_RX_NAK_RETRY`` is checked exactly there. On a loaded path the
  specification bounds the start edge only between the request edge plus one
  and the commit point minus three, so the counter and the count of Nak
  flits on the wire are checked against a range where a retry window meets
  the close of its episode.
* At a link Reset the reference model decides every received flit to the
  edge. A flit whose beat 1 was sampled at one of the two edges before the
  first cycle that shows Reset or LinkError on ``fdi_pl_state_sts`` is
  taken back with its counts, its log entries and its DLLP. Every other
  flit is counted as usual, and each one it accepts must be delivered on FDI
  before the next link-up. ``reset_delivery``, ``short_reset`` and
  ``short_reset_b`` also check that no delivery starts after the second
  cycle that shows Reset. The transmit side's count of flushed flits
  (``CNT_TX_FLUSH_FLITS``) is not predicted, so the tests that reset the
  link check only that it rises.
* The reference model decides each received flit with the link state of its
  decision edge. A flit whose beat 1 was sampled at one of the two edges
  before ``fdi_pl_state_sts`` changes between Active and Retrain is taken
  back and decided again after the change. ``retry_run_good_flit`` makes
  this case twice, for flits ahead of the expected one that are decided at
  the end of the first and of the second Retrain cycle, so they count as
  sequence gaps. ``nak_run_retrain`` and ``irq_classes`` also meet it for
  CRC-bad flits. No test aims at an out-of-window flit there. A flit
  decided in the first two Active cycles after Retrain is not made at all,
  because the channel model empties its lines when its Retrain ends, before
  the adapter shows Active. The ack fields of a flit that is taken back are
  not taken out of the model's log checks, so a flit decided again has them
  checked twice. That can only turn an expected ``ERR_LOG`` entry for a bad
  ack into an allowed one.
* ACK_SEQ on the wire is checked at the ports rather than predicted. It must
  never step back and must stay within 64 flits behind and 4 ahead of the
  flits delivered.
* The reference model keeps the first-error log of each adapter, and
  ``ERR_LOG`` is compared with it wherever a test reads it. The random tests
  do not read it. Where the ports do not show the cycle of a class the model
  allows a set of values: classes 14, 16 and 17 (DLP receive) and 18 and 19
  (FDI transmit) anywhere within the 16-cycle lag of the log, a replay
  timeout on a loaded path one edge early, a Retrain that fits both runs
  from either source, and an ACK_SEQ just beyond the flits seen on RDI as
  valid or not. The model sees a Retrain request only when it shows on
  ``rdi_lp_state_req``, so a request dropped as the link leaves Active,
  which still raises ``ERR_RETRAIN``, is not modelled.
* No test sends an Ack for a sequence already retired or a Nak for a
  sequence not yet sent. The channel's aimed faults move ACK_SEQ only ahead
  (``bad_ack``) or make a Nak behind the acked sequence
  (``bad_nak_retired``), so two of the inputs of ``ERR_ACK_BAD`` are not
  exercised.
* The channel model reports link states to the two ends up to three cycles
  apart, drawn from the seed. A skew this small never brings the early end's
  first beat into the late end's first Active cycle, so only
  ``linkup_restart_beat`` builds that case, with a skew of half the round
  trip plus 24 cycles. No test puts a beat in the first Active cycle after a
  Retrain, where a half-received flit is dropped in the same cycle.
* ``retry nak_mid_replay_macro`` never makes a replayed flit wait for a
  credit, so on the macro build only ``retry random_a_macro`` holds a replay
  while bank 0 is read again (test plan row N9).
* The unit test ``dllp_tx flush`` presents its half DLLP in the cycle that
  the link state goes to Reset, so the beat is ignored rather than cut off.
  The cut of a DLLP by a link Reset is made at the top level by
  ``reset_mid_dllp`` and ``link_toggle``.
* The top-level cover points keep their own trackers of the sequence
  window, the acks and the DLLP slots at the ports. They decide cover points
  only and check nothing, and where a DLLP pick meets an accept they may
  count a fresh fill as a replacement.
* Verilator inlines the whole top-level testbench into one function, so the
  coverage build compiles the generated model without optimization.


Two-stack arbiter
-----------------

Design
~~~~~~

* DLLPs are not ordered with the message flits that open and close a
  stack's session, because the adapter picks a DLLP into whichever flit
  leaves next. A DLLP that a stack sends just after its session begins can
  reach the far arbiter before the far end has taken the ACTIVE(N) that
  opened the session, and is then dropped as one for a stack in Reset. A
  DLLP sent just before a session ends can reach the far stack in the next
  session. The specification states both, and the protocol layer's periodic
  Update_FC refresh repairs the credit state. No test measures how often
  either happens.
* A stack never sees LinkError on ``sN_pl_state_sts``. The adapter's Reset
  and LinkError take both virtual states to Reset at the edge at which the
  stack would first see them, so a stack sees Reset in both cases.
* The arbiter is larger than its plan's estimate of about 30,000 cells.
  ``make synth BLOCK=arb`` gives 52,339 cells, 14,488 of them registers.
  Most of the registers hold 1024-bit beats: four beats of ingress per stack,
  the output register, the receive stage register and one output register
  per stack, about 12,300 flops with their enable multiplexers.
* The DLLP transmit check cycle runs the map lookup and then an 8-bit
  compare of the rewritten byte 0 with the newest queue entry, two compares
  in one stage. Synthesis meets the clock with it (see the README), but it
  is the one place where the arbiter has more than one compare in a stage.

Verification
~~~~~~~~~~~~

* The standalone bench compares every beat exactly with the reference
  model. The specification leaves the edge at which a counter moves open
  within three edges of its event, and the bench accepts the counters,
  ``ERR_STATUS`` and ``irq`` within that window.
* The looped-system tests check each arbiter's counters against the
  bench's own counts and across the link, and the handshake against a
  reference of the specification's table. They do not run the arbiter's
  cycle model, which the standalone bench uses. Once a test has reset an
  end, the bench checks some counts (``CNT_DLLP_IN``, ``CNT_MSG_TX``,
  ``CNT_DLLP_TX``) only against a range. ``stack_reset_one_cycle`` reads
  them back as 0 right after each of its resets.
* A restored Optimized_Update_FC with bit 31 set cannot arise in the looped
  system, because the far arbiter and both adapters drop such a DLLP before
  it is sent. Only the standalone bench injects it.
* Counter saturation is not exercised, as for the adapter. It is the one
  line of ``rtl/arb`` that coverage reports unreached.
* Running ``dv/mutants/draw.py`` again on the commit where the adapter's
  rows were drawn reproduces m01 to m23 but not m24 to m31. The table, not
  the script, is the record of the draw, and the arbiter's draw (m33 to
  m63) has not been rerun.


PCIe-to-AXI bridge
------------------

The bridge is built and tested but not released. Every unit of its plan is
wired into ``ptm_axi_bridge`` and runs in the standalone and looped benches
against the reference model and the benches' own ordering checks.

Sign-off
~~~~~~~~

The bridge's sign-off steps ran on the whole bridge in one piece, with the
same port environment and macro view as the adapter's.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - State
   * - Place and route (``make pnr BLOCK=axb``)
     - Ran and passed. Every net is routed with no router DRC violation.
       After extraction the worst setup slack is 233.5 ps at WC and 523.0 ps
       at BC, both on paths from ``rst_n``, and the worst hold slack 27.8 ps
       at WC (a macro of the inbound completion buffer into a register) and
       11.0 ps at BC (between two counter registers). The layout has 142,827
       standard cells, 2,152 of them hold buffers, and 10 macros. The core
       is sized for 60% and ends 62.2% full (35,863.0 µm² of cells, taps and
       macros in a 57,627.4 µm² core). The port delays count from a register
       whose clock arrives 423.0 ps into the tree at WC and 229.1 ps at BC.
   * - Equivalence of the routed netlist to the RTL
     - Ran and proved (``make equiv BLOCK=axb``), with the same rules as the
       adapter's check and the ten macros compared at their pins.
   * - Gate-level simulation
     - Ran on the synthesized netlist (``make gls BLOCK=axb``), from X with
       the cell models and with timing checks off. Started from X and reset
       for three cycles, every control output was known in each of the 200
       cycles checked after ``rst_n`` rose, while the reset bench looped an
       MWr, an MRd and its CplD through the transaction layer and read the
       written bytes back. ``axb_smoke`` passed on the netlist. The bound
       checkers were left out, because they bind into units that the flat
       netlist lacks. Not run: the routed netlist, any other test, and
       simulation with back-annotated delays.
   * - Physical verification beyond the router
     - Not run: KLayout DRC on the merged GDS and LVS. The flow's static
       IR-drop analysis shows a worst drop of 1.6 mV on VDD and 1.7 mV on VSS
       at the slow corner, which the report reader does not check.

Not done yet
~~~~~~~~~~~~

* Line and branch coverage of ``rtl/axb`` and the bridge's test plan rows
  and cover points. ``make coverage`` covers the adapter and the arbiter
  only. A Verilator build of the standalone bench finishes only at ``-O0``
  and takes about five minutes, because its top becomes one 42 MB C++ file.
* Unbounded proofs of the bridge's whole units. The proofs in ``make
  formal`` leave these parts to simulation. The queue order of the transmit
  arbiter is proved unbounded up to its take and, seen on ``tl_tx``, only to
  a depth of 10 cycles. The completion buffer space proof is bounded at 12
  cycles and leaves the MRds free, so where completion data lands is
  checked only by the completion receive checker. The tag table is proved
  unbounded at 4 tags with timeout periods below 16 cycles, and at its own
  size of 32 tags only to a depth of 22 cycles, which never reaches a
  second hand-out of one tag. The inbound write proof leaves the W path and
  the line buffer out, and the read proof leaves buffer space and job slots
  free.

Design
~~~~~~

* Size. ``make synth BLOCK=axb`` gives 131,251 cells, 31,883 of them
  registers, against the plan's estimate of about 50,000 cells besides the
  ten macros. Synthesized alone, the outbound write unit is about 31,000
  cells (its 32-entry header queue, a four-line prefetch queue and a
  four-burst decode queue hold most of its 7,500 registers) and completion
  receive about 26,000 (a slot per request, the age-matrix free list and the
  realigner). No unit has been made smaller yet.
* Timing margin. Synthesis meets 2.78 ns with 4 ps to spare by its layout
  estimate. The latest path runs from ``tl_rx_hdr`` to the receive parse
  unit's count of PD credits in use. The transmit arbiter alone
  meets the clock with 94 ps, from the credit compare through the grant.
* Discard counts at a link down settle late. ``CNT_TX_DISCARD`` counts the
  discarded TLPs as they leave the queues, one line a cycle, so it can take
  up to 130 cycles after the link-down edge, and several timeouts at one
  tick are counted one per cycle. The specification states both.
* An RO completion waits behind held completions of its own request. RO
  lets a completion pass posted writes, and this only delays it.
* Inbound writes allow at most 64 writes without their B, which keeps the
  posted count inside half of its 8-bit range.
* ``ptm_axb_ib_read.sv`` holds about 770 lines of logic, past the house's
  guide of about 600 for one file. Its completion source is the natural part
  to move into a file of its own, as the outbound write unit's source was.

Verification
~~~~~~~~~~~~

* The ordering counts wrapped: tests found NP and Cpl entries (and inbound
  reads) that waited while more than 128 P TLPs (or posted writes) went by
  and then never left. Each queue entry now keeps its own sticky bit, and
  ``axb_tx_credits``, ``axb_gate_wrap_inbound`` and ``axb_gate_wrap_outbound``
  cover it.
* The control unit's RTL and the top's body were open once to the
  standalone bench's writer early on. No expected value of the bench comes
  from them, and the directed tests added later were written from the
  specification alone.
* The looped bench checks ordering with its memory models and its own
  exactly-once bookkeeping. It can attach the reference model to each
  bridge (``+REF``) but does not by default.
* Random traffic measures no counter saturation, and no test reaches it.
* The specification leaves open in which order outstanding tags return to
  the free list at a link down (only quarantined tags are ordered), and
  whether ``CNT_RX_DISCARD`` counts at the link-down edge or as the queues
  drain. The reference model accepts every outcome in these cases, so the
  tests do not pin them down.
* Of the bridge's 30 mutant rows, m71 and m88 survive their tests and are
  proved equivalent to the RTL by ``dv/mutants/equiv.sh``, which runs
  synthesis and the equivalence checker and so stays outside CI. m83 is
  waived: it only delays new MRds by one cycle after the drain that follows
  a link drop, a timing that the specification leaves free. m94 was placed
  by hand to show that the window-change wait is tested.
* The transmit checker asks only that each ``CNT_TX_DISCARD`` pulse has a
  cut TLP behind it, not that every cut TLP is counted. A lost count is
  seen only by the bench's compare of the counters with the reference
  model, which is exact except in tests that leave a race free, where the
  model's count is taken as an upper bound.
* The specification does not say from which cycle after ``tl_link_up``
  rises the transmit credit limits must be the new session's. The bench's
  link partner gives them one cycle after the cycle in which the bridge
  holds back every start, so a TLP that starts in the first cycle it can
  is judged against the old session's limits with the consumed counts at
  0. No assertion or model check flags this, because both use the limits
  at the port.
