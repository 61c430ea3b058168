Test plan
=========

Patmos-D2D is verified mostly at the top level. The looped testbench joins two
adapters through a channel model of the physical layer, which delays the
flits, corrupts them at a set flit error rate, rewrites chosen flits with a
good CRC and takes the link through Retrain, Reset and LinkError. A protocol
layer model drives random flits and DLLPs into each adapter's FDI, and a
scoreboard per direction checks every flit and DLLP on RDI and FDI against the
C reference model. The reference model computes the CRC with zlib, so the CRC
of the RTL is checked against an independent implementation.

Two unit benches test the units whose corner cases are hard to reach from
the ports: the retry unit (``ptm_retry``) and the DLLP store
(``ptm_dllp_tx``). Each drives its unit's interfaces and compares the outputs
with a model in the bench. The checkers bound into every unit carry the
handshake, FIFO and invariant assertions, and they are bound in every test
of both levels. Three more checks stand beside simulation. ``make formal`` proves
replay ordering in the retry unit, ``make model`` runs the Murphi models of
the link protocol and the transmit pipeline, and ``make mutants`` plants
one-line faults in copies of the RTL and expects a named test to catch each
one.

The two-stack arbiter (``ptm_stack_arb``) has two benches of its own. The
standalone bench (``ptm_arb_tb``) places the arbiter between two stack
drivers and a model of the adapter's FDI, which also plays the far arbiter
with its messages and traffic, and compares every port in every cycle with
a C reference model of the arbiter. The looped system bench (``ptm_sys_tb``)
joins two stacks per end, two arbiters and two adapters through the channel
model. It checks that every flit and DLLP reaches the same-numbered stack at
the far end exactly once and in order, and it follows each end's virtual
link handshake from the ports. Each bench has a test list of its own, whose
names begin with ``arb_`` and ``stack_``, and the arbiter's checkers are
bound in both benches.

For the arbiter, ``make formal`` runs two more SymbiYosys proofs beside the
retry proof, both unbounded with abc pdr. The flit proof takes both
ingresses and the flit transmit unit at 40-bit beats, with the flits
numbered in their data, for every pair of weights from 1 to 15. It shows
that beat 1 always follows its own flit's beat 0, that each stack's flits
leave in order with none lost or repeated, that every start edge starts what
the specification's choice table gives, and that a complete flit waits for
at most the other stack's weight of flits. The DLLP proof takes the DLLP
transmit unit at 16-bit beats and shows that each stack's DLLPs leave whole,
in the order taken and never twice, so only the newest queue entry is ever
replaced. The queue checker's own ghost-number forms are checked to a depth
of 20 cycles only (abc bmc3). Each proved property also runs in simulation
as concurrent assertions bound into ``ptm_stack_arb``
(``formal/arb/*_sva.sv``). ``make model`` also runs the Murphi model of the
per-stack ACTIVE and RESET handshake.

For the PCIe-to-AXI bridge, ``make formal`` runs three proofs of its
ordering rules. The transmit proof places the transmit arbiter behind three
class queues of two TLPs each, built as the bridge's sources are (the NP and
Cpl queues are wait FIFOs counting ``p_sent``). TLPs of one or two beats are
numbered in their headers and data, and the credit limits, ``tl_tx_ready``
and the link are free. The proof shows that beats leave ``tl_tx`` in the
order taken, each once, and are cut only at a link drop. It also shows that
NP, and Cpl without RO, start only once clear of earlier P, that every start
has its credits, and that an eligible head with credits starts after at most
two TLPs of the other classes and never waits on a free bus. The queue order
itself is proved up to the arbiter's take: each class keeps its own order,
every TLP is taken once, and an NP or a Cpl without RO is taken only after
every P queued before it. Seen directly on ``tl_tx``, that order is checked
to a bounded depth.

The two inbound proofs keep only the ordering gates of their units. The
write proof commits one-DW writes to windows 0 and 1 and shows that an AW to
another window than the AW before it is shown only once every earlier AW has
its B. The full flag of the W job queue is left free, so the line buffer and
the W path are not part of it. The read proof queues requests of every kind
behind up to 96 pending posted writes (the posted buffer's 32 records and
64 outstanding writes). It shows that the AR of a read is shown only once
every write that arrived before it is done. Buffer space and job slots are
left free, so the R path and the completions are not part of it. Invariants
over the queue entries, written in the harnesses with hierarchical names,
let the gate proofs and the queue order close by induction.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Run
     - Property
     - Method
   * - ``axb_tx_arb``
     - take order to ``tl_tx``, cuts, eligibility, credits, round-robin
       bound
     - unbounded, abc pdr
   * - ``axb_tx_arb``
     - queue order up to the take
     - unbounded, 4-step induction
   * - ``axb_tx_arb``
     - queue order on ``tl_tx``
     - bounded, 10 cycles (abc bmc3)
   * - ``axb_ib_write``
     - window gate on AW
     - unbounded, 3-step induction
   * - ``axb_ib_read``
     - read ordering gate on AR
     - unbounded, 2-step induction

Each of these properties also runs in every bridge simulation, as concurrent
assertions bound into ``ptm_axb_tx_arb``, ``ptm_axb_ib_write`` and
``ptm_axb_ib_read`` (``formal/axb/*_sva.sv``). There the queue order of the
transmit proof is seen at the arbiter as ``p_clear`` at the take, and the
gates follow each request's window and posted count from the unit's request
port.

For the bridge's outbound reads, ``make formal`` runs three proofs. The tag
proof takes the tag table (``ptm_axb_cpl_tags``) alone with its inputs free,
except that a tag is taken only from a non-empty list while the link is live,
each MRd is sent at most once and the timeout period changes only with its
write strobe. It checks the unit against a reference built from the
specification: a tag is handed out only while free, so never twice and never
from quarantine, it stays outstanding until exactly one of its final or error
completion, its timeout and a link down retires it, it times out at the
second tick after its MRd was sent, it stays quarantined until the next tick,
a period of 0 or a link down, and the head of the free list is the tag that
has been free longest.

The number of tags is a parameter of the table (``TAGS``, 32 in the bridge).
We prove the tag properties unbounded at 4 tags, where every tag comes round
again within a few cycles. The cover task shows, within 7 cycles, a second
hand-out of one tag, a tag handed out again after its timeout and quarantine,
a completion for a quarantined tag (which must leave it quarantined) and a
final completion in the cycle its own request times out. Because pdr does not
close a relation between two 24-bit counts, the tag proof keeps the period
below 16 cycles. No case of the tags is lost by this, because they see the
timer only through its tick and a period of 0, and rewriting the period holds
off the next tick for as long as the proof likes. The tick itself is proved
on its own at the full 24 bits against the reference count, by induction over
the two counts being equal and below the period. The bridge's own 32 tags are
checked to a bounded depth. That run reaches the tags up to about 20, but no
second hand-out of one tag.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Task of ``axb_tags``
     - Size and scope
     - Method
   * - ``prove``
     - 4 tags, periods below 16
     - unbounded, abc pdr
   * - ``timer``
     - the tick, 24-bit period
     - unbounded, 2-step induction
   * - ``full``
     - 32 tags, periods below 16
     - bounded, 22 cycles (abc bmc3)
   * - ``cover``
     - 4 tags
     - reached within 12 cycles

The four tasks take about two minutes on one core, nearly all of it in the
32-tag run.

The AR lines proof takes outbound reads (``ptm_axb_ob_read``) with free AR,
registers and link, and shows that every descriptor handed to completion
receive starts at ``space_base`` and, for a good burst, covers exactly the
lines from its first byte to its last within the free lines. An erroneous
burst reserves none. The space proof takes completion receive
(``ptm_axb_cpl_rx``) with descriptors of that form and free MRds,
completions, posted count and R ready. It follows one line, picked freely,
and shows that no region covers a reserved line, that a line is freed only
while reserved, and that each burst has freed exactly its own region when its
last beat leaves on R. The MRds are free there, so where completion data
lands is checked only in simulation (the completion receive checker). Both
run at full size, because the 256-line completion buffer is a package
constant.

The AR lines proof is unbounded (abc pdr). The space proof is bounded, to a
depth of 12 cycles (abc bmc3), in under four minutes on one core. Within 12
cycles a freed line is reserved again and a region wraps past the top of the
buffer, as its cover task shows. The tag and region properties also run in
every bridge simulation at the full 32 tags, as concurrent assertions bound
into ``ptm_axb_cpl_tags`` and ``ptm_axb_cpl_rx`` (``formal/axb/*_sva.sv``),
beside the completion receive checker's own line assertions.


Cover points
------------

Each row of the table below is a feature or a bad input that the
specification or the design review asks for, with the cover point that shows
it happened and the tests that hit that cover point. A cover point is a
``cover property`` named as the coverage run reports it, by its hierarchical
name.

The top-level cover points are in ``dv/tb/ptm_tb_cover.sv``, which is bound
into ``ptm_tb_top``. They watch the adapter ports and the testbench state
only, never RTL internals. To tell the cases apart the cover module keeps its
own small trackers on the ports: the expected sequence and the Nak episode of
each receiver, the last new SEQ and the acked sequence of each transmitter,
and the DLLP slots as seen on ``fdi_lp_dllp`` and in the DLP bytes on RDI.
These trackers only decide cover points. The checking is done by the
scoreboard and the model. Where a case is visible only by a test's intent,
the cover point takes its port-visible form. For example, "reset of adapter B
in mid-traffic" is ``rst_n`` of B falling while ``rst_n`` of A is high and a
beat has transferred on RDI in both directions in the last 32 cycles.

The unit benches bind their own cover modules, ``ptm_retry_cover`` and
``ptm_dllp_tx_cover``. The retry unit's module watches the bench's stimulus
and model state. Because the model steps at the rising edge, it looks at the
falling edge, where the model state and the inputs are those the next step
takes. The DLLP store's module watches the stimulus, the pick port and
``nio_req``, and the bench checks the last two against its model in every
cycle.

The arbiter's cover points are in ``ptm_arb_tb_cover`` and
``ptm_sys_cover``, bound into ``ptm_arb_tb`` and ``ptm_sys_tb``. Like the
top-level module they watch the arbiters' ports, the adapters' FDI and
testbench state only. Each keeps its own copy of the registers as written
over APB (the map table, the enables and the weights), frames the flits and
DLLPs on every port, and looks DLLPs up in its copy of the map as the
arbiter does. The looped bench's module also follows the handshake flags of
every stack (sent, got and RESET owed) from the message flits granted on
``ad_lp_data``, those received on ``ad_pl_data``, the ``CTRL`` writes and
the adapter's state, applied in the order the specification gives, and each
handshake row's cover point is the event met in its state. Two cases are
not visible at the ports. A full DLLP queue is covered by a read of a
nonzero ``CNT_DLLP_FULL``, which the scoreboard checks against the model in
that cycle, and a replacement at the edge that takes the newest entry is
covered by the reference model's count of them.

``make coverage`` runs every test of the four lists at one seed (``SEED``,
default 1) and enforces this table. A list line with ``+SRAM_MACRO`` is built
on the macro build, as in ``make test``, with the macro's simulation model
and its scrambled read data between reads. ``+RANDOM_INIT`` and
``+RANDOM_INIT_ARB`` give random initial values to the whole build, where
``make test`` gives them to the adapter or the arbiter alone. The run
fails, naming the row, when a row cannot be parsed, when its cover point is
not in the build or was never hit, or when a test the row names is in no
list or does not hit the cover point.
A unit test is named with its bench (``retry nak_mid_replay``), and the
arbiter's tests by name alone, because no name is in two lists. Besides the
table, the coverage run keeps its own rules: every cover property of the
benches and checkers is hit, and line and branch coverage reach 90 % in each
of two blocks. The adapter's block is ``rtl/core`` and ``rtl/lib``, measured
on the top-level and unit benches only, although the looped system bench
holds two adapters too. The arbiter's block is ``rtl/arb``, measured on its
two benches.

Row names follow the sources: B for the "Bad input" table of the
specification, C for the corner cases of the requirements, R and P for the
findings of the design review, L for resets in mid-traffic, F for the first
cycle after a reset, M for the flit modes at both ``DLLP_W`` widths, I for
the invariants and N for the cases added after the first plan. These are the
timers at the edge and at their zero settings, the meetings of the replay
timer and the Nak run, retry read data used only after its read, the skew of
the link-up between the two ends, CRC errors in SEQ and ACK_SEQ, a commit point
that would fall at the edge the link leaves Active, link Resets at and just
after a received flit's decision edge, and ``rst_n`` low for one cycle.

The arbiter's rows have prefixes of two letters: AB for the bad inputs and
mode changes in the specification's part on the arbiter, AL for its resets
in mid-traffic, AF for the first cycle after a reset, AM for both
``DLLP_W`` widths, AW for the shares of the weighted round robin, and AH for
the rows of the virtual link table that a correct far end can bring about.
A1 to A5 are the findings of the arbiter's design review. The three rows of
the virtual link table that only a faulty far end brings about, a second
ACTIVE(N), a RESET(N) while got is set and sent is clear, and an unknown
code, are the bad messages of AB10 and AB11.


.. list-table::
   :header-rows: 1
   :widths: 7 45 28 20

   * - Row
     - Case
     - Cover point
     - Tests
   * - B1
     - CRC-bad flit on RDI
     - ``ptm_tb_top.u_cover.rx_crc_bad``
     - ``crc_log``, ``replay_storm``, ``seq_wrap``
   * - B2
     - CRC-good payload flit ahead by 1 to 63 with no Nak pending
     - ``ptm_tb_top.u_cover.rx_seq_gap``
     - ``seq_gap``, ``irq_classes``
   * - B3
     - CRC-good payload flit out of window (d in 64 to 191)
     - ``ptm_tb_top.u_cover.rx_out_of_window``
     - ``bad_seq_window``, ``irq_classes``
   * - B4
     - CRC-good NOP flit with d in 64 to 254
     - ``ptm_tb_top.u_cover.rx_nop_seq_bad``
     - ``bad_nop_seq``, ``irq_classes``
   * - B5
     - CRC-good flit of reserved kind
     - ``ptm_tb_top.u_cover.rx_kind_reserved``
     - ``bad_kind``, ``irq_classes``
   * - B6
     - Half-received flit when the beat count restarts or the link state
       enters Reset
     - ``ptm_tb_top.u_cover.rx_partial_drop``
     - ``retrain_fifo``, ``reset_delivery``, ``beat_stall_events``
   * - B7
     - Ack for an unsent or retired sequence, Nak for an unsent sequence.
       The tests make only an Ack for an unsent sequence.
     - ``ptm_tb_top.u_cover.ack_bad``
     - ``bad_ack``, ``irq_classes``
   * - B8
     - Nak for a sequence already retired
     - ``ptm_tb_top.u_cover.nak_retired``
     - ``bad_nak_retired``, ``irq_classes``
   * - B9
     - Replay timeout
     - ``ptm_tb_top.u_cover.replay_timeout``
     - ``lost_ack``, ``timers``, ``irq_classes``
   * - B10
     - Nak run or Nak retry run reaches ``NAK_RUN``, so the adapter requests
       Retrain
     - ``ptm_tb_top.u_cover.retrain_request``
     - ``nak_run_retrain``, ``nop_only_retrain``, ``irq_classes``,
       ``retry_run_good_flit``
   * - B11
     - Unclassified DLLP on ``fdi_lp_dllp``
     - ``ptm_tb_top.u_cover.lp_dllp_unclassified``
     - ``bad_dllp_tx``, ``regs``, ``dcls_live``, ``irq_classes``
   * - B12
     - DLLP for a waiting slot whose row forbids replacement, offered while
       ``rdi_pl_trdy`` holds the output register
     - ``ptm_tb_top.u_cover.lp_dllp_drop_no_replace``
     - ``irq_classes``, ``stress``
   * - B13
     - All-zero DLLP on ``fdi_lp_dllp``
     - ``ptm_tb_top.u_cover.lp_dllp_zero``
     - ``bad_dllp_tx``, ``irq_classes``
   * - B14
     - Optimized_Update_FC with bit 31 set on ``fdi_lp_dllp``
     - ``ptm_tb_top.u_cover.lp_dllp_ofc_bit31``
     - ``bad_dllp_tx``, ``irq_classes``
   * - B15
     - ``fdi_lp_dllp_ofc`` changing within a DLLP (``DLLP_W`` 16 only)
     - ``ptm_tb_top.u_cover.lp_dllp_ofc_change``
     - ``bad_dllp_tx``, ``irq_classes``
   * - B16
     - Unclassified received DLLP
     - ``ptm_tb_top.u_cover.rx_dllp_unclassified``
     - ``bad_rx_dllp``, ``irq_classes``
   * - B17
     - Received DLLP for a waiting hold whose row forbids replacement. Only
       the attempt is covered: two such DLLPs for one hold in consecutive
       flits. The drop itself cannot be reached from the ports (see the known
       issues).
     - ``ptm_tb_top.u_cover.rx_hold_no_replace_back_to_back``
     - ``dcls_live``, ``stress``
   * - B18
     - DLP flag set over an all-zero DLP
     - ``ptm_tb_top.u_cover.rx_flag_zero``
     - ``bad_flag_zero``, ``irq_classes``
   * - B19
     - Flit_Marker in the DLP in latency-optimized mode
     - ``ptm_tb_top.u_cover.rx_lo_dlp_marker``
     - ``bad_lo_dlp_marker``, ``irq_classes``
   * - B20
     - Standard mode, DLP flag set on FDI with DLP bit 31 clear
     - ``ptm_tb_top.u_cover.fdi_marker_flag_bad``
     - ``bad_marker_flag``, ``irq_classes``
   * - B21
     - Latency-optimized mode, DLP flag set on FDI
     - ``ptm_tb_top.u_cover.fdi_wrong_mode``
     - ``bad_wrong_mode``, ``irq_classes``
   * - B22
     - APB access outside the map
     - ``ptm_tb_top.u_cover.apb_slave_error``
     - ``regs``
   * - B23
     - APB access that is not word-aligned
     - ``ptm_tb_top.u_cover.apb_unaligned``
     - ``regs``
   * - B24
     - APB write to a read-only register (``ID``, ``STATUS``)
     - ``ptm_tb_top.u_cover.apb_read_only_write``
     - ``regs``
   * - C1
     - A Nak asking for a replay arrives while a replay is in progress
     - ``ptm_tb_top.u_cover.nak_mid_replay``
     - ``nak_mid_replay``, ``window``, ``irq_classes``
   * - C2
     - The same, at the retry unit's ports
     - ``ptm_retry_tb.u_cover.nak_during_replay``
     - ``retry nak_mid_replay``, ``retry nak_run``, ``retry random_a``
   * - C3
     - An Update_FC replaces a waiting one while a replayed flit is leaving
     - ``ptm_tb_top.u_cover.update_fc_replaced_in_replay``
     - ``fc_replace_replay``, ``replay_storm``, ``window``
   * - C4
     - A replay starts at the flit after a Flit_Marker flit
     - ``ptm_tb_top.u_cover.marker_before_replay``
     - ``marker_replay``, ``lo_mode``, ``window``
   * - C5
     - A DLLP whose beats on ``fdi_lp_dllp`` are apart, under ``rdi_pl_trdy``
       backpressure (``DLLP_W`` 16 only)
     - ``ptm_tb_top.u_cover.lp_dllp_straddle_under_stall``
     - ``dllp_straddle``, ``backpressure``, ``stress``
   * - C6
     - SEQ wraps from 255 to 0 in one session
     - ``ptm_tb_top.u_cover.seq_wrap``
     - ``seq_wrap``, ``replay_storm``, ``window``
   * - C7
     - SEQ wraps from 255 to 0 within a replay
     - ``ptm_tb_top.u_cover.seq_wrap_in_replay``
     - ``seq_wrap``, ``replay_storm``, ``window``
   * - R1
     - An Optimized_Update_FC replaces a waiting Update_FC of its slot, or
       the reverse
     - ``ptm_tb_top.u_cover.lp_dllp_replaced_other_format``
     - ``fc_replace_replay``, ``replay_storm``, ``backpressure``
   * - R2
     - A Nak that asks for nothing reaches an adapter with no unacked flit
     - ``ptm_tb_top.u_cover.nak_noop_idle``
     - ``nop_corrupt_idle``, ``nop_only_retrain``, ``lost_ack``
   * - R3
     - A new flit's FDI-to-RDI latency reaches 5 cycles, which the
       architecture gives for a NOP flit started just ahead of it. The
       ``latency`` test checks the limit of 6.
     - ``ptm_tb_top.u_cover.latency_with_nop``
     - ``latency``, ``smoke``, ``window``
   * - R4
     - A DLLP stored while no other waits rides one of the next two flits
     - ``ptm_tb_top.u_cover.dllp_fresh_in_two_flits``
     - ``throughput``, ``throughput_w32``, ``idle_update_fc``, ``latency``
   * - R5
     - A DLLP accepted into a slot at the edge that picks the same slot
     - ``ptm_dllp_tx_tb.u_cover.accept_meets_pick``
     - ``dllp_tx same_cycle``, ``dllp_tx same_cycle_w32``, ``dllp_tx random``
   * - R6
     - A DLLP rides a NOP flit while the protocol layer sends no flit
     - ``ptm_tb_top.u_cover.dllp_on_idle_nop``
     - ``idle_update_fc``, ``latency``, ``beat_stall``
   * - R6b
     - ``fdi_pl_nio_req`` rises
     - ``ptm_tb_top.u_cover.nio_request``
     - ``refresh_nio``, ``fc_backpressure``
   * - R7
     - Two DLLPs back to back on ``fdi_pl_dllp``
     - ``ptm_tb_top.u_cover.pl_dllp_back_to_back``
     - ``throughput``, ``backpressure``
   * - R8
     - Retrain while a flit is half sent, which is sent again from beat 0
     - ``ptm_tb_top.u_cover.half_sent_rewound``
     - ``retrain_fifo``, ``stress``, ``stress_w32``
   * - R9
     - One adapter reset alone in mid-traffic
     - ``ptm_tb_top.u_cover.reset_a_mid_traffic``
     - ``reset_a``, ``reset_delivery``, ``short_reset``
   * - R10
     - A requested Retrain returns to Active and flits are delivered again
     - ``ptm_tb_top.u_cover.retrain_recovered``
     - ``nak_run_retrain``, ``nop_only_retrain``, ``irq_classes``
   * - R11
     - Optimized_Update_FC with bit 31 set on ``fdi_lp_dllp``
     - ``ptm_tb_top.u_cover.lp_dllp_ofc_bit31``
     - ``bad_dllp_tx``, ``irq_classes``
   * - R12
     - Link Reset with half a DLLP taken on ``fdi_lp_dllp``
     - ``ptm_tb_top.u_cover.lp_dllp_cut_by_reset``
     - ``reset_mid_dllp``, ``reset_delivery``, ``link_toggle``
   * - R12b
     - Link Reset with half a DLLP sent on ``fdi_pl_dllp``
     - ``ptm_tb_top.u_cover.pl_dllp_cut_by_reset``
     - ``reset_mid_dllp``, ``reset_delivery``, ``link_toggle``
   * - P1
     - A NOP flit leaves while the protocol layer holds beat 1 of a flit
     - ``ptm_tb_top.u_cover.nop_during_beat_stall``
     - ``beat_stall``, ``beat_stall_events``
   * - P2
     - ``rst_n`` rises while the physical layer still reports Active
     - ``ptm_tb_top.u_cover.short_reset``
     - ``short_reset``, ``short_reset_b``
   * - P3
     - A Retrain request while neither adapter has an unacked flit
     - ``ptm_tb_top.u_cover.retrain_request_nop_only``
     - ``nop_only_retrain``
   * - P4
     - A DLLP stored during ``rdi_pl_trdy`` backpressure, with no other
       waiting, rides one of the next two flits
     - ``ptm_tb_top.u_cover.dllp_fresh_in_two_flits_under_stall``
     - ``fc_backpressure``, ``fc_backpressure_w32``, ``dllp_straddle``
   * - P5
     - An Optimized_Update_FC classified by rows 16 to 31 into the slot of
       the Update_FC of its type
     - ``ptm_tb_top.u_cover.ofc_row_shares_slot``
     - ``rows_32``, ``fc_replace_replay``, ``throughput``
   * - L1
     - Reset of adapter A alone, with flits in flight both ways
     - ``ptm_tb_top.u_cover.reset_a_mid_traffic``
     - ``reset_a``, ``reset_delivery``, ``short_reset``
   * - L2
     - Reset of adapter B alone, with flits in flight both ways
     - ``ptm_tb_top.u_cover.reset_b_mid_traffic``
     - ``reset_b``, ``reset_delivery``, ``short_reset_b``
   * - L3
     - Link Reset (link enable cleared) with flits in flight both ways
     - ``ptm_tb_top.u_cover.link_reset_mid_traffic``
     - ``link_toggle``, ``reset_delivery``, ``reset_mid_dllp``
   * - L4
     - LinkError with flits in flight both ways
     - ``ptm_tb_top.u_cover.link_error_mid_traffic``
     - ``link_error``, ``reset_delivery``, ``reset_mid_dllp``
   * - L5
     - Retrain with flits in flight both ways
     - ``ptm_tb_top.u_cover.retrain_mid_traffic``
     - ``nak_run_retrain``, ``beat_stall_events``, ``stress``
   * - F1
     - APB access in the first cycle after ``rst_n`` of A rises
     - ``ptm_tb_top.u_cover.apb_after_reset_a``
     - ``reset_a``
   * - F2
     - APB access in the first cycle after ``rst_n`` of B rises
     - ``ptm_tb_top.u_cover.apb_after_reset_b``
     - ``reset_b``
   * - F3
     - APB access in the first Active cycle after a link Reset
     - ``ptm_tb_top.u_cover.apb_after_link_reset``
     - ``first_cycle``
   * - F4
     - APB access in the first Active cycle after a LinkError
     - ``ptm_tb_top.u_cover.apb_after_link_error``
     - ``first_cycle``
   * - F5
     - APB access in the first Active cycle after a Retrain
     - ``ptm_tb_top.u_cover.apb_after_retrain``
     - ``first_cycle``
   * - F6
     - FDI transfer in the first Active cycle after a reset of A
     - ``ptm_tb_top.u_cover.fdi_after_reset_a``
     - ``first_cycle``
   * - F7
     - FDI transfer in the first Active cycle after a reset of B
     - ``ptm_tb_top.u_cover.fdi_after_reset_b``
     - ``first_cycle``
   * - F8
     - FDI transfer in the first Active cycle after a link Reset
     - ``ptm_tb_top.u_cover.fdi_after_link_reset``
     - ``first_cycle``
   * - F9
     - FDI transfer in the first Active cycle after a LinkError
     - ``ptm_tb_top.u_cover.fdi_after_link_error``
     - ``first_cycle``
   * - F10
     - FDI transfer in the first Active cycle after a Retrain
     - ``ptm_tb_top.u_cover.fdi_after_retrain``
     - ``first_cycle``, ``beat_stall_events``
   * - M1
     - Standard mode at ``DLLP_W`` 16: a Flit_Marker flit accepted
     - ``ptm_tb_top.u_cover.g_w16.standard_marker_delivered``
     - ``smoke``, ``marker_replay``, ``replay_storm``
   * - M2
     - Latency-optimized mode at ``DLLP_W`` 16: a flit with a Flit_Marker
       accepted
     - ``ptm_tb_top.u_cover.g_w16.lo_marker_delivered``
     - ``lo_mode``, ``clean_status_lo``, ``mode_switch``
   * - M3
     - Standard mode at ``DLLP_W`` 32: a Flit_Marker flit accepted
     - ``ptm_tb_top.u_cover.g_w32.standard_marker_delivered``
     - ``fc_backpressure_w32``
   * - M4
     - Latency-optimized mode at ``DLLP_W`` 32: a flit with a Flit_Marker
       accepted
     - ``ptm_tb_top.u_cover.g_w32.lo_marker_delivered``
     - ``lo_mode_w32``, ``stress_w32``
   * - I1
     - Exactly-once delivery: a duplicate payload flit is discarded
     - ``ptm_tb_top.u_cover.rx_duplicate``
     - ``lost_ack``, ``window``, ``seq_wrap``
   * - I2
     - In-order delivery: a flit behind a lost one is discarded as go-back-N
       fill
     - ``ptm_tb_top.u_cover.rx_gbn_fill``
     - ``replay_storm``, ``seq_wrap``, ``fc_replace_replay``
   * - I3
     - Slot freshness: a waiting DLLP is replaced by a newer one
     - ``ptm_tb_top.u_cover.lp_dllp_replaced``
     - ``fc_replace_replay``, ``rows_32``, ``replay_storm``
   * - I4
     - No NOP on ``fdi_pl_dllp``: a CRC-good flit arrives with a NOP DLLP
     - ``ptm_tb_top.u_cover.rx_nop_dllp``
     - ``smoke``, ``latency``, ``dcls_live``
   * - N1
     - ``ACK_DELAY`` = 0: a NOP flit for an owed ack starts in the cycle the
       ack becomes owed, with nothing else due
     - ``ptm_retry_tb.u_cover.ack_nop_at_delay_0``
     - ``retry ack_delay_exact``
   * - N2
     - ``ACK_DELAY`` = 1: the same NOP flit starts one cycle later
     - ``ptm_retry_tb.u_cover.ack_nop_at_delay_1``
     - ``retry ack_delay_exact``
   * - N3
     - ``REPLAY_TIMEOUT`` = 1: a timeout replay
     - ``ptm_retry_tb.u_cover.replay_timeout_at_1``
     - ``retry replay_timeout_exact``
   * - N4
     - ``REPLAY_TIMEOUT`` = 0: flits stay unacked in Active, with no retirement
       and no replay, for longer than the timer's reset value
     - ``ptm_retry_tb.u_cover.replay_timer_off``
     - ``retry replay_timeout_exact``
   * - N5
     - ``NAK_RUN`` = 1: a Retrain request at the first Nak that replays or the
       first timeout
     - ``ptm_retry_tb.u_cover.retrain_at_nak_run_1``
     - ``retry nak_run_exact``, ``retry meetings``
   * - N6
     - ``NAK_RUN`` = 0: two replays from Naks or timeouts with no retirement
       between, and no Retrain request
     - ``ptm_retry_tb.u_cover.nak_run_off``
     - ``retry nak_run_exact``
   * - N7
     - A replay timer expiry in the cycle of a retiring ack, which wins
     - ``ptm_retry_tb.u_cover.expiry_meets_retiring_ack``
     - ``retry meetings``
   * - N8
     - A Nak that retires flits and asks for a replay at ``NAK_RUN`` = 1
     - ``ptm_retry_tb.u_cover.retiring_nak_at_nak_run_1``
     - ``retry meetings``
   * - N9
     - On the macro build, a replayed flit that waits at least one cycle for a
       credit, so that bank 0 is read again while it waits
     - ``ptm_retry_tb.u_cover.replay_after_credit_wait``
     - ``retry random_a_macro``
   * - N10
     - A Nak asking for a replay arrives while the transmit path is full
       (``fdi_pl_trdy`` low with a beat offered, ``rdi_pl_trdy`` low with a
       beat waiting), and the replay leaves after the release
     - ``ptm_tb_top.u_cover.replay_after_full_stall``
     - ``replay_backpressure``, ``replay_backpressure_macro``
   * - N11
     - An RDI beat in the late end's first Active cycle after a skewed link-up
     - ``ptm_tb_top.u_cover.rx_beat_at_late_link_up``
     - ``linkup_restart_beat``
   * - N12
     - The two ends hear link-up (``rdi_pl_state_sts`` from Reset to Active) in
       different cycles
     - ``ptm_tb_top.u_cover.link_up_skewed``
     - ``smoke``, ``replay_storm``, ``stress``
   * - N13
     - A CRC-bad flit whose error lies in byte 2 (SEQ) alone
     - ``ptm_tb_top.u_cover.rx_crc_bad_seq_byte``
     - ``crc_seq_byte``
   * - N14
     - A CRC-bad flit whose error lies in byte 3 (ACK_SEQ) alone
     - ``ptm_tb_top.u_cover.rx_crc_bad_ack_byte``
     - ``crc_ack_byte``
   * - N15
     - ``fdi_pl_nio_req`` rises at edge F + n + 1 for a DLLP whose last beat
       came at edge F while no DLLP waited
     - ``ptm_dllp_tx_tb.u_cover.nio_rise_exact``
     - ``dllp_tx refresh_exact``, ``dllp_tx refresh_exact_w32``
   * - N16
     - ``REFRESH`` = 0: a DLLP waits at the head of the queue for longer than
       the reset period with ``fdi_pl_nio_req`` low
     - ``ptm_dllp_tx_tb.u_cover.refresh_off_long_wait``
     - ``dllp_tx refresh_zero``, ``dllp_tx refresh_zero_w32``
   * - N17
     - A write of 0 to ``REFRESH`` takes a raised ``fdi_pl_nio_req`` low
       without a pick
     - ``ptm_dllp_tx_tb.u_cover.nio_fall_at_refresh_zero``
     - ``dllp_tx refresh_zero``, ``dllp_tx refresh_zero_w32``
   * - N18
     - A pick at edge L + 2, the first after the accept edge, takes the DLLP
       whose last beat came at edge L
     - ``ptm_dllp_tx_tb.u_cover.pick_at_first_eligible_edge``
     - ``dllp_tx eligible_exact``, ``dllp_tx eligible_exact_w32``
   * - N19
     - A DLLP waits when the link leaves Active at the edge that would commit
       its NOP flit, and a newer value for its slot replaces it during the
       Retrain. The first flit after the Retrain carries the newer value.
     - ``ptm_tb_top.u_cover.lp_dllp_replaced_in_retrain``
     - ``retrain_commit``
   * - N20
     - A NOP flit for an owed ack would commit at the edge the link leaves
       Active with no DLLP waiting, and a DLLP is stored during the Retrain.
       The NOP flit carries it after the Retrain.
     - ``ptm_tb_top.u_cover.lp_dllp_stored_in_retrain``
     - ``retrain_commit``
   * - N21
     - ``fdi_pl_nio_req`` rises during Retrain for a DLLP that was waiting
       when the link left Active (``REFRESH`` = 5)
     - ``ptm_tb_top.u_cover.nio_request_in_retrain``
     - ``retrain_commit``
   * - N22
     - A payload flit with the expected SEQ has its beat 1 sampled at edge B,
       and ``fdi_pl_state_sts`` first shows Reset in the cycle that ends at
       B + 3, after a Reset reported by the physical layer or a ``CTRL``
       write that clears link enable. The flit is accepted and delivered.
     - ``ptm_tb_top.u_cover.rx_accept_at_reset_edge``
     - ``reset_at_decision``
   * - N23
     - The same with LinkError reported in the cycle that ends at B + 2
     - ``ptm_tb_top.u_cover.rx_accept_at_link_error_edge``
     - ``reset_at_decision``
   * - N24
     - A flit with the DLP flag over a zero DLP or with an unclassified DLLP
       is accepted at edge D, and the link state enters Reset at D + 1 or
       D + 2. The bad DLP is counted and flagged.
     - ``ptm_tb_top.u_cover.rx_bad_dlp_before_reset``
     - ``reset_after_decision``
   * - N25
     - ``rst_n`` of one adapter low for exactly one cycle with flits in
       flight both ways, followed by an APB access in the first cycle after
       it
     - ``ptm_tb_top.u_cover.reset_one_cycle``
     - ``reset_one_cycle_a``, ``reset_one_cycle_b``
   * - AB1
     - A DLLP from a stack that no map row takes
     - ``ptm_arb_tb.u_cover.tx_dllp_unmapped``
     - ``arb_bad_dllp``, ``arb_bad_dllp_w32``, ``arb_registers``
   * - AB2
     - A DLLP from the adapter that no map row takes
     - ``ptm_arb_tb.u_cover.rx_dllp_unmapped``
     - ``arb_bad_dllp``, ``arb_bad_dllp_w32``, ``arb_random``
   * - AB3
     - ``sN_lp_dllp_ofc`` changing between the beats of a DLLP (``DLLP_W`` 16
       only)
     - ``ptm_arb_tb.u_cover.tx_dllp_ofc_change``
     - ``arb_bad_dllp``, ``arb_random``
   * - AB4
     - All-zero DLLP from a stack
     - ``ptm_arb_tb.u_cover.tx_dllp_zero``
     - ``arb_bad_dllp``, ``arb_bad_dllp_w32``, ``arb_registers``
   * - AB5
     - Optimized_Update_FC with bit 31 set from a stack
     - ``ptm_arb_tb.u_cover.tx_dllp_ofc_bit31``
     - ``arb_bad_dllp``, ``arb_bad_dllp_w32``
   * - AB6
     - A received DLLP that the map restores to all zero or to an
       Optimized_Update_FC with bit 31 set
     - ``ptm_arb_tb.u_cover.rx_dllp_restored_bad``
     - ``arb_bad_dllp``, ``arb_bad_dllp_w32``
   * - AB7
     - A DLLP that finds its stack's queue full, seen as a nonzero
       ``CNT_DLLP_FULL`` read
     - ``ptm_arb_tb.u_cover.dllp_queue_full``
     - ``arb_dllp_full``, ``arb_dllp_replace``
   * - AB8
     - A data flit from the adapter for a stack that shows Reset, that is of an
       old session
     - ``ptm_sys_tb.u_cover.rx_flit_stack_reset``
     - ``stack_hs_t2``, ``stack_hs_t4``, ``stack_disable_one_end``
   * - AB9
     - A DLLP from the adapter whose row names a stack that shows Reset
     - ``ptm_arb_tb.u_cover.rx_dllp_stack_reset``
     - ``arb_rx_drop``, ``arb_disable``, ``arb_msg_bad``
   * - AB10
     - A message flit with an unknown code
     - ``ptm_sys_tb.u_cover.msg_unknown_code``
     - ``stack_hs_t17``
   * - AB11
     - A message that the state does not expect: ACTIVE(N) while got is set, or
       RESET(N) while got is set and sent is clear
     - ``ptm_sys_tb.u_cover.msg_unexpected``
     - ``stack_hs_t17``
   * - AB12
     - Beat 0 from a stack with byte 0 bit 7 or 6 set
     - ``ptm_arb_tb.u_cover.flit_bits_set``
     - ``arb_stack_bits``, ``arb_random``
   * - AB13
     - A map write refused because a stack that the row names, before or after
       the write, is Active
     - ``ptm_arb_tb.u_cover.map_write_refused``
     - ``arb_map_refused``, ``arb_random``
   * - AB14
     - ``WEIGHT`` written while flits of both stacks are in flight
     - ``ptm_arb_tb.u_cover.weight_write_mid_traffic``
     - ``arb_weight_change``, ``arb_random``
   * - AB15
     - An Active stack disabled at one end while the far end keeps it enabled,
       then enabled again and Active at both ends
     - ``ptm_sys_tb.u_cover.disable_one_end``
     - ``stack_disable_one_end``, ``stack_hs_t6``
   * - AB16
     - An Active stack disabled at both ends in the same cycle
     - ``ptm_sys_tb.u_cover.disable_both_ends``
     - ``stack_disable_both_ends``, ``stack_map_refused``, ``stack_hs_t15``
   * - AB17
     - A stack disabled, enabled and disabled again at one end before it is
       Active again
     - ``ptm_sys_tb.u_cover.disable_twice``
     - ``stack_disable_twice``
   * - AB18
     - An Active stack disabled while its flits pass its port both ways
     - ``ptm_sys_tb.u_cover.disable_mid_traffic``
     - ``stack_disable_one_end``, ``stack_hs_t6``, ``stack_hs_t14``
   * - AB19
     - An Active stack disabled between beat 0 and beat 1 of a flit at its port
     - ``ptm_sys_tb.u_cover.disable_mid_flit``
     - ``stack_disable_mid_flit``, ``stack_hs_t17``
   * - AB20
     - An Active stack disabled in the middle of a DLLP at its port (``DLLP_W``
       16 only)
     - ``ptm_sys_tb.u_cover.disable_mid_dllp``
     - ``stack_disable_mid_dllp``
   * - AB21
     - The adapter enters Reset with flits in flight both ways
     - ``ptm_arb_tb.u_cover.link_reset_mid_traffic``
     - ``arb_link_reset``, ``arb_random``, ``arb_handshake``
   * - AB22
     - The adapter enters Retrain with flits in flight both ways
     - ``ptm_arb_tb.u_cover.retrain_mid_traffic``
     - ``arb_retrain``, ``arb_random``, ``arb_handshake``
   * - AB23
     - Reset of one end with flits in flight both ways
     - ``ptm_sys_tb.u_cover.reset_b_mid_traffic``
     - ``stack_reset_end``, ``stack_reset_delivery``
   * - AB24
     - Reset of one end between the two beats of a delivery, from the adapter
       or to a stack
     - ``ptm_sys_tb.u_cover.reset_in_delivery``
     - ``stack_reset_delivery``
   * - AB25
     - APB access in the first cycle after ``rst_n`` rises
     - ``ptm_arb_tb.u_cover.apb_after_reset``
     - ``arb_reset``, ``arb_reset_init``
   * - AB26
     - Beat 0 from the adapter whose beat 1 does not follow in the next cycle
     - ``ptm_arb_tb.u_cover.rx_lone_beat0``
     - ``arb_msg_bad``
   * - A1
     - A stack disabled at one end while Active at both, and the far end's
       stack shows Reset while the far end keeps it enabled
     - ``ptm_sys_tb.u_cover.far_follows_disable``
     - ``stack_disable_one_end``, ``stack_hs_t6``
   * - A2
     - A replaceable DLLP accepted at the edge at which the newest entry of its
       queue, of the same byte 0 and kind, is taken, so it joins the tail
     - ``ptm_arb_tb.u_cover.dllp_replaced_at_take``
     - ``arb_dllp_replace``
   * - A3
     - An all-zero DLLP from a stack whose map row would rewrite byte 0 to a
       nonzero value
     - ``ptm_arb_tb.u_cover.tx_dllp_zero_mapped_nonzero``
     - ``arb_bad_dllp``, ``arb_bad_dllp_w32``, ``arb_registers``
   * - A4
     - Reset of one end while both stacks are Active at both ends, and both
       stacks of the far end show Reset
     - ``ptm_sys_tb.u_cover.far_follows_reset``
     - ``stack_reset_end``, ``stack_reset_delivery``
   * - A5
     - Reset of one end between the two beats of a delivery
     - ``ptm_sys_tb.u_cover.reset_in_delivery``
     - ``stack_reset_delivery``
   * - AL1
     - Reset of end A alone, with flits in flight both ways
     - ``ptm_sys_tb.u_cover.reset_a_mid_traffic``
     - ``stack_reset_end``
   * - AL2
     - Reset of end B alone, with flits in flight both ways
     - ``ptm_sys_tb.u_cover.reset_b_mid_traffic``
     - ``stack_reset_end``, ``stack_reset_delivery``
   * - AL3
     - ``rst_n`` of the arbiter with flits in flight both ways
     - ``ptm_arb_tb.u_cover.reset_mid_traffic``
     - ``arb_reset``, ``arb_reset_init``
   * - AL4
     - Link Reset with flits in flight both ways
     - ``ptm_arb_tb.u_cover.link_reset_mid_traffic``
     - ``arb_link_reset``, ``arb_random``
   * - AL5
     - LinkError with flits in flight both ways
     - ``ptm_sys_tb.u_cover.link_error_mid_traffic``
     - ``stack_link_reset``, ``stack_hs_t10``, ``stack_hs_t14``
   * - AL6
     - Retrain with flits in flight both ways
     - ``ptm_sys_tb.u_cover.retrain_mid_traffic``
     - ``stack_retrain``, ``stack_hs_t12``
   * - AL7
     - One stack disabled at one end with its flits in flight both ways
     - ``ptm_sys_tb.u_cover.disable_mid_traffic``
     - ``stack_disable_one_end``, ``stack_hs_t6``
   * - AF1
     - APB access in the first cycle after ``rst_n`` of the arbiter rises
     - ``ptm_arb_tb.u_cover.apb_after_reset``
     - ``arb_reset``, ``arb_reset_init``
   * - AF2
     - APB access to the arbiter of end A in the first cycle after its
       ``rst_n`` rises
     - ``ptm_sys_tb.u_cover.apb_after_reset_a``
     - ``stack_reset_end``
   * - AF3
     - APB access to the arbiter of end B in the first cycle after its
       ``rst_n`` rises
     - ``ptm_sys_tb.u_cover.apb_after_reset_b``
     - ``stack_reset_end``
   * - AF4
     - ``rst_n`` of one end low for exactly one cycle with flits in flight
       both ways, and an APB access to its arbiter in the first cycle after
       it
     - ``ptm_sys_tb.u_cover.reset_one_cycle``
     - ``stack_reset_one_cycle``, ``stack_reset_one_cycle_w32``
   * - AM1
     - ``DLLP_W`` 16: DLLPs of the two stacks back to back on ``ad_lp_dllp``
     - ``ptm_arb_tb.u_cover.g_w16.merge_back_to_back``
     - ``arb_dllp_rate``, ``arb_random``, ``arb_smoke``
   * - AM2
     - ``DLLP_W`` 32: DLLPs of the two stacks back to back on ``ad_lp_dllp``
     - ``ptm_arb_tb.u_cover.g_w32.merge_back_to_back``
     - ``arb_dllp_rate_w32``, ``arb_random_w32``, ``arb_bad_dllp_w32``
   * - AM3
     - ``DLLP_W`` 16: every stack of both ends takes a flit and a DLLP
     - ``ptm_sys_tb.u_cover.g_w16.all_stacks_delivered``
     - ``stack_smoke``, ``stack_storm``, ``stack_retrain``
   * - AM4
     - ``DLLP_W`` 32: every stack of both ends takes a flit and a DLLP
     - ``ptm_sys_tb.u_cover.g_w32.all_stacks_delivered``
     - ``stack_w32``
   * - AW1
     - Weights 1:1: one flit of stack 0 between flits of stack 1, all at the
       full rate
     - ``ptm_arb_tb.u_cover.share_1_1``
     - ``arb_share_1_1``, ``arb_throughput_both``
   * - AW2
     - Weights 3:1: three flits of stack 0 between flits of stack 1, all at the
       full rate
     - ``ptm_arb_tb.u_cover.share_3_1``
     - ``arb_share_3_1``
   * - AW3
     - Weights 15:1: fifteen flits of stack 0 between flits of stack 1, all at
       the full rate
     - ``ptm_arb_tb.u_cover.share_15_1``
     - ``arb_share_15_1``, ``arb_weight_change``
   * - AH1
     - RESET owed, message grant: RESET(N) sent
     - ``ptm_sys_tb.u_cover.hs_reset_granted``
     - ``stack_disable_one_end``, ``stack_hs_t1``, ``stack_hs_t6``
   * - AH2
     - Enabled, sent clear, no RESET owed, message grant: ACTIVE(N) sent
     - ``ptm_sys_tb.u_cover.hs_active_granted``
     - ``stack_smoke``, ``stack_hs_t11``, ``stack_hs_t13``
   * - AH3
     - Enabled, sent clear, enable cleared before the grant: the ACTIVE(N) is
       withdrawn
     - ``ptm_sys_tb.u_cover.hs_active_withdrawn``
     - ``stack_hs_t13``
   * - AH4
     - Active, enable cleared: RESET(N) owed
     - ``ptm_sys_tb.u_cover.hs_disable_active``
     - ``stack_disable_one_end``, ``stack_hs_t6``, ``stack_hs_t14``
   * - AH5
     - Sent set, got clear, enable cleared: our ACTIVE(N) stands
     - ``ptm_sys_tb.u_cover.hs_disable_waiting``
     - ``stack_hs_t1``, ``stack_hs_t3``, ``stack_hs_t4``
   * - AH6
     - Sent set, got clear, no RESET owed, enable set again: no change
     - ``ptm_sys_tb.u_cover.hs_reenable_waiting``
     - ``stack_hs_t3``
   * - AH7
     - RESET owed, enable set again: RESET(N), then ACTIVE(N)
     - ``ptm_sys_tb.u_cover.hs_reenable_reset_owed``
     - ``stack_hs_t6``, ``stack_hs_t7``
   * - AH8
     - Got clear, enabled, ACTIVE(N) received: got set
     - ``ptm_sys_tb.u_cover.hs_active_rx_enabled``
     - ``stack_smoke``, ``stack_hs_t11``
   * - AH9
     - Got clear, sent set, enable clear, ACTIVE(N) received: RESET(N) owed
     - ``ptm_sys_tb.u_cover.hs_active_rx_sent``
     - ``stack_hs_t1``, ``stack_hs_t2``, ``stack_hs_t4``
   * - AH10
     - Got clear, sent clear, enable clear, ACTIVE(N) received: held
     - ``ptm_sys_tb.u_cover.hs_active_rx_held``
     - ``stack_hs_t10``, ``stack_hs_t3``, ``stack_disable_one_end``
   * - AH11
     - Active, RESET(N) received: Reset, and a new ACTIVE(N) if enabled
     - ``ptm_sys_tb.u_cover.hs_reset_rx_active``
     - ``stack_disable_one_end``, ``stack_hs_t6``, ``stack_hs_t8``
   * - AH12
     - Got clear, RESET(N) received: ignored, as it crossed our own
     - ``ptm_sys_tb.u_cover.hs_reset_rx_crossed``
     - ``stack_hs_t5``, ``stack_hs_t15``
   * - AH13
     - The adapter enters Reset or LinkError while a flag of a stack is set
     - ``ptm_sys_tb.u_cover.hs_link_down``
     - ``stack_link_reset``, ``stack_hs_t10``, ``stack_hs_t14``
   * - AH14
     - The adapter enters Retrain while a stack is Active
     - ``ptm_sys_tb.u_cover.hs_retrain``
     - ``stack_retrain``, ``stack_hs_t12``, ``stack_hs_t13``
   * - AH15
     - Active, data flit received during Retrain: delivered
     - ``ptm_sys_tb.u_cover.hs_deliver_in_retrain``
     - ``stack_retrain``, ``stack_hs_t12``
   * - AH16
     - Not Active, data flit received: dropped
     - ``ptm_sys_tb.u_cover.rx_flit_stack_reset``
     - ``stack_hs_t2``, ``stack_hs_t4``

Every row is hit by the tests it names in ``make coverage``. The cases that
the table cannot show, because no test makes them or the ports cannot reach
them, are in the known issues list.


Planted faults in the retry timers
----------------------------------

The exact retry unit tests were checked against one-line faults in the
timer, Nak-run and meeting logic of ``ptm_retry``. These are deliberate test
bugs. Each was applied to a copy of the RTL with the mutant runner
(``make mutants`` given a table of its own, ``MUTANT_TABLE``) at the time of
writing, and each test in the last column was run against it at seed 1 and
failed. They are not part of the mutant table that ``make mutants``
runs by default. The old and new texts show the changed part of the line.

.. list-table::
   :header-rows: 1
   :widths: 26 26 26 22

   * - Fault
     - Old text
     - New text
     - Killed by
   * - The timeout no longer yields to a retirement in its cycle
     - ``&& !retire && !replay_q``
     - ``&& !replay_q``
     - ``retry meetings``
   * - The Retrain request ignores the rule for a retiring Nak
     - ``(retire ? first_at_limit : run_at_limit)``
     - ``run_at_limit``
     - ``retry nak_run_exact``, ``retry meetings``, ``retry nak_run``
   * - Ack delay one cycle late
     - ``ack_timer_q >= ctrl.cfg.ack_delay``
     - ``ack_timer_q > ctrl.cfg.ack_delay``
     - ``retry ack_delay_exact``, ``retry nop_due``
   * - Ack delay one cycle early
     - ``ack_timer_q >= ctrl.cfg.ack_delay``
     - ``ack_timer_q + 1'b1 >= ctrl.cfg.ack_delay``
     - ``retry ack_delay_exact``, ``retry nop_due``
   * - Replay timer one cycle late
     - ``replay_timer_q >= ctrl.cfg.replay_timeout``
     - ``replay_timer_q > ctrl.cfg.replay_timeout``
     - ``retry replay_timeout_exact``, ``retry meetings``,
       ``retry nak_run_exact``, ``retry timeout``, ``retry nak_run``
   * - Replay timer one cycle early
     - ``replay_timer_q >= ctrl.cfg.replay_timeout``
     - ``replay_timer_q + 1'b1 >= ctrl.cfg.replay_timeout``
     - ``retry replay_timeout_exact``, ``retry meetings``,
       ``retry nak_run_exact``, ``retry timeout``, ``retry nak_run``
   * - Nak run one step late
     - ``nak_run_q + 8'd1 >= ctrl.cfg.nak_run``
     - ``nak_run_q >= ctrl.cfg.nak_run``
     - ``retry nak_run_exact``, ``retry meetings``, ``retry nak_run``
   * - Nak run one step early
     - ``nak_run_q + 8'd1 >= ctrl.cfg.nak_run``
     - ``nak_run_q + 8'd2 >= ctrl.cfg.nak_run``
     - ``retry nak_run_exact``, ``retry meetings``, ``retry nak_run``
   * - A retiring Nak requests Retrain at ``NAK_RUN`` = 2 too
     - ``ctrl.cfg.nak_run <= 8'd1``
     - ``ctrl.cfg.nak_run <= 8'd2``
     - ``retry nak_run_exact``, ``retry meetings``
   * - ``REPLAY_TIMEOUT`` = 0 no longer turns the timer off
     - ``timer_on = (ctrl.cfg.replay_timeout != '0)``
     - ``timer_on = 1'b1``
     - ``retry replay_timeout_exact``, ``retry nak_run_exact``,
       ``retry ack_delay_exact``, ``retry meetings``
   * - ``NAK_RUN`` = 0 no longer turns the Nak run off
     - ``run_on = (ctrl.cfg.nak_run != '0)``
     - ``run_on = 1'b1``
     - ``retry nak_run_exact``

The first fault was also run against ``retry timeout``,
``retry replay_timeout_exact``, ``retry nak_run_exact``, ``retry nak_run``
and ``retry random_a``, and all five passed. Only ``retry meetings`` places a
retiring ack in the expiry cycle.
