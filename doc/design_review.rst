Design review
=============

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second review of the plan, once it had
been fixed, found five more cases (P1 to P5). A later review of the code
found nine more points (C1 to C9). For each of those, a test that shows the
point on the design as it stood was added first, and the fix followed. Every
fix below is in the interface specification and the architecture. No
requirement was eased.

A test named here is in the top-level or the unit test list. The table does
not say whether a test passes today, which the known issues list does.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - One Optimized_Update_FC slot shared by every credit type. An OFC(P)
       followed by an OFC(NP) loses the P limit, and an OFC(P) waiting behind
       a newer Update_FC(P) rolls the far limit back.
     - high
     - Optimized_Update_FCs are classified through the table too, so an
       Update_FC and the OFC of one type share a slot and the newest wins.
     - fc_replace_replay, dllp_straddle
   * - R2
     - A corrupted NOP flit on an idle link. The receiver schedules a Nak,
       the sender has nothing to replay, the Nak retry repeats and the Nak
       run requests a Retrain with no flit lost.
     - high
     - A NOP flit carries the last assigned sequence. A NOP with SEQ =
       expected - 1 ends the Nak episode and a newer one schedules a Nak. A
       Nak asking for nothing is not counted in the Nak run and makes a NOP
       flit due.
     - nop_corrupt_idle, retry nop_due, and the protocol model (make model),
       whose invariant forbids a Retrain after a single fault
   * - R3
     - FDI-to-RDI latency of seven cycles, because whole-flit issue made beat
       0 wait for beat 1 and a NOP flit started meanwhile delayed it further.
     - medium
     - The arbiter may start a flit in the cycle its beat 1 is accepted.
       The NOP rule was changed again by P1.
     - latency
   * - R4
     - An accepted Update_FC rode the third flit at best, because the DLP
       was picked three stages before the wire.
     - high
     - The CRC is computed with the DLP and flag as zero, and the last stage
       picks the DLP and corrects the CRC. P4 moved the pick to the output
       register.
     - throughput, throughput_w32, idle_update_fc
   * - R5
     - An accept and a pick of the same slot in one cycle either lose the new
       value or leave the slot valid but out of the order queue, which is a
       credit deadlock.
     - high
     - The pick takes the old value, and the accept treats the slot as
       empty, writes and joins the tail.
     - dllp_tx same_cycle, dllp_tx same_cycle_w32, dllp_tx random, and the
       DLLP store checker's assertions (a valid slot is queued exactly once,
       fill and replace decisions), and the transmit pipeline model.
   * - R6
     - On an idle link an Update_FC waited for the refresh period and then
       an NIO flit, hundreds of cycles.
     - high
     - A waiting DLLP makes a NOP flit due. The refresh timer and
       ``fdi_pl_nio_req`` cover only DLLPs that wait behind flits that cannot
       carry them.
     - idle_update_fc, refresh_nio
   * - R7
     - At ``DLLP_W`` 8 a DLLP takes two flit times and a far side sending one
       per flit overruns ``fdi_pl_dllp``. At 16 a reload gap in the serializer
       does the same.
     - medium
     - Widths 16 and 32 only, and the serializer loads the next hold in the
       cycle the last beat of the previous one leaves.
     - throughput, throughput_w32
   * - R8
     - A Retrain discarded the output FIFO and with it the DLLPs picked into
       its flits, whose slots were already empty.
     - medium
     - The output FIFO keeps whole flits through Retrain, rewinds a half-sent
       flit, and sends them before the replay.
     - retrain_fifo, retry link_events
   * - R9
     - One adapter reset alone while the link stayed Active. Its first ack
       retired flits it never delivered, or both ends went out of window for
       good.
     - high
     - Active is requested only out of reset with link enable set. The
       physical layer needs both requests, so one reset takes both ends to
       Reset. P2 closed the short-reset case.
     - reset_a, reset_b
   * - R10
     - The replay timer and the Nak run ran during Retrain, so on return
       Retrain repeated forever or could never fire again.
     - high
     - Both are held cleared outside Active, and the run clears when a
       Retrain is requested.
     - nak_run_retrain, retry nak_run, retry link_events
   * - R11
     - An Optimized_Update_FC with bit 31 set from the protocol layer became
       a false Flit_Marker at the far end.
     - medium
     - The DLLP store drops and counts it under its own error class.
     - bad_dllp_tx, dllp_tx drops
   * - R12
     - DLLP framing by beat count was lost for good when a reset cut a DLLP
       in half on ``fdi_lp_dllp`` or ``fdi_pl_dllp``.
     - medium
     - On Reset or LinkError both sides drop partial flits and DLLPs, and
       framing restarts at the next Active.
     - reset_mid_dllp, dllp_tx flush
   * - P1
     - A protocol layer stalling between the two beats of a flit blocked
       every NOP flit, so acks, Naks and DLLPs stopped with it.
     - high
     - A NOP flit may start while beat 0 of a new flit is held. The
       priority is replay, then a complete new flit, then a NOP flit.
     - beat_stall, beat_stall_window, beat_stall_events, retry nop_due
   * - P2
     - A reset shorter than the physical layer's reaction joined the old
       Active session, because the adapter requested Active again before the
       link had gone to Reset.
     - high
     - After reset, a cleared link enable or a LinkError the adapter's link
       state stays Reset, and it requests Reset, until the physical layer has
       reported Reset.
     - short_reset, short_reset_b, reset_delivery
   * - P3
     - A link carrying only NOP flits never requested a Retrain however bad
       it was, because a Nak asking for nothing is not counted in the Nak run
       and no unacked flit can time out.
     - medium
     - The receive side counts the Naks its retry timer re-sends since the
       last CRC-good flit and requests a Retrain at ``NAK_RUN``.
     - nop_only_retrain, the link protocol model
   * - P4
     - DLLPs picked before the output FIFO broke the two-flit limit under
       ``rdi_pl_trdy`` backpressure, because up to four flits with old picks
       waited ahead of a new Update_FC.
     - high
     - The pick is made when beat 0 loads the RDI output register, and the
       FIFO holds flits with the DLP and flag zero in their CRC.
     - fc_backpressure, fc_backpressure_w32
   * - P5
     - Sixteen classification rows could not map both DLLPs and
       Optimized_Update_FCs onto sixteen slots.
     - medium
     - 32 rows, 0 to 15 for DLLPs and 16 to 31 for Optimized_Update_FCs.
     - rows_32, fc_replace_replay, dllp_tx classify, regs
   * - C1
     - A Nak starts a replay while the RDI output buffer is full and
       ``rdi_pl_trdy`` stays low for ten cycles. The retry unit had read bank
       0 ahead and used the data cycles later, which the macro views do not
       promise. A macro whose outputs change between reads would have sent a
       corrupted flit with a good CRC.
     - high
     - Bank 0 is read again in every cycle of a replay, so read data is used
       only in the cycle after its read. The simulation models of the macro
       and of the plain array scramble their outputs in every other cycle,
       and the retry checker asserts the rule for both banks.
     - replay_backpressure, replay_backpressure_macro, replay_storm_macro,
       retry nak_mid_replay_macro, retry random_a_macro
   * - C2
     - Timers were checked only to within 8 cycles, so a compare off by one
       or two cycles passed, and the values 0 and 1 had no specified
       meaning. ``REPLAY_TIMEOUT`` = 0 replayed every other cycle.
     - medium
     - Every timer has an exact rule at the ports and at its unit's
       interfaces. ``ACK_DELAY`` = 0 adds no wait, and 0 turns off
       ``REPLAY_TIMEOUT``, ``NAK_RETRY``, ``REFRESH`` and the Retrain
       requests of ``NAK_RUN``.
     - retry ack_delay_exact, retry replay_timeout_exact, retry
       nak_run_exact, dllp_tx refresh_exact, dllp_tx refresh_zero, timers,
       timers_zero
   * - C3
     - A replay timeout in the cycle of a retiring ack, and a Nak that both
       retires flits and asks for a replay with ``NAK_RUN`` at 1. Planted
       faults in the retry unit survived both.
     - medium
     - The specification states each outcome. The retirement wins over the
       timeout, and the retiring Nak requests Retrain while its replay goes
       ahead.
     - retry meetings, with the planted faults listed in the test plan
   * - C4
     - ``ERR_LOG`` held unspecified sequence numbers for the replay-timeout
       and retrain classes, and a timeout that met a non-retiring ack logged
       the ack.
     - low
     - The log fields are specified for every class, with a bit that tells a
       Retrain from the receive Nak retry run. The retry unit logs the
       replay range unless the error is a bad ack or a Nak for a retired
       flit.
     - irq_classes, lost_ack, nak_run_retrain, nop_only_retrain
   * - C5
     - A beat in the cycle the receive framing restarts at link-up, which
       happens when the physical layer reports Active to the two ends a
       cycle or more apart. The channel model never did this.
     - medium
     - The channel model reports link states to the two ends up to three
       cycles apart in every test, drawn from the seed.
     - linkup_restart_beat, and every random test
   * - C6
     - The scoreboard checked the receive-decision counters as nonzero and
       DLLP freshness with a margin of three cycles.
     - medium
     - The reference model judges every flit at each RDI input and predicts
       every receive-decision counter. The cycle in which an accepted DLLP
       can be picked is specified, and every flit's DLP is checked against
       it.
     - every top-level test, dllp_tx eligible_exact
   * - C7
     - No test plan named the cover points that must exist.
     - low
     - The test plan lists every bad input, corner case, review finding,
       reset and mode with its cover point and tests, and the coverage run
       fails on a row that is missing or not hit.
     - ``make coverage``
   * - C8
     - A CRC error in the SEQ byte had never been logged, because the random
       corruption never fell there.
     - low
     - Directed tests flip each bit of the SEQ and the ACK_SEQ byte.
     - crc_seq_byte, crc_ack_byte
   * - C9
     - The README gave the Update_FC figure as a condition of the
       specification instead of the requirement as written.
     - low
     - The README gives the requirement, and for each width how many
       accepted Update_FCs took more than two flits and the most any took.
     - throughput, throughput_w32

The budgets held when the reviewers recomputed them: the ack loop at a
100-cycle round trip is 122 to 124 cycles against the 128 that 64 flits last,
goodput at a flit error rate of 1e-3 is about 94 %, the SRAM's clock-to-output
of 0.22 ns and a ten-level XOR tree of 0.6 ns fit in 2.78 ns, and the block is
roughly 60,000 cells.


Two-stack arbiter
-----------------

The arbiter's plan had one review of its own, by a reviewer who had the
requirements, the arbiter's plan and the adapter's specification. The five
findings (A1 to A5) and their fixes are in the arbiter's part of the
interface specification. A test named here is in the arbiter's standalone
list (``arb_``) or its looped-system list (``stack_``).

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - A1
     - Stack 1 disabled at end A while Active. End B's stack 1 still sees
       Active and keeps sending flits and Update_FCs, which A's adapter acks
       and A's arbiter drops. On re-enable the two ends' sessions disagree,
       with lost flits, stale credits and a possible credit hang. The same
       follows from enables that differ at link-up, or from a map row
       rewritten at one end during traffic.
     - high
     - Each stack has a virtual link state that the ends agree on with
       ACTIVE(N) and RESET(N) message flits in the adapter's reliable
       stream. Flits and DLLPs of an old session are dropped and counted.
       A map row can be written only while the stacks it names are in
       Reset, and any other write is refused with ``pslverr``. The
       handshake was model-checked before its RTL.
     - ``make model`` (arbiter link model), stack_disable_one_end,
       stack_disable_both_ends, stack_disable_twice,
       stack_enable_mismatch, stack_map_refused, arb_map_refused,
       arb_disable
   * - A2
     - Stack 0's queue holds Update_FC-P U1, then Optimized_Update_FC-P O,
       which the adapter keeps in one slot. U2 replaces U1 in place and
       leaves ahead of O, so the slot ends with O, older than U2. A
       replacement in the cycle U1 starts serializing loses U2 or tears U1.
     - medium
     - Only the newest entry of a stack's queue is replaced in place, and
       only while it is neither being serialized nor taken at that edge.
       Otherwise the new DLLP joins the tail.
     - arb_dllp_replace, stack_dllp_fresh
   * - A3
     - Stack 1 sends an all-zero DLLP. The map's XOR makes it nonzero, both
       adapters pass it, and the far arbiter restores it to zero on
       ``s1_pl_dllp``, so a NOP reaches a stack uncounted. The same path
       turns an Optimized_Update_FC with bit 31 set into a false Flit_Marker.
     - medium
     - Both are dropped and counted before the map on transmit, and a
       restored value that is all zero or an Optimized_Update_FC with bit
       31 set is dropped and counted on receive.
     - arb_bad_dllp, stack_bad_dllp
   * - A4
     - The arbiter is reset alone while its adapter stays Active. It may
       have left beat 0 of a flit in the adapter, and while it waits for
       software to bounce the link, everything the far stacks send is acked
       and dropped.
     - medium
     - The arbiter shares ``rst_n`` with its adapter, so its reset is the
       adapter's reset, which takes the link and the far end to Reset.
     - stack_reset_end, arb_reset
   * - A5
     - The adapter's delivery of a flit is cut after beat 0 by its reset.
       The arbiter has already passed beat 0 to the stack, which may pair it
       with the first beat of the next session.
     - low
     - The arbiter never hands a stack a lone beat 0. It delivers beat 0
       only once beat 1 has arrived, and a delivery whose beat 1 does not
       come is discarded and counted.
     - stack_reset_delivery

For the arbiter the reviewer recomputed one flit every two cycles from one
stack or from both, with the next choice settled while beat 1 waits in the
output register; shares of exactly 50 %, 75 % and 93.75 % per round at 1:1,
3:1 and 15:1 and a wait of at most 15 flits of the other stack; one cycle
per beat of added latency each way; a DLLP merge at the adapter's full
``fdi_lp_dllp`` rate; and about 30,000 cells, so the arbiter is laid out
whole. The adapter's two-flit rule for an accepted Update_FC holds at the
adapter's ports, and the specification adds the arbiter's cycles at the
stacks' ports.

PCIe-to-AXI bridge
------------------

The bridge's plan had one review of its own, by a reviewer who had the
requirements and the bridge's plan. The five findings (B1 to B5) and their
fixes are in the bridge's part of the interface specification. Before the
ordering units were written, the ordering model (``model/ptm_axb_order.m``)
checked the fixed plan, and each fault that its broken copies showed is a
directed test as well (rows M1 to M9). A test named here is in the bridge's
standalone list (``axb_``) or its looped list (``axb_loop_``).

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - B1
     - A read with RO passes a posted write. Outbound: a window with RO, PH
       credits exhausted, a master writes A (B OKAY once queued) and then
       reads A, and the MRd leaves ahead of the MWr. Inbound: MWr X then MRd
       X with RO, and the AR goes out before the write's B.
     - high
     - RO never lets a read pass a posted write. NP entries of the transmit
       arbiter and the inbound read gate ignore RO. RO only lets a
       completion pass earlier posted writes.
     - axb_order_mrd_after_p, axb_ro_read_outbound, axb_ro_read_inbound,
       axb_loop_ro, the
       ordering model, the transmit arbiter's checker
   * - B2
     - Inbound MWr D (data) then MWr F (flag, another window) issued back to
       back on one AWID. AXI4 orders same-ID writes only per peripheral and
       for Device memory, so F commits first and a local reader sees the
       flag before the data.
     - high
     - Inbound writes are Device non-bufferable, each inbound window is one
       peripheral, and a write to a different window waits until every
       earlier write is done. The fabric requirement is in the
       specification. The benches' memories reorder same-ID writes to
       different windows unless the bridge ordered them.
     - axb_data_flag, axb_loop_flag, the planted fault that drops the wait
       (mutant table)
   * - B3
     - Link down while the inbound posted buffer is full with AWREADY low.
       The link returns and re-advertises PH 32 and PD 256, 16 more MWr
       find no room, and the old writes' credit returns later give the
       partner 8 KB of credit for a 4 KB buffer. The same for NPH.
     - high
     - At link down inbound TLPs not yet started on AXI are discarded and
       counted, old-session credits are never returned, and
       ``tl_rx_buffers_empty`` stays low until the inbound buffers are
       empty. The transaction layer raises the link only after it rises.
     - axb_buffers_full_link, axb_link_owed_credits, axb_fc_init_wait,
       axb_loop_link_toggle
   * - B4
     - Tag 7 times out (SLVERR) and is reused at once for a read of the same
       size and lower address. The late CplD for the old request matches
       and its data is returned as OKAY for the new one.
     - high
     - A timed-out tag is quarantined for one more full timeout period (or
       until link down), and free tags are handed out in FIFO order.
     - axb_tag_reuse, axb_cpl_timeout, the completion receive unit's
       testbench, the ordering model
   * - B5
     - The target of 0.9 on ``tl_tx`` and on each AXI data channel at once
       needs 1.8 payload beats per cycle on a 256-bit ``tl_tx``, which
       carries at most 1.0.
     - medium
     - The target is at least 0.9 payload beats per cycle summed on
       ``tl_tx``, neither MWr nor CplD below 0.4, with ``tl_rx`` drained at
       the partner's full rate. No requirement changed.
     - axb_perf_mixed
   * - M1
     - An MRd passes an earlier MWr, with RO or without, while P credits
       are withheld.
     - high
     - As B1.
     - axb_order_mrd_after_p, axb_ro_read_outbound
   * - M2
     - A CplD without RO passes an earlier MWr.
     - high
     - Cpl entries carry the count of P queued before them.
     - axb_order_cpl_after_p
   * - M3
     - The window-change wait is left out.
     - high
     - As B2.
     - axb_data_flag, axb_loop_flag
   * - M4
     - The inbound read gate honours RO.
     - high
     - As B1.
     - axb_ro_read_inbound
   * - M5
     - Completion receive returns data before ``posted_done`` reached the
       completion's count.
     - high
     - The completion ordering gate.
     - axb_cpl_gate
   * - M6
     - A quarantined tag is freed at once.
     - high
     - As B4.
     - axb_tag_reuse
   * - M7
     - Credits of the old session are returned after link up.
     - high
     - As B3.
     - axb_link_owed_credits, axb_buffers_full_link
   * - M8
     - Flow control is initialized before ``tl_rx_buffers_empty`` rises.
     - high
     - As B3.
     - axb_fc_init_wait, axb_loop_link_toggle
   * - M9
     - A write discarded at link down never counts as done, so a read of
       the new session waits for ever.
     - high
     - A discarded write counts in ``posted_done`` in order.
     - axb_link_discard_done, axb_link_flap

For the bridge the reviewer recomputed the completion buffer: a
100-cycle completion latency at 32 bytes per cycle keeps about 3.2 KB (13
reads of 256 bytes) in flight, within 8 KB and 32 tags, and a 50-cycle AXI
read latency keeps about 1.6 KB in flight, within the 4 KB inbound
completion data buffer.
