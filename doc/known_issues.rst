Known issues
============

This list holds every failing test, missed target, unbuilt feature and known
weakness of the block as it stands. A test named in ``dv/known_failing.list``
is reported by ``make test`` but does not fail it.

Failing tests
-------------

No test in the top-level or unit lists fails at its listed seed, and
``dv/known_failing.list`` is empty.

Sign-off steps not run
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - State
   * - Place and route (``make pnr``)
     - Not built. The layout of the full adapter, or of its units from one
       configuration and SDC, has not been run, so no routed netlist, router
       DRC count or slow- and fast-corner slack after routing exists. Only
       ``make synth`` has timed the design, on synthesis's own layout
       estimate.
   * - Equivalence of the routed netlist to the RTL
     - Not run, because no routed netlist exists.
   * - Gate-level simulation
     - Not run. The synthesized netlist has not been simulated with a
       top-level test, nor started from X to check that every control output
       is known after reset.
   * - Fast-corner timing
     - ``make synth`` reports the slow corner only. Hold at the fast corner
       needs the layout.

Weaknesses
----------

* The plan's area budget of roughly 60,000 cells is exceeded: ``make synth``
  gives 103,261 cells, 25,057 of them registers. Most of the excess is the
  RDI transmit output FIFO of four whole flits (8,192 flops with their enable
  and read multiplexers) and the datapath registers of the two CRC
  pipelines. Synthesis without clock gating keeps an enable multiplexer on
  every storage flop.

* Counter saturation is not exercised. Reaching it takes 2^32 events, so no
  simulation reaches the saturating branch of the counters (the one line of
  ``ptm_ctrl`` that coverage reports unreached). The same holds for the
  16-bit saturation of the ack timer in the retry unit and of a slot's age
  in the DLLP store.
* The receive holds never replace or drop a DLLP at ``DLLP_W`` 16 or 32,
  because the ``fdi_pl_dllp`` serializer drains a hold as fast as DLPs can
  arrive. ``CNT_DLLP_RX_REPLACED``, ``CNT_DLLP_RX_DROP_NOREPLACE`` and the
  error class ``ERR_DLLP_RX_DROP`` therefore cannot be raised from the ports.
  The shared slot logic behind them is exercised in the transmit store.
* The two-flit rule for an accepted Update_FC holds only when no older DLLP
  is waiting, as the specification states. With a DLLP offered in every flit,
  a backlog that forms at link-up persists, and at ``DLLP_W`` 32 six and 24
  of about 4,000 DLLPs took a third flit in ``throughput_w32``.
* A Nak that asks for a replay in the cycle a new flit starts makes that flit
  leave twice: once new, once as the last flit of the replay. The receiver
  drops the first copy as go-back-N fill, so only one flit time is lost.
* The replay proof constrains the replay timeout to 1 to 12 cycles, the ack
  delay to 1 to 8 and the Nak-run threshold to 1 to 6, so that timeouts
  happen within reach of the prover. The settings of 0 are not in the proof.
* Hand-planted faults in the retry unit showed two meetings that no test
  tells apart: a replay timeout in the same cycle as a retiring ack, and a
  Nak that both retires flits and asks for a replay with ``NAK_RUN`` at 1.
* The top-level ``timers`` and ``timers_zero`` tests check each timer to
  the edge at the ports, but only in directed cases on an idle link: one
  lost flit or one lost ack at a time, and ``fdi_pl_nio_req`` only for
  DLLPs that wait behind a stalled output register. In the other top-level
  tests ``fdi_pl_nio_req`` and ``rdi_lp_state_req`` are not predicted.
* No test sends an RDI beat in the cycle the receive beat count restarts at
  link-up. The specification allows it when the physical layer reports
  Active to one end a cycle or more before the other, which the channel
  model never does, so coverage reports that branch of ``ptm_rdi_rx``
  unreached.
* The channel model reports link states to the two ends up to three cycles
  apart, drawn from the seed (seeds 1, 2 and 3 give A two cycles late, B one
  cycle late and B two cycles late), or as ``+LINK_SKEW`` forces it. A skew
  this small never brings the early end's first beat into the late end's
  first cycle of Active, because that beat needs about half the round trip
  plus six cycles to arrive. Only ``linkup_restart_beat`` builds that case,
  with a skew of half the round trip plus 24 cycles. No test puts a beat in
  the first Active cycle after a Retrain, where a half-received flit is
  dropped in the same cycle.
* The scoreboard checks some outcomes at the ports rather than predicting
  them exactly. ACK_SEQ must never step back and must stay within 64 behind and 4 ahead of
  the flits delivered.
* The reference model judges every flit at each adapter's RDI input, and at
  the end of every top-level test the eleven receive-decision counters, from
  ``CNT_RX_FLIT_GOOD`` to ``CNT_RX_NAK_RETRY``, must equal its counts. Counter
  writes and ``rst_n`` restart the counts, so tests that clear counters are
  checked from the clear on. The specification does not say whether a flit
  whose beat 1 is taken just before the link state enters Reset is still
  judged. The model leaves open the decisions on flits whose beat 1 came
  within 7 cycles of that point (the RDI-to-FDI latency limit of 6 cycles
  plus one), and the counters are then checked against a range. The design
  drops such flits uncounted, as ``link_toggle`` at seed 1 shows.
* Nak retries are predicted from the ports. The model starts the retry timer
  at the start edge of each Nak flit, which is its commit point minus three
  while the transmit path is unloaded, and checks ``CNT_RX_NAK_RETRY``
  exactly there. On a loaded path the specification still bounds the start
  edge by the request edge plus one and the commit point minus three, so a
  retry whose window meets the close of its episode may or may not be made.
  The counter is then checked against a range, and the Nak flits leaving RDI
  against ``CNT_RX_NAK_SCHED`` plus ``CNT_RX_NAK_RETRY`` less the requests
  withdrawn or discarded, with one allowance for each such open case. The
  model hears of a close two edges ahead from the decision edge, and of a
  Nak flit only when its beat 0 shows, so a request that meets a close is
  settled when that flit shows or four edges after the close.
* In ``crc_log`` the corrupted flit's SEQ byte happened to arrive intact on
  every seed run, so the log of a CRC-bad flit whose SEQ itself is corrupted
  is not exercised.
  the flits delivered. The counters of receive decisions (duplicate,
  go-back-N fill, sequence gap, Naks scheduled) are checked exactly only in
  directed tests and as nonzero elsewhere.
* The coverage run checks that every cover property in the benches and
  checkers is hit, but no test plan lists the cover points that should
  exist.
* No test sends an Ack for a sequence already retired or a Nak for a
  sequence not yet sent. The channel's aimed faults move ACK_SEQ only ahead
  (``bad_ack``) or make a Nak behind the acked sequence
  (``bad_nak_retired``), so the other two inputs of the ``ERR_ACK_BAD`` class
  are not exercised. The test plan's row B7 is hit by the unsent Ack alone.
* The receive-hold drop above is covered in the test plan only as its
  attempt: two DLLPs of a non-replacing row reaching one hold in
  consecutive flits (row B17). The drop itself is never made.
* The unit test ``dllp_tx flush`` presents its half DLLP in the same cycle
  that the link state goes to Reset, so, as we read the bench, the beat is
  ignored rather than cut off. The cut of a DLLP by a link Reset is made at
  the top level by ``reset_mid_dllp`` and others (test plan row R12).
* The top-level cover points of the test plan keep their own trackers of
  the sequence window, the acks and the DLLP slots at the ports. They only
  decide cover points and check nothing, and where a DLLP pick meets an
  accept they may count a fresh fill as a replacement.
* Verilator inlines the whole top-level testbench into one function, so the
  coverage build compiles the generated model without optimization.
* The retry unit reads bank 0 ahead of a replayed flit and may use the read
  data several cycles later, while the replay waits for an output credit. The
  platform's macro views do not say whether the read data holds through idle
  cycles. Our simulation model of the macro holds it, and no write reaches
  the bank in between.
* The retry unit does not yet follow the specification in two points, as
  found in the retry unit tests. For class 7
  it logs the received ACK_SEQ and ``acked`` instead of ``acked`` + 1 and
  ``next`` - 1 when a flit with ack fields arrives in the timeout cycle. For
  class 8 from the Nak run it logs the Nak's ACK_SEQ and the ``acked`` before
  the retirement instead of ``acked`` + 1 after it and ``next`` - 1. The
  fields of classes 0 to 6, the receive-side zero values and the receive
  Retrain log follow the specification. At the top level ``timers_zero``
  sees no Retrain request with ``NAK_RUN`` = 0 over 222 replays and 156
  Naks, and ``timers`` sees the class 8 fields of a Nak run whose last Nak
  retires nothing. Neither of the two points above is reached there.
  the bank in between. On a copy of the model whose read data is valid only
  in the cycle after a read, ``replay_backpressure_macro`` and
  ``replay_storm_macro`` fail at their first replay at seed 1. The first
  the bank in between. In a run by hand on a copy of the model whose read
  data is valid only in the cycle after a read, ``replay_backpressure_macro``
  and ``replay_storm_macro`` fail at their first replay at seed 1. The first
  replayed flit is intact, and from the second one on the protocol bytes of
  beat 0 differ from the first copy. That fits the prefetch that the
  microarchitecture describes, with a replayed flit's bank 0 word read ahead
  of the cycle it is used in.
* No directed test starts a replay while the output buffer is full and
  ``rdi_pl_trdy`` is held low. The top-level ``backpressure`` test sees no
  replay at seed 1. A replay that waits for a credit is reached in the random
  retry unit tests, which drop credit at random.
* The reference model keeps the first-error log of each adapter from the
  events at its ports, and ``check_log`` compares ``ERR_LOG`` with it in the
  ``bad_*`` receive tests, ``irq_classes`` (every class it raises, the log
  cleared before each), ``lost_ack``, ``nak_run_retrain``, ``crc_log``, the
  ``crc_*_byte`` tests, ``seq_gap``, ``nop_only_retrain``, ``timers``,
  ``timers_zero`` and ``log_same_cycle``. It does not read ``ERR_LOG`` at the
  end of the random tests. The model cannot tell the cycle of every class
  from the ports, and checks a set of values there:

  - The specification gives no edge at which DLP receive raises classes 14,
    16 and 17 or FDI transmit raises classes 18 and 19. The model places
    them anywhere from the decision edge (or the edge of beat 1 on FDI) to
    the end of the 16-cycle lag of the log.
  - A replay timeout that waited for a loaded transmit path, or followed a
    flit started two edges before, may have fired one edge earlier or in the
    cycle a new flit started. ``log_ref`` may then be one lower.
  - A Retrain request that fits both a Nak four edges earlier and an open
    Nak episode may come from either run, because the model does not keep
    the Nak-run count.
  - An ACK_SEQ beyond the flits seen on RDI, but within the six flits that
    may be started and not yet sent, may be valid or not. The model then
    gives up ``acked`` until the next link Reset.

  A transmit drop of class 10 is seen only once a commit point has passed
  its accept edge. ``log_same_cycle`` builds classes 6 and 8 in one cycle
  (a Nak for a retired flit with ``NAK_RUN`` 1) and checks that class 6 is
  logged. Classes 0 to 4 and 5 or 6 of one flit never meet, because they
  fire at edges B + 2 and B + 3 and flits arrive at least two edges apart.
* The specification does not say whether a replay timer expiry that starts
  nothing, because a replay is under way, raises ``ERR_REPLAY_TIMEOUT``. The
  class table says "replay timer expiry" and the counter counts only
  expiries that start a replay. The log model raises class 7 only for a
  timeout replay it sees start, and no test reads the log after such an
  expiry.
* A Retrain request that meets the link leaving Active is dropped. The
  specification does not say whether ``ERR_RETRAIN`` is still raised. The
  log model sees only requests that show on ``rdi_lp_state_req``.
* The specification does not say in which cycle the replay on the return to
  Active starts at the retry unit's interfaces. The unit testbench takes the
  first cycle in which the link state is Active, which the design matches.
* Five rows of the test plan named tests that pass but no longer reach
  their cover point at seed 1: ``nak_run_retrain`` for a Nak during a replay
  (row C1) and for a half-sent flit rewound by Retrain (row R8),
  ``beat_stall_events`` for the same rewind, ``replay_storm`` for a replay
  that starts after a Flit_Marker flit (row C4), ``link_error`` for a DLLP on
  ``fdi_lp_dllp`` cut by a link Reset (row R12) and ``reset_a`` for a DLLP on
  ``fdi_pl_dllp`` cut the same way (row R12b). ``make coverage`` showed it,
  and so did a run of the five tests on the design and testbench as they
  were before the N rows were added. The rows now name tests that hit the
  cover points at seed 1.
* ``retry nak_mid_replay_macro`` never makes a replayed flit wait for a
  credit at seed 1. The test keeps the output buffer draining every cycle and
  never withholds credit, so on the macro build only ``retry random_a_macro``
  holds a replay for a credit while bank 0 is read again (test plan row N9).
