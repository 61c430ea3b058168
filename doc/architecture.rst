Patmos-D2D microarchitecture
============================

Patmos-D2D sits between the protocol layer (FDI) and the die-to-die physical
layer (RDI). On the way out we take 256-byte flits in two 128-byte beats, give
each one a sequence number, the current ack and a DLP, compute a CRC-32 over
it and send it on RDI, and we keep a copy in a 64-entry retry buffer until the
far side acknowledges it. On the way in we check the CRC and the sequence
number, hand every flit to the protocol layer exactly once and in order, and
forward the DLLPs that ride in the DLP bytes on ``fdi_pl_dllp``. Everything
runs on one clock at about 360 MHz, and every stage is planned for 2.78 ns at
the ASAP7 slow corner.

What is visible at the ports and in the registers is in the interface
specification. This page explains how the RTL does it.

::

             FDI                                                        RDI
   fdi_lp_data ──► ptm_fdi_tx ──► ptm_retry ─────────────► ptm_rdi_tx ──► rdi_lp_data
                                    ▲     ▲ avail             ▲ pick  ◄── rdi_pl_trdy
   fdi_lp_dllp ──► ptm_dllp_tx ─────┼─────┴───────────────────┘
   fdi_pl_nio_req ◄──┘              │ ack
   fdi_pl_data ◄── ptm_dlp_rx ◄── ptm_rdi_rx ◄─────────────────────────── rdi_pl_data
   fdi_pl_dllp ◄──┘

               ptm_ctrl: APB, registers, counters, error log, link state
               (settings to every unit, events from every unit)


Units and interfaces
--------------------

Every unit is one module under ``rtl/core`` and talks to its neighbours
through the SystemVerilog interfaces in ``rtl/if``. The top ``ptm_adapter``
only instantiates and connects them and has flat ports.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Module
     - Job
   * - ``ptm_fdi_tx``
     - Takes beats from FDI in Active, clears the adapter-owned fields, decides
       per flit whether it carries a Flit_Marker and whether its DLP is fixed
       (standard-mode marker), and queues the beats for the arbiter.
   * - ``ptm_dllp_tx``
     - Deserializes ``fdi_lp_dllp``, checks and classifies each DLLP, keeps
       sixteen slots with an oldest-first order queue (``ptm_dllp_slots``),
       offers the head on the pick port and runs the refresh request.
   * - ``ptm_retry``
     - Arbiter, sequence numbers, retry SRAM, ack retirement, replay,
       header insertion, replay timer, ack delay and the Nak run.
   * - ``ptm_rdi_tx``
     - CRC-32, the output FIFO with flit credits, the late DLP pick and the
       RDI output register.
   * - ``ptm_rdi_rx``
     - Beat assembly, CRC check, sequence window, Nak scheduling and the Nak
       retry timer, received ack fields and the ack we owe.
   * - ``ptm_dlp_rx``
     - DLP parsing and classification, sixteen holds (``ptm_dllp_slots``
       again), the ``fdi_pl_dllp`` serializer and the cleanup of
       ``fdi_pl_data``.
   * - ``ptm_ctrl``
     - APB slave, configuration, classification table, counters, error status
       and log, interrupt, and link-state sequencing.

Shared pieces live in ``rtl/pkg`` (``ptm_pkg`` with the layout, enums and
register map, and ``ptm_crc_pkg`` with the CRC column tables written by
``ptm_crc_gen.py`` from zlib) and ``rtl/lib`` (``ptm_fifo``, ``ptm_ram_1rw``,
``ptm_dllp_classify``). Assertions sit in bound checker modules in
``rtl/check``, one file per unit with its bind statement.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Interface
     - From, to
     - Carries
   * - ``ptm_ingress_if``
     - fdi_tx, retry
     - The head beat of the ingress FIFO, ``flit_ready`` (beat 0 at the head
       and beat 1 held or being accepted), ``dlp_fixed`` and
       ``pop``.
   * - ``ptm_txbeat_if``
     - retry, rdi_tx
     - Header-complete beats with ``dlp_fixed`` and ``replay``, ``issue``
       when a flit starts, and ``credit`` back from the output FIFO.
   * - ``ptm_pick_if``
     - dllp_tx, rdi_tx and retry
     - The oldest waiting DLLP (``avail``, ``dllp``, ``ofc``) and ``pick``.
       The retry unit sees only ``avail``, to make a NOP flit due.
   * - ``ptm_ack_if``
     - rdi_rx, retry
     - Received ack fields (``rx_valid``, ``rx_nak``, ``rx_seq``), the ack we
       send (``ack_seq``, ``ack_owed``, ``nak_req``) and the
       ``ack_sent``/``nak_sent`` pulses back.
   * - ``ptm_rxflit_if``
     - rdi_rx, dlp_rx
     - Every CRC-good payload or NOP flit, both beats in consecutive cycles,
       with ``deliver`` set when it was accepted in sequence.
   * - ``ptm_ctrl_if``
     - ctrl, every unit
     - Link state and the state it takes at the next edge, active mode,
       timer settings and the 32 classification rows.
   * - ``ptm_event_if``
     - every unit, ctrl
     - One event record per unit (``ptm_*_ev_t``), registered in the unit,
       with the log fields where a unit has them.


Link state and flush
--------------------

``ptm_ctrl`` holds the adapter's link state. After reset, after link enable
is cleared and after a LinkError it holds the state at LINK_RESET (the
``reset_hold`` flag) until the physical layer has reported Reset, so an
adapter that was reset alone never joins the old session. After that the
state follows ``rdi_pl_state_sts`` one cycle late. The request on
``rdi_lp_state_req`` is Reset while held, Retrain while a retrain request
stands and the physical layer reports Active, and Active otherwise.

Every unit treats LINK_RESET as a synchronous flush of its queues and sequence
state, so there is no separate flush signal. The active mode is latched when
the state goes from LINK_RESET to LINK_ACTIVE, which is why a mode write takes
effect only at the next link-up.


Transmit path
-------------

Stages
~~~~~~

The table follows beat 0 of a new flit. Edge 0 is the clock edge that accepts
it on FDI. Beat 1 follows one cycle behind through the same registers.

.. list-table::
   :header-rows: 1
   :widths: 8 20 72

   * - Edge
     - Register
     - Work before the edge
   * - 0
     - fdi_tx beat FIFO
     - Handshake, adapter-owned fields cleared, beat written into the
       four-beat flop FIFO (two flits).
   * - 1
     - retry txbeat register
     - The arbiter starts the flit as soon as beat 1 is held or being
       accepted. Header insertion writes kind, SEQ, Nak bit and ACK_SEQ.
       The beat is written into retry bank 0.
   * - 2
     - rdi_tx matrix register
     - DLP flag and DLP bytes zeroed unless the flit is ``dlp_fixed``, then
       the beat goes through the 1024-input CRC matrix.
   * - 3
     - rdi_tx output FIFO
     - Combine. Beat 0's CRC share is pushed through the 992 covered bits of
       beat 1 by a 32 x 32 matrix, XORed with beat 1's share and the zero-body
       constant, and written into beat 1's CRC bytes.
   * - 4
     - RDI output register
     - Load from the FIFO head. For beat 0 the DLLP is picked and the DLP
       flag set. For beat 1 the DLP bytes are written and the CRC corrected.

So a beat is driven on ``rdi_lp_data`` four cycles after it was accepted on
FDI, against the limit of six. Beat 0 does not wait for beat 1 beyond the
one cycle that whole-flit issue needs, because the arbiter may start the flit
in the cycle beat 1 is accepted. A NOP flit that started a cycle earlier
costs one more cycle, which makes five.

Arbiter
~~~~~~~

``ptm_retry`` starts a whole flit every other cycle at most: a pending replay,
then a complete new flit while fewer than 64 are unacked, then a NOP flit if
one is due. A NOP flit is due when a Nak is requested, when the ack we owe
has waited ``ACK_DELAY`` cycles, when a DLLP waits in a slot, or after a Nak
that asked for nothing. It may start while beat 0 of a new flit sits in the
ingress FIFO waiting for its beat 1, because otherwise a protocol layer that
stalls between beats would also stall our acks and DLLPs.

Starting needs a credit from the output FIFO, so ``rdi_pl_trdy`` never has to
reach back into the pipeline. Once a flit has started, its two beats go
through every stage in consecutive cycles with no stall anywhere.

Retry SRAM
~~~~~~~~~~

The retry buffer is two banks, one per beat, each a ``ptm_ram_1rw`` of 64
words by 1024 bits. Entry n holds the flit with SEQ mod 64 = n. Beat 0 and
beat 1 of back-to-back flits therefore never want the same bank in the same
cycle, and one port per bank is enough:

* A new flit writes bank 0 in the cycle it starts and bank 1 in the next.
* A replay reads bank 0 a cycle ahead (the prefetch), at the replay pointer
  it will have in the next cycle, and does so again in every cycle until its
  last flit starts. The data is then ready whenever the replayed flit can
  start, also right after a retirement has moved the pointer or while the
  start waits for a credit. Bank 1 is read in the start cycle for beat 1 in
  the next.
* Read data is used only in the cycle right after its read. The platform's
  macro views promise nothing beyond that cycle, so the simulation models of
  the macro and of the plain array scramble the output in every cycle that
  does not follow a read, and the proof build inverts it. The checker asserts
  the rule for both banks.
* New flits and replays never overlap, because the arbiter serves a replay
  to its end before it starts a new flit.

The entries hold the flit as the protocol layer gave it. Adapter fields are
written fresh at every start, and the DLP is picked fresh at the output
register, so a replayed flit never carries stale credits. The only side bit
per entry is ``dlp_fixed`` (standard-mode marker), kept in flops.

Built with ``PTM_SRAM_MACRO`` defined, each 64 x 1024 bank is four
``fakeram7_64x256`` macros side by side, eight macros in all. Without the
define the wrapper is a plain array, which the formal build uses at
DEPTH 4, SEQ_W 3 and BEAT_W 32.

Replay
~~~~~~

A replay starts on a Nak that asks for one, on a replay timeout and on the
return to Active after a Retrain, always from acked + 1 after this cycle's
retirement. It runs to next - 1. A Nak that arrives during a replay restarts
it from the new point once the current flit is out, and an ack that retires
the flit the replay would send next moves the replay up to the new oldest
entry, so a retired entry is never sent again. The replay timer restarts on
every retirement, when a replay starts and when it expires, and an expiry
during a replay is ignored.

The Nak run counts Naks that replay and timeouts since the last retirement.
When it reaches ``NAK_RUN`` the unit pulses ``retrain_req`` and holds the
count at zero until the link leaves Active, so one run gives one Retrain.
``REPLAY_TIMEOUT`` = 0 holds the replay timer cleared and ``NAK_RUN`` = 0
holds the count at zero, so each turns its source off.

Timers at the unit's interfaces
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit testbench drives ``ack`` and ``txbeat.credit`` itself, so here the
rules are in cycles of the unit. A signal is high "in cycle c" when the edge
that ends c samples it high. The event record shows each event in the cycle
after the one it happened in. At the ports, the receive path puts a flit's
ack fields on ``ack`` in the cycle that ends at edge E + 3, E being the edge
that samples its beat 1 on ``rdi_pl_data``, and a flit issued in the cycle
that ends at edge X is first driven on ``rdi_lp_data`` after edge X + 3 when
the output register is free. These two offsets turn the rules below into
those of the interface specification.

*Ack delay.* With ``ACK_DELAY`` = D, a NOP flit is due for the ack in cycle
c when ``ack.ack_owed`` is high in c and in each of the D cycles before it,
and ``txbeat.issue`` is low in those D cycles. If ``ack_owed`` rises in cycle
c and nothing else starts, the NOP flit issues in cycle c + D at the
earliest, and in c itself at D = 0. Issue also needs ``credit`` high, no
issue in the cycle before, no pending replay and no complete new flit. The
count saturates at 65,535.

*Replay timer.* The timer restarts in every cycle in which the link state is
not Active, no flit is unacked, ``REPLAY_TIMEOUT`` is 0, an ack or Nak on
``ack`` retires flits, a replay starts or the timer expires. With
``REPLAY_TIMEOUT`` = T of 1 or more and c the last such cycle, it expires in
cycle c + T + 1. The expiry starts a timeout replay in that cycle, unless the
same cycle retires flits or has a Nak that starts a replay, or a replay is
running. A replay runs from the cycle after its start to the cycle in which
its last flit issues. The first replayed flit issues in cycle c + T + 2 when
it can. For example:

* A new flit issued in cycle s while none was unacked gives a timeout replay
  issued in s + T + 2.
* An ack in cycle r that retires some but not all flits gives r + T + 2.
* A replay that starts in cycle r gives r + T + 2, unless it is still
  running in r + T + 1. Its own first flit issues in r + 1 when it can.

*Nak run.* A step is a Nak that starts a replay (in the window, or behind
``acked`` with flits unacked) or a timeout replay. In a step cycle the count
becomes 1 if the same cycle retires flits and count + 1 otherwise, and a
retirement without a step clears it. When the new count is ``NAK_RUN`` or
more, ``retrain_req`` shows in the event record in the next cycle, the count
clears, and no further request comes until the link state leaves Active. The
step's replay starts as usual. With ``NAK_RUN`` = 0 the count is held at zero
and no request is made.

*Return to Active.* The replay of the unacked flits starts in the first cycle
in which the link state is Active again, and its first flit issues in the
next cycle when it can.

CRC
~~~

The CRC is linear, so the CRC of a flit is the zero-body constant
(``CRC_ZERO_BODY``) XOR one 32-bit column per set bit. We do not use the
column tables directly as two matrices, because that would need two
1024-input matrices per direction. Instead one block matrix per direction
computes each beat's raw share, and beat 1 enters it behind four zero bytes
so that both beats fit the same matrix. Beat 0's share then goes through a
32 x 32 matrix that advances it over the 992 covered bits of beat 1. Every
output bit of the block matrix is one XOR tree of about 500 inputs, about ten
XOR2 levels.

Late DLP pick
~~~~~~~~~~~~~

If we picked the DLLP at header insertion, an Update_FC accepted just after
a flit started would miss that flit and the next, and with ``rdi_pl_trdy``
low the flits waiting in the FIFO would carry old picks. So the CRC pipeline
treats the DLP bytes and the DLP flag as zero, and the pick happens at the
output register:

#. When beat 0 of a flit without ``dlp_fixed`` loads, ``pick`` is asserted if
   a slot waits, and the slot is emptied in that cycle. Beat 0 gets the DLP
   flag when the picked entry is an Optimized_Update_FC. A beat 0 that loads
   at the edge the link leaves Active is never driven, so it does not pick
   and the flit picks when it loads again after the Retrain. We tell that
   edge from ``ctrl.state_next``, which ``ptm_ctrl`` derives from the
   ``rdi_pl_state_sts`` of the same cycle.
#. When beat 1 loads, its DLP bytes get the picked value (zero when nothing
   waited), and the CRC gets the XOR of ``CRC_B1_COL[B1_DLP_LSB + i]`` for
   every set DLP bit i and ``CRC_B0_COL[HDR_DLP_FLAG_BIT]`` if the flag is
   set. That is a 33-input matrix, six XOR levels.
#. A flit rewound by Retrain loads again with the value it picked first.

For example, a flit picking the Optimized_Update_FC 0x56341280 gets byte 0
bit 4 set and bytes 248 to 251 = 80 12 34 56, and its CRC is corrected by the
XOR of the columns of the ten set bits of the DLLP and the flag column.

The DLLP store keeps its head entry in flops, so the pick reads no queue
logic, and a DLLP classified in cycle n is at the head by cycle n + 1 when
nothing older waits.

Output FIFO and credits
~~~~~~~~~~~~~~~~~~~~~~~

The output FIFO holds four whole flits (eight beats) in flops. Flits always
start at an even entry, so the low bit of the read pointer is the beat
number. It has three pointers: write, read, and free. The free pointer moves
by a flit only when a flit's beat 1 has left on RDI. When the link leaves
Active the read pointer goes back to the free pointer, which rewinds a
half-sent flit to its beat 0 and keeps every whole flit for the return.

``txbeat.credit`` is a registered "room for one more flit". We count reserved
flits, one more on every ``issue`` and one less when a flit's beat 1 leaves.
At full rate a flit holds its credit for six cycles from issue to the cycle
after its beat 1 leaves, three flit times, so four flits keep a flit every two
cycles with ``rdi_pl_trdy`` high.

DLLP store
~~~~~~~~~~

The deserializer fills a 32-bit word over 32 / ``DLLP_W`` beats and keeps a
partial word through gaps. The complete word is checked (``ofc`` change, all
zero, Optimized_Update_FC bit 31, then classification) in the cycle after its
last beat, and an accepted word writes its slot at the end of that cycle.

``ptm_dllp_slots`` keeps sixteen slots and an order queue of slot numbers,
shifted toward the head on every pick. A new DLLP for an empty slot joins the
tail. One for a waiting slot overwrites in place when the row allows it and is
refused otherwise. When the accept and the pick meet on the same slot, the
pick takes the old value and the accept sees an empty slot, so the new value
joins the tail. A slot therefore never sends a value older than one it has
accepted, and a valid slot is always queued.

Each slot also keeps its age, the number of cycles since it was filled. The
age reads 1 in the first cycle after the write, and a replacement keeps it.
``nio_req`` is set when the head's age has reached ``REFRESH`` and no pick
happens in that cycle, and it stays set until the next pick. ``REFRESH`` = 0
clears it and keeps it clear. The compare is against the head's own age, so
a new head whose age is already past the period raises the request in the
cycle after the pick that moved it up, which makes a one-cycle gap between
two requests.

The unit testbench sees these rules at the unit's ports, with edge numbers as
in the interface specification:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Event
     - Timing at the ``ptm_dllp_tx`` ports
   * - Last beat on ``fdi_lp_dllp`` sampled at edge L
     - Checked and classified in the cycle that ends with edge L + 1, and
       written into its slot at that edge (the accept edge). With nothing
       older waiting, ``pick.avail`` and ``pick.dllp`` show it from edge
       L + 1, so a ``pick.pick`` in the cycle that ends with edge L + 2 takes
       it.
   * - ``pick.pick`` in the cycle that ends with edge C
     - Takes the head as formed by the accepts at edges up to C - 1. An
       accept at edge C for the picked slot writes the slot after the pick
       and queues it at the tail.
   * - ``fdi_pl_nio_req``
     - Rises at the later of edge F + ``REFRESH`` + 1 (F samples the last
       beat of the DLLP that filled the head slot) and the edge after the
       pick that made the slot the head, unless a pick takes the slot at that
       edge. Falls at the edge that ends a cycle with ``pick.pick`` and
       ``pick.avail``. Low from the edge after a cycle with ``REFRESH`` = 0.


Receive path
------------

Stages
~~~~~~

Edge 0 samples beat 0 on ``rdi_pl_data`` and edge 1 samples beat 1.

.. list-table::
   :header-rows: 1
   :widths: 8 22 70

   * - Edge
     - Register
     - Work before the edge
   * - 0
     - assembly
     - Beat counted (0, 1 from each entry into Active) and registered.
   * - 1
     - matrix (beat 0)
     - Beat 0 through the block matrix. Beat 0 and its share are held.
   * - 2
     - matrix (beat 1)
     - Beat 1 through the block matrix. Beat 0's share advanced and combined
       with the received CRC into the expected value. The sequence distance
       d = SEQ - expected is worked out from the held beat 0.
   * - 3
     - rdi_rx output (beat 0)
     - Compare, flit kind, window case and Nak decision. Beat 0 of a
       CRC-good flit leaves on ``rxflit``, received ack fields go to retry.
   * - 4
     - dlp_rx output (beat 0)
     - Adapter fields cleared, DLP zeroed unless it is a standard-mode
       marker. Beat 0 on ``fdi_pl_data``. Beat 1 is one cycle behind.

Beat 0 waits in the matrix stage for beat 1's CRC and leaves one cycle before
it, so both beats see four cycles from RDI to FDI, against the limit of six.
We decide the window case before the CRC compare finishes by computing d one
stage earlier, so the decision stage only joins the compare with the Nak
state.

Sequence window and Nak
~~~~~~~~~~~~~~~~~~~~~~~

The decision stage implements the window table of the interface
specification with four flags on d (zero, 0 to 63, behind by 1 to 64, and
255). ``nak_pending`` marks an open Nak episode and ``nak_req`` the request to
the retry unit, which puts the Nak into the next flit it starts. After the
Nak goes out the Nak retry timer runs, and each expiry requests the Nak
again and counts toward the receive-side run. That run restarts at the
decision edge of every CRC-good flit, where a retry request counts as the
first, and asks for a Retrain when it reaches ``NAK_RUN``. Nak state,
the timer and the run are all cleared while the link is not Active.

The retry timer starts from ``ack.nak_sent``, which the retry unit raises in
the cycle it starts the flit with the Nak. We cannot see when that flit
reaches the RDI output register, so the interface rule for the ports holds
only while the transmit path is unloaded, and then the commit point is three
edges after the start. The register reads 1 in the first cycle after the
start edge T and the compare with ``NAK_RETRY`` is a plain ``>=``, so the
expiry falls in the cycle that ends with edge T + ``NAK_RETRY``. A value of 0
turns the retry off through a separate OR of the register bits, and
``NAK_RUN`` = 0 turns the run off the same way. The run register keeps the
count the next retry will reach and stops at 255 while the run is off.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Event
     - Timing at the ``ptm_rdi_rx`` ports
   * - Beat 1 of a flit sampled on ``rdi_pl_data`` at edge B
     - Decided in the cycle that ends with edge B + 2. A Nak it schedules
       raises ``ack.nak_req`` at that edge, and an accept or a NOP flit with
       SEQ = expected - 1 clears the Nak state at that edge.
   * - ``ack.nak_sent`` in the cycle that ends with edge T
     - ``ack.nak_req`` falls at T. With ``NAK_RETRY`` = n it rises again at
       edge T + n if the episode is still open in that cycle.
   * - Retry at edge T + n that brings the run to ``NAK_RUN``
     - ``ev.rdi_rx.retrain_req`` is high in the cycle after edge T + n, and
       the control unit shows Retrain on ``rdi_lp_state_req`` from edge
       T + n + 1.

DLP receive
~~~~~~~~~~~

``ptm_dlp_rx`` sees every CRC-good flit on ``rxflit``. It parses the DLP of
beat 1 into a candidate register, classifies the candidate in the next cycle
through ``ptm_dllp_classify`` and writes a hold, with the same slot module as
the transmit store. The serializer loads the next hold in the cycle the last
beat of the previous one leaves, so at ``DLLP_W`` 16 it forwards one DLLP per
flit time with no gap.

Link Reset on receive
~~~~~~~~~~~~~~~~~~~~~

We cut received flits on the link state in one place, the decision stage of
``ptm_rdi_rx``. A flit that sees Reset in its decision cycle or the cycle
before it is dropped there with no count. A flit decided in the last cycle
before Reset reaches DLP receive and the retry unit in the first Reset cycles,
and they finish it whole: it is delivered, its DLP is parsed and classified,
and its ack fields are decoded against the sequence state as it stands. Every
count it raises is kept. The flush still clears the holds, the serializer and
the sequence state, so a DLLP that such a flit stores is lost with the holds.

For example, with beat 1 sampled at edge 100 and the link state entering
Reset at edge 102, the flit is accepted at edge 102 and counted in
``CNT_RX_FLIT_ACCEPT``. Its beat 0 is driven on ``fdi_pl_data`` after edge 103,
the second cycle in which ``fdi_pl_state_sts`` shows Reset, and a Nak it
carries is counted in ``CNT_NAK_RX``.


Control
-------

``ptm_ctrl`` answers APB with no wait states. Read data and ``pslverr`` are
registered in the setup phase, so the read mux has a whole cycle and
``prdata`` comes from flops. Each counter adds the event count of its cycle
(some flush counts add more than one) and saturates. A clear in the same cycle
loads the event count instead of zero. The error log takes the lowest class
that fires in a cycle, with the log fields of the unit that raised it.

The event records carry two sequence fields per unit. RDI receive gives the
received SEQ of the flit it decided and the expected sequence of every cycle,
and the retry unit gives either the received ACK_SEQ with ``acked`` or
``acked`` + 1 with ``next`` - 1. For a Retrain from the receive run the log
is built here from the expected sequence alone (expected - 1, expected), and
bit 21 of ``ERR_LOG`` records that source. It is set only when class 8 is the
lowest class of its cycle and the retry unit did not ask for a Retrain in
the same cycle. A retrain event reaches ``rdi_lp_state_req`` at the edge
after the cycle in which the event record shows it.


Budgets
-------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Budget
     - Estimate
   * - Throughput
     - One beat per cycle each way, whole-flit starts with no bubble, the ack
       in every flit. A flit every two cycles with ``rdi_pl_trdy`` high.
   * - Ack loop
     - At a 100-cycle round trip a flit holds its retry entry for about 121
       cycles: 1 to start, 4 to RDI, 1 for beat 1, 50 on the channel, 3 to
       the far decision, up to 2 waiting for the far side's next flit start,
       6 through the far transmit path, 50 back, and 4 to retirement. 64
       flits last 128 cycles at full rate, so the buffer does not throttle.
   * - Goodput at a flit error rate of 1e-3
     - A lost flit costs about one round trip plus both pipelines, about
       61 flit times of go-back-N, so goodput is about 1000 / 1061, 94 % of
       the error-free rate, against the required 85 %.
   * - Latency
     - Four cycles each way by the stage tables, five with a NOP flit under
       way on transmit, against six.
   * - Update_FC
     - A DLLP at the head by cycle n + 1 is picked by the next beat 0 load,
       so it rides one of the next two flits under any backpressure.
   * - Timers
     - The reset values (Nak retry 160, replay timeout 240) clear the ack loop
       of about 125 cycles, with the replay timeout the longer.
   * - Timing per stage
     - One block-matrix XOR tree (about ten XOR2 levels, 0.6 ns) per CRC
       stage, the 33-input DLP correction and the 1024-bit load mux at the
       output register, 1024-bit 3:1 muxes at header insertion after the
       SRAM's 0.22 ns clock-to-output, at most one 8-bit compare chain per
       stage in the retry and receive decisions, the 16-row lookup in one
       stage, and 32-bit counter adds of about 1.1 ns.
   * - Area
     - Eight 64 x 256 macros and roughly 60,000 cells, so the layout runs
       unit by unit or at reduced size.


Two-stack arbiter
-----------------

``ptm_stack_arb`` sits on FDI in front of one adapter and shares it between
two protocol stacks. It has five units joined by four interfaces, all
defined in ``ptm_arb_pkg`` and ``rtl/if/ptm_arb_*_if.sv``:

::

   s0_lp_data ──► ptm_arb_ingress ──(ptm_arb_flit_if)──┐
   s1_lp_data ──► ptm_arb_ingress ──(ptm_arb_flit_if)──┴─► ptm_arb_flit_tx ──► ad_lp_data
   sN_lp_dllp ──► ptm_arb_dllp_tx ─────────────────────────────────────────► ad_lp_dllp
   sN_pl_data, sN_pl_dllp ◄── ptm_arb_rx ◄── ad_pl_data, ad_pl_dllp
                 │ messages (ptm_arb_msg_if)      ▲ grants
                 ▼                                │
                ptm_arb_ctrl (APB, counters, map rows, two ptm_arb_vlink)
                 └── ptm_arb_cfg_if: states, flushes, weights, map rows to every unit

The control unit owns every piece of configuration and state that more than
one unit reads: the registered adapter state, each stack's virtual state and
its flush pulse, the weights and the map rows, all on ``ptm_arb_cfg_if``.
Every unit reports its counted events on ``ptm_arb_event_if``, and the
control unit adds them into the counters one 32-bit saturating add per
counter per cycle.

Flit transmit
~~~~~~~~~~~~~

Each ingress is a buffer of four beats with its own read and write
pointers. It accepts a beat while its stack sees Active and the buffer has
room, and ``sN_pl_trdy`` comes from the occupancy after the edge, so a stack
that sends a beat every cycle is never stalled while the transmit unit takes
a flit every two cycles. The ingress offers ``flit_ready`` when beat 0 is at
its head and beat 1 is held or is on the stack's port with ``sN_pl_trdy``
high. That last term is the one path from an input port into the start
decision, and it passes two gates before it steers the output multiplexer.

``ptm_arb_flit_tx`` keeps the output register with the beat, the stack and
whether it holds a message. At a start edge it loads beat 0 of an owed
message or of the chosen data flit and writes the stack and message bits.
While beat 0 waits for ``ad_pl_trdy`` the register's own flags select beat
1 of the same flit, so the 1024-bit multiplexer sees the late grant only when
the register is free. The weighted round robin keeps the turn, a flag for an
ended turn, the turn's limit and a count. The preferred stack for a tie is
taken from these flops, so only the two ``flit_ready`` inputs are late.

Transmit DLLPs
~~~~~~~~~~~~~~

Each stack has a deserializer that collects 32 / ``DLLP_W`` beats. In the
cycle after the last beat, the check stage looks the DLLP up in the map
(``ptm_arb_map``, a priority search over 8 rows), rewrites byte 0 and
compares the result with the newest entry of the stack's queue to decide a
replacement. This stage holds the lookup and one 8-bit compare behind it,
the only place in the arbiter with two compares in a stage, and synthesis
meets the clock with it. The queue is four entries with head and tail
pointers per stack. A single serializer takes a head in round robin and
shifts it out on ``ad_lp_dllp``, and loads the next DLLP in the cycle its
last beat leaves.

Receive
~~~~~~~

Every beat from the adapter passes through one stage register, so beat 0
waits there until beat 1 arrives in the next cycle. When it does, the pair
is routed by the stack bit held from beat 0, and each beat is loaded into
the owning stack's output register, two cycles after it was on
``ad_pl_data``. A message flit goes to the control unit as a pulse in the
cycle its beat 1 arrives, so the virtual state has changed by the time the
next flit is routed. DLLPs are collected as on transmit, looked up with the
map in restore mode in the cycle after their last beat, and loaded into a
per-stack serializer. The adapter forwards at most one DLLP per
32 / ``DLLP_W`` cycles, so a serializer is always free when its next DLLP
arrives, and a checker asserts it.

Virtual links
~~~~~~~~~~~~~

``ptm_arb_vlink`` holds the sent, got and RESET-owed flags of one stack and
applies, in one cycle, a grant, then a received message, then the enable,
with the adapter's Reset or LinkError overriding all three. It takes the
adapter's state straight from ``ad_pl_state_sts``, as the start edges in
the transmit unit do, so a message granted at the first start edge after
link-up is not undone by the registered state that still shows Reset. The
rules come from the Murphi model ``model/ptm_arb_link.m``, and the model's
README lists the alternatives that it rejected.

PCIe-to-AXI bridge
------------------

``ptm_axi_bridge`` has eight units, each in its own file under ``rtl/axb``
with a checker bound from ``rtl/check``. They talk through the interfaces
in ``rtl/if/ptm_axb_*``, and every unit samples the configuration it needs
from ``ptm_axb_cfg_if`` at the edge that accepts a request.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Unit
     - What it holds
   * - ``ptm_axb_ob_write``, ``ptm_axb_ob_write_src``
     - AW decode, the DW walk that cuts MWrs, the pack stage that realigns
       each TLP to lane 0 of a fresh line, the 4 KB outbound posted buffer
       (two banks of 64 lines), the header queue, B in AW order, and the P
       class source.
   * - ``ptm_axb_ob_read``
     - AR decode, the byte range and lines of each burst, the splitter that
       issues one MRd per cycle at 4 KB and MRRS boundaries, and the NP queue.
   * - ``ptm_axb_cpl_rx`` with ``_tags``, ``_slots`` and ``_rd``
     - The tag free list and timeout, one slot per MRd with its progress in
       lines, the completion checks and realigner, the 8 KB completion buffer
       and AXI R.
   * - ``ptm_axb_rx_parse``
     - The checks and classification of every received TLP, the receive
       credits and their return, and the routing to the three units below.
   * - ``ptm_axb_ib_write``
     - The 4 KB inbound posted buffer, packed DW by DW, the write records,
       AW and W on the master port, the window-change wait and
       ``posted_done``.
   * - ``ptm_axb_ib_read``
     - The NP queue, the read ordering gate, AR, the 4 KB completion data
       buffer, the completion former and the Cpl class source.
   * - ``ptm_axb_tx_arb``
     - Class eligibility, credit checks, the round robin and the ``tl_tx``
       output register with a one-beat skid.
   * - ``ptm_axb_ctrl``
     - The APB registers, the window masks, status, counters and the error
       log.

Buffers
~~~~~~~

Every buffer is a ``ptm_axb_linebuf``: two single-port banks split by line
parity, each a ``ptm_ram_1rw`` that maps onto 64 x 256 macros when the
design is built with ``PTM_SRAM_MACRO``. A write that meets a read of its
bank waits in a one-line skid and goes in at the next cycle that its bank is
free. The skid goes ahead of a read, so it never holds more than one line,
and a read of the line in the skid meets the same bank and waits a cycle,
so a read always sees every earlier write. A stream that alternates banks
on both ports never loses a cycle. The completion buffer is two line buffers
of 128 lines (even and odd lines), because a final completion that starts
mid-line can need one more line than it has beats, and both are written in
the same cycle. That makes ten macros: two each for the outbound and inbound
posted buffers and the completion data buffer, four for the completion
buffer.

Outbound writes
~~~~~~~~~~~~~~~

Each AW is decoded in its handshake cycle (the window match, the check of
the burst's last byte and the response) and enters a queue of four bursts at
that edge, as a W beat enters the W queue. A W beat can therefore be walked
as early as the cycle after it transfers, or after its AW if that comes later.

The W queue holds two beats, but it takes only one beat ahead of its AW. A
count of the W beats taken less the beats of the accepted AWs
(``w_balance``) holds ``s_axi_wready`` low while a beat is ahead. We keep
the second entry free because ``s_axi_wready`` is a register and cannot
foresee the first pop after the AW. With both entries filled ahead, it would
stay low for a cycle after the AW. With one free, the next beat goes in at
the same edge as that pop, so a master that holds its W beats sees them taken
back to back from the edge after the AW. The limit also keeps short bursts
within the latency target. For example, a two-beat burst whose W comes first
has its second beat taken after the AW, and the MWr's ``sop`` follows that
beat by 4 cycles.

The walk looks at one beat at a time and decides, for each of its eight DWs,
whether it joins the open TLP. The rules need only the open TLP's first and
last byte enables, its length and the address, so the decision is a flat
compare per lane. A beat whose DWs all join the open TLP takes one cycle,
and a cut inside a beat or a TLP that ends mid-line can cost one more. The
pack stage rotates the joining DWs to the TLP's
write position, so the payload sits DW-packed from lane 0 of a fresh line.
The source fetches lines in the order they were written, whether or not
their TLP has closed, so the first line is usually waiting when the header
arrives, and a closing header goes straight to the output when nothing is
queued. That keeps the last W beat to the MWr's ``sop`` within the
latency target.

Outbound reads and completions
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The AR's lines are reserved in the completion buffer before its first MRd
is queued. Each MRd registers a slot in completion receive, in line order,
that counts the lines accepted by completions and the lines released
through the ordering gate, and from where an error response covers the
rest. A line at offset k of its slot is ready for R when k is below the
released count, or when an error covers it. A completion is checked against
its slot at ``sop`` and rotated into whole lines as it streams in, and it is
accepted or dropped at ``eop``. Because every completion but a request's
last ends on a 64-byte boundary, each line is filled by exactly one
completion.

The free list is an age matrix over the 32 tags, so several tags can return
in one cycle (quarantine ends, link down) and the head is still the tag that
has been free longest. A tag's timer is one bit: the first tick after its
MRd left sets it, and the second expires the request.

Every queue whose entries wait on an ordering count (the outbound NP
queue, the inbound NP queue and the Cpl queue) is a ``ptm_axb_wait_fifo``.
Each entry keeps its count and a sticky bit that is set once the count has
been reached, and every entry compares every cycle. A count compared only at
the head would read as not reached again once more than 128 counts went by
while the entry waited for credits or buffer space, and the entry would never
leave.

The ordering gate is per slot. A slot keeps the posted count that its held
lines wait for, and releases them all once ``posted_done`` reaches it. A
later completion of the same slot moves the count on, and an RO completion
with nothing held is released at once.

Inbound path
~~~~~~~~~~~~

``ptm_axb_rx_parse`` decodes a TLP at its first beat, charges its credits
and picks its route, then streams its beats through one register stage. The
outcome is settled at the last beat, once the beat count is known, so a
write with a bad count is aborted after its beats went into the posted
buffer, and the buffer forgets them. Posted writes are packed with no gap
between them, because the credits allow 32 writes of up to 4 KB in all and
a line per write would not fit. A zero-length write, a dropped write and a
message never reach the buffer, so they never hold a read or a completion.

``ptm_axb_ib_write`` issues the records in order. A record to the window of
the previous AW goes at once, with up to 64 writes waiting for their B, and
a record to another window waits until the outstanding count is zero.
``ptm_axb_ib_read`` reserves the read's lines at AR, so R never waits, and
its former cuts the data into completions as the lines fill and queues each
one with the P count of its cycle.

Transmit
~~~~~~~~

The arbiter checks, for each class head, eligibility (an NP head, and a Cpl
head without RO, only once every P TLP queued before it has started) and
the credits of each type it needs, and grants round robin from the class after
the last one granted. The consumed counters add when the ``sop`` is taken
from the source, one cycle before it can transfer, which is safe because a
limit only grows within a session. The output register has a one-beat skid,
so no source's ready depends on ``tl_tx_ready``. At a link drop a ``sop``
still in the output stage is withdrawn, and the sources discard every TLP
of the old session as it reaches their output.
