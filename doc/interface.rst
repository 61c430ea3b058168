Patmos-D2D interface specification
==================================

Patmos-D2D (``ptm_adapter``) is the link layer of a die-to-die adapter for
256-byte PCIe and CXL.io flits. It takes flits from the protocol layer on FDI,
adds a sequence number, an acknowledgement, a Data Link Layer Payload (DLP)
and a CRC-32, and sends them to the physical layer on RDI. It keeps every flit
in a 64-entry retry buffer until the far adapter acknowledges it and replays
go-back-N on a Nak or a timeout. On receive it checks the CRC and the sequence
number, delivers every flit to the protocol layer exactly once and in order,
and forwards the DLLPs that ride in the flits on ``fdi_pl_dllp``.

The block follows the DLP rules of the UCIe adapter as the notes on UCIe DLP
and DLLP set them out (section 3, DLP bytes, and section 4, DLLP
transmission). Those rules give no byte positions for the sequence and ack
fields, no CRC and no DLLP type codes, so the flit layout, the CRC and the
DLLP classification below are the house's own. The block claims no UCIe
conformance.

This document specifies what is seen at the ports and in the registers. Unit
internals are in the architecture document.


Parameters, clock and reset
---------------------------

.. list-table::
   :header-rows: 1
   :widths: 15 10 75

   * - Parameter
     - Default
     - Meaning
   * - ``DLLP_W``
     - 16
     - Width of ``fdi_lp_dllp`` and ``fdi_pl_dllp``. Only 16 and 32 are
       supported. A DLLP takes 32 / ``DLLP_W`` beats.

The block has one clock, ``clk``, near 360 MHz (2.78 ns), for FDI, RDI and
APB. Every input is sampled at the rising edge of ``clk`` and every output
changes only after it. There is one synchronous, active-low reset,
``rst_n``. Configuration registers keep their values across link resets and
return to their reset values only with ``rst_n``.

No port accepts a transfer while the logic behind it is in reset. While
``rst_n`` is low, ``fdi_pl_trdy`` and ``pready`` are low in the same cycle,
and beats on ``fdi_lp_dllp`` and ``rdi_pl_data`` are ignored. From the first
clock edge that samples ``rst_n`` low, ``fdi_pl_valid``,
``fdi_pl_dllp_valid``, ``rdi_lp_valid``, ``fdi_pl_nio_req`` and ``irq`` are
low and ``fdi_pl_state_sts`` and ``rdi_lp_state_req`` show Reset. The
first cycle after ``rst_n`` rises is an ordinary cycle, and an APB access
whose access phase falls in it completes normally.


Ports
-----

Widths use ``BEAT_W`` = 1024. A "registered" output is driven from a flop,
and an output "from flops" goes through logic whose inputs are all flops, so
neither has a path from an input port.

.. list-table::
   :header-rows: 1
   :widths: 24 7 10 59

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``clk``
     - in
     - 1
     - Clock.
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low.
   * - ``fdi_lp_valid``
     - in
     - 1
     - Sampled. A beat of ``fdi_lp_data`` is offered.
   * - ``fdi_lp_data``
     - in
     - 1024
     - Sampled. One 128-byte beat of a transmit flit.
   * - ``fdi_pl_trdy``
     - out
     - 1
     - From flops, forced low while ``rst_n`` is low. A beat transfers in
       every cycle with ``fdi_lp_valid`` and ``fdi_pl_trdy`` both high.
       It does not depend on ``fdi_lp_valid`` in the same cycle.
   * - ``fdi_lp_dllp_valid``
     - in
     - 1
     - Sampled. A beat of ``fdi_lp_dllp`` is present. There is no
       backpressure.
   * - ``fdi_lp_dllp``
     - in
     - ``DLLP_W``
     - Sampled. One beat of a DLLP or Optimized_Update_FC, byte 0 first.
   * - ``fdi_lp_dllp_ofc``
     - in
     - 1
     - Sampled with each DLLP beat. The DLLP is an Optimized_Update_FC. It
       must be constant over the beats of one DLLP.
   * - ``fdi_pl_nio_req``
     - out
     - 1
     - Registered. Asks the protocol layer for an NIO flit (a payload flit
       without a Flit_Marker), see the refresh timer.
   * - ``fdi_pl_valid``
     - out
     - 1
     - Registered. A received beat is on ``fdi_pl_data``. There is no
       backpressure.
   * - ``fdi_pl_data``
     - out
     - 1024
     - From flops. One beat of a delivered flit.
   * - ``fdi_pl_dllp_valid``
     - out
     - 1
     - Registered. A beat of a received DLLP is on ``fdi_pl_dllp``. There is
       no backpressure.
   * - ``fdi_pl_dllp``
     - out
     - ``DLLP_W``
     - Registered. One beat of a received DLLP or Optimized_Update_FC, byte 0
       first.
   * - ``fdi_pl_dllp_ofc``
     - out
     - 1
     - Registered. High on every beat of an Optimized_Update_FC.
   * - ``fdi_pl_state_sts``
     - out
     - 2
     - Registered. The adapter's link state, or LinkError while the physical
       layer reports LinkError (encoding as ``ptm_link_e``).
   * - ``rdi_lp_valid``
     - out
     - 1
     - From flops. A transmit beat is on ``rdi_lp_data``.
   * - ``rdi_lp_data``
     - out
     - 1024
     - Registered (the RDI output register). One 128-byte beat of a flit.
   * - ``rdi_pl_trdy``
     - in
     - 1
     - Sampled. A beat transfers in every cycle with ``rdi_lp_valid`` and
       ``rdi_pl_trdy`` both high.
   * - ``rdi_pl_valid``
     - in
     - 1
     - Sampled. A received beat is on ``rdi_pl_data``. There is no
       backpressure.
   * - ``rdi_pl_data``
     - in
     - 1024
     - Sampled. One beat of a received flit.
   * - ``rdi_pl_state_sts``
     - in
     - 2
     - Sampled every cycle. The physical layer's state (``ptm_link_e``).
   * - ``rdi_lp_state_req``
     - out
     - 2
     - Registered. The state the adapter requests (Reset, Active or
       Retrain).
   * - ``psel``
     - in
     - 1
     - Sampled. APB select.
   * - ``penable``
     - in
     - 1
     - Sampled. APB access phase.
   * - ``pwrite``
     - in
     - 1
     - Sampled. APB write.
   * - ``paddr``
     - in
     - 12
     - Sampled. APB byte address.
   * - ``pwdata``
     - in
     - 32
     - Sampled. APB write data.
   * - ``pstrb``
     - in
     - 4
     - Sampled. APB write byte strobes, bit n for ``pwdata[8n+7:8n]``.
   * - ``prdata``
     - out
     - 32
     - Registered. APB read data, valid in the access phase.
   * - ``pready``
     - out
     - 1
     - Equal to ``rst_n``. Every access phase out of reset completes in one
       cycle.
   * - ``pslverr``
     - out
     - 1
     - Registered error flag AND-ed with the access phase. High for an
       access outside the register map.
   * - ``irq``
     - out
     - 1
     - From flops. OR of ``ERR_STATUS & IRQ_EN``.

The state encoding on ``rdi_pl_state_sts``, ``rdi_lp_state_req`` and
``fdi_pl_state_sts`` is 0 Reset, 1 Active, 2 Retrain, 3 LinkError. The
adapter never requests LinkError.


Flit layout
-----------

A flit is 256 bytes and travels as two 128-byte beats, beat 0 (bytes 0 to
127) first. Byte n of the flit is bits 8n+7 to 8n of the 2048-bit flit, so
beat 0 carries byte 0 in bits 7:0 and beat 1 carries byte 128 in bits 7:0.
Multi-byte fields are little-endian. The same layout holds on ``fdi_lp_data``,
``rdi_lp_data``, ``rdi_pl_data`` and ``fdi_pl_data``.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Bytes (bits)
     - Field
     - Owner
   * - 0 (7:5)
     - Protocol bits, passed through.
     - Protocol layer
   * - 0 (4)
     - DLP flag. Set when DLP holds an Optimized_Update_FC or a Flit_Marker.
     - Protocol layer for a standard-mode Flit_Marker, adapter otherwise
   * - 0 (3)
     - Ack type, 0 Ack, 1 Nak.
     - Adapter
   * - 0 (2)
     - Reserved, sent as 0, ignored on receive.
     - Adapter
   * - 0 (1:0)
     - Flit kind: 0 payload, 1 NOP flit, 2 and 3 reserved.
     - Adapter
   * - 1
     - Protocol byte, passed through.
     - Protocol layer
   * - 2
     - SEQ. The sequence number of a payload flit. In a NOP flit, the last
       sequence number assigned (next - 1).
     - Adapter
   * - 3
     - ACK_SEQ. The last sequence number received in order (expected - 1).
     - Adapter
   * - 4 to 243
     - Payload.
     - Protocol layer
   * - 244 to 247
     - Payload. In latency-optimized mode, the Flit_Marker slot, with the
       marker present when bit 31 (byte 247 bit 7) is set.
     - Protocol layer
   * - 248 to 251
     - DLP: a DLLP, an Optimized_Update_FC or, in standard mode, a
       Flit_Marker. DLLP byte 0 is byte 248 and DLP bit 31 is byte 251
       bit 7.
     - Adapter, or protocol layer for a standard-mode Flit_Marker
   * - 252 to 255
     - CRC-32 over bytes 0 to 251. Byte 252 holds CRC bits 7:0.
     - Adapter

The CRC is CRC-32 with the IEEE 802.3 polynomial, reflected, with initial
value and final XOR of all ones, exactly as zlib's ``crc32`` computes it over
the 252 bytes 0 to 251 in byte order. Every bit of bytes 0 to 251 is covered,
the DLP flag and the DLP included.

As an example, the first NOP flit after link-up with no DLLP has byte 0 = 0x01,
SEQ = 0xFF, ACK_SEQ = 0xFF and every other covered byte zero. Its CRC is
0x08F51DE3, so bytes 252 to 255 are E3 1D F5 08. A flit whose 252 covered
bytes are all zero has the CRC 0xA66359F1.

A NOP flit is made by the adapter. Its protocol bits, protocol byte and
payload are zero and it is never delivered on FDI.


DLP reading rules
~~~~~~~~~~~~~~~~~

On receive, the DLP of a CRC-good payload or NOP flit is read as follows. The
"DLLP value" is the 32-bit little-endian word in bytes 248 to 251.

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 44

   * - Flag
     - DLP
     - Mode
     - Meaning
   * - 0
     - all zero
     - both
     - NOP DLLP. Nothing is forwarded.
   * - 0
     - nonzero
     - both
     - DLLP. Classified with rows 0 to 15.
   * - 1
     - all zero
     - both
     - Malformed. Dropped and counted (``CNT_DLP_FLAG_ZERO``).
   * - 1
     - nonzero, bit 31 clear
     - both
     - Optimized_Update_FC. Classified with rows 16 to 31.
   * - 1
     - bit 31 set
     - standard
     - Flit_Marker. Delivered in ``fdi_pl_data`` with its flit, if the flit
       is accepted. Never forwarded on ``fdi_pl_dllp``.
   * - 1
     - bit 31 set
     - latency-optimized
     - Malformed. Dropped and counted (``CNT_LO_DLP_MARKER``). The flit is
       still handled as its sequence number says.

In latency-optimized mode the Flit_Marker is in bytes 244 to 247 and passes to
``fdi_pl_data`` with the payload. A NOP flit is never delivered, so a
Flit_Marker DLP in a NOP flit is dropped with the flit, as it is in a
duplicate. Because bit 31 tells a Flit_Marker from an Optimized_Update_FC,
the adapter never sends an Optimized_Update_FC with bit 31 set.


Transfers on the ports
----------------------

Flits on FDI transmit
~~~~~~~~~~~~~~~~~~~~~

A beat transfers in each cycle with ``fdi_lp_valid`` and ``fdi_pl_trdy``
high. Beats alternate beat 0, beat 1, counted from the first beat after the
adapter's link state leaves Reset for Active. The protocol layer may leave any
number of cycles between beats, including between the two beats of one flit.
``fdi_pl_trdy`` is low while ``rst_n`` is low and while the adapter's link
state is not Active. In Active it follows the room in the ingress buffer, which
holds two flits. When the link state enters Reset a partial flit is dropped
and the beat count restarts at the next Active. Retrain keeps a partial flit
and the beat count.

The adapter ignores, and overwrites on RDI, the fields it owns: byte 0 bits
3:0, SEQ, ACK_SEQ and the CRC bytes. The DLP flag and the DLP bytes are
handled as follows.

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - Mode
     - Flag and DLP from FDI
     - Action
   * - standard
     - flag 0
     - Ordinary flit. The adapter fills the DLP.
   * - standard
     - flag 1, DLP bit 31 set
     - Flit_Marker flit. Its DLP and flag are kept, stored in the retry buffer
       and sent with every copy of the flit. It carries no DLLP. Counted in
       ``CNT_FDI_MARKER``.
   * - standard
     - flag 1, DLP bit 31 clear
     - Bad marker flag. The flag is cleared, the DLP is treated as free and
       the adapter fills it. Counted in ``CNT_FDI_MARKER_FLAG_BAD``, class
       ``ERR_FDI_MARKER_FLAG``.
   * - latency-optimized
     - flag 0
     - Ordinary flit. A Flit_Marker is present when byte 247 bit 7 is set
       (counted in ``CNT_FDI_MARKER``). The adapter fills the DLP.
   * - latency-optimized
     - flag 1
     - Wrong-mode flag. The flag is cleared and the adapter fills the DLP.
       Counted in ``CNT_FDI_WRONG_MODE``, class ``ERR_FDI_WRONG_MODE``.
       The marker slot is examined as for flag 0.

Every flit whose beat 1 transfers is counted in ``CNT_FDI_FLIT_IN``.

DLLPs on FDI transmit
~~~~~~~~~~~~~~~~~~~~~

A DLLP is 32 bits and takes 32 / ``DLLP_W`` beats, in cycles with
``fdi_lp_dllp_valid`` high. The first beat carries bits ``DLLP_W``-1 to 0
(byte 0 in bits 7:0). The protocol layer may leave any number of cycles
between beats of one DLLP, and the partial DLLP is kept. Beats are counted
from the first beat after the link state leaves Reset. Beats are ignored
while ``rst_n`` is low and while the link state is Reset, and a partial DLLP
is dropped when the link state enters Reset. A DLLP is accepted at the clock
edge after the one that samples its last beat. In the cycle between the two
it is checked and classified, with the classification rows as they are in
that cycle. Every accepted DLLP is counted in ``CNT_DLLP_TX_IN`` whatever
happens to it next. A DLLP whose accept edge falls in link state Reset is
dropped without a count. One accepted at the edge at which the link state
enters Reset is handled and counted as usual, and then flushed.

Flits on FDI receive
~~~~~~~~~~~~~~~~~~~~

A delivered flit appears as beat 0 and beat 1 on ``fdi_pl_data`` in two
consecutive cycles with ``fdi_pl_valid`` high. There may be idle cycles
between flits. A delivery that has started always completes, except when
``rst_n`` falls. Only flits accepted in sequence are delivered, and each one
exactly once.

``fdi_pl_data`` carries the flit as received except for these fields, which
are zero: byte 0 bits 3:0, SEQ, ACK_SEQ and the CRC bytes. The DLP bytes and
the DLP flag are also zero unless the flit carries a standard-mode Flit_Marker.
In latency-optimized mode bytes 244 to 247 are payload and pass unchanged.

DLLPs on FDI receive
~~~~~~~~~~~~~~~~~~~~

A forwarded DLLP or Optimized_Update_FC appears on ``fdi_pl_dllp`` in
32 / ``DLLP_W`` consecutive cycles with ``fdi_pl_dllp_valid`` high, byte 0
first, the same beat order as on transmit. ``fdi_pl_dllp_ofc`` is high on
every beat of an Optimized_Update_FC and low on every beat of a DLLP. The next
DLLP may start in the cycle after the last beat of the previous one. A NOP
DLLP (all zero) is never forwarded. When the link state enters Reset a DLLP
being forwarded is cut off and the next one starts from byte 0.

RDI transmit
~~~~~~~~~~~~

A beat transfers in each cycle with ``rdi_lp_valid`` and ``rdi_pl_trdy``
high. Once ``rdi_lp_valid`` is high it stays high, with ``rdi_lp_data``
unchanged, until the beat transfers or the link leaves Active.
``rdi_lp_valid`` is high only while the adapter's link state is Active.
Beats alternate beat 0, beat 1 from each entry into Active, because a flit
whose beat 0 has left when the link leaves Active is sent again from beat 0.
The adapter may leave idle cycles between beats and between flits. With
``rdi_pl_trdy`` held high it sends a flit every two cycles when it has flits
to send.

RDI receive
~~~~~~~~~~~

A beat is taken in each cycle with ``rdi_pl_valid`` high while the adapter's
link state is Active or Retrain, because beats that were already on the wire
when the link entered Retrain may still arrive. Beats in link state Reset are
ignored. Beats are counted beat 0, beat 1 from each entry into Active. A flit
of which only beat 0 has arrived when the count restarts, or when the link
state enters Reset, is discarded and counted in ``CNT_RX_PARTIAL_DROP``. The
physical layer may leave any number of cycles between beats.

Assumptions on the physical layer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The adapter relies on these rules, and the testbench's channel model keeps
them:

* ``rdi_pl_trdy`` is high only while ``rdi_pl_state_sts`` reports Active.
* ``rdi_pl_valid`` is high only while ``rdi_pl_state_sts`` reports Active or
  Retrain, and is low in the first cycle of Active after Reset or Retrain.
  The adapter's link state follows ``rdi_pl_state_sts`` one cycle late, so a
  beat in that cycle would be lost.
* The link reports Active only while the adapters at both ends request
  Active. A Reset or LinkError request at either end takes both ends to Reset
  or LinkError.
* Retrain, requested by either end, lasts some cycles and returns to Active
  if both ends still request it.
* A flit's two beats arrive in one period of Active or Retrain. A beat 1
  that arrives after a Retrain whose beat 0 came before it would misframe
  the receiver until the Nak retries of the receive side request a Retrain.


Link states
-----------

The adapter keeps its own link state, which is Reset, Active or Retrain and
is shown in ``STATUS`` and on ``fdi_pl_state_sts``. It is Reset after
``rst_n``, after link enable (``CTRL`` bit 0) is cleared, and after the
physical layer reports LinkError. In each of these cases it stays Reset until
``rdi_pl_state_sts`` has reported Reset, and only then follows
``rdi_pl_state_sts``: Reset gives Reset, Active gives Active, Retrain gives
Retrain, and LinkError gives Reset again with the same rule. The link state
follows the sampled ``rdi_pl_state_sts`` one cycle late.

``rdi_lp_state_req`` is set as follows, in priority order:

#. Reset while ``rst_n`` is low, while link enable is clear, and while the
   link state is held in Reset waiting for the physical layer to report
   Reset.
#. Retrain from the cycle after a retrain request (see `Retrain requests`_)
   while ``rdi_pl_state_sts`` reports Active, so until the cycle after it
   first reports another state. A request is made only while it reports
   Active.
#. Active otherwise.

So software loads the mode, timers and classification table before it sets
link enable. ``fdi_pl_state_sts`` equals the link state, except that it
shows LinkError while the physical layer reports LinkError.

While the link state is Reset every unit is held flushed: the ingress buffer,
the retry buffer, the output buffer, the DLLP slots and holds, and the
sequence state (next sequence 0, acked 255, expected 0, no Nak pending).

The mode (``CTRL`` bit 1, 0 standard, 1 latency-optimized) is sampled into
the active mode (``STATUS`` bit 4) when the link state goes from Reset to
Active. A mode write therefore takes effect at the next link-up. Both
adapters of a link must be programmed to the same mode. A mismatch shows up as
counted malformed DLPs and markers.

Link events
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 42 40

   * - Event
     - Transmit side
     - Receive side
   * - Link state enters Reset (``rst_n``, link enable cleared, Reset or
       LinkError reported)
     - Flush ingress buffer, retry buffer, output buffer and DLLP slots.
       Next sequence 0, acked 255. Flits discarded are counted
       (``CNT_FDI_FLUSH_FLITS`` for the ingress buffer, a partial flit
       included, ``CNT_TX_FLUSH_FLITS`` for unacked flits).
     - Flush beat assembly and DLLP holds. Expected sequence 0, no Nak
       pending, Nak timers and run counts cleared. A flit whose beat 1 was
       sampled at edge B is dropped with no count and no effect if
       ``fdi_pl_state_sts`` shows Reset or LinkError in the cycle that ends
       at edge B + 1 or B + 2, that is, before its decision edge. Any other
       flit is handled whole even where that runs into Reset. Its beat 0 can
       start on ``fdi_pl_data`` as late as the second cycle that shows
       Reset, its ack fields are decoded and counted while the transmit
       side's flush counts the flits unacked before them, and a DLLP that it
       carries is classified and counted and then flushed with the holds.
   * - Active to Retrain
     - Stop starting flits. The output buffer keeps its whole flits, and a
       flit whose beat 0 has left is sent again from beat 0, with the DLP it
       already has. Slots and retry buffer are kept. The replay timer and the
       Nak-run count are held cleared until Active.
     - Keep the expected sequence. Beats still arriving are checked and
       their acks and DLPs used, but no Nak is scheduled, and Nak state and
       the Nak retry timer are held cleared.
   * - Retrain to Active
     - First send the flits held in the output buffer, then replay every
       unacked flit from acked + 1, then resume. Restart the replay timer.
     - Restart the beat count. Discard and count a half-received flit.

Reset of one adapter
~~~~~~~~~~~~~~~~~~~~

When one adapter is reset alone in mid-traffic, its ``rdi_lp_state_req``
shows Reset from the first edge that samples ``rst_n`` low, and the physical
layer takes the link to Reset at both ends a few cycles later. The other
adapter sees Reset, enters link state Reset and flushes, counting the flits it
discards. The reset adapter comes out of ``rst_n`` with link enable clear and
requests Reset until software sets link enable. Once both request Active, the
physical layer trains and both ends start a new session at sequence 0 with
empty buffers. Flits and DLLPs that were in flight in the old session are lost
at both ends, and the protocol layers see Reset on ``fdi_pl_state_sts``.
Exactly-once, in-order delivery holds within each session. An adapter never
joins an Active link without the physical layer having reported Reset to it
first.


Transmit
--------

Flit arbitration
~~~~~~~~~~~~~~~~

The adapter starts whole flits on its transmit path, one every two cycles at
most, in this priority order:

#. A pending replay.
#. A complete new flit from FDI, if fewer than 64 flits are unacked. A flit
   is complete when beat 0 is held and beat 1 is held or being accepted in
   the same cycle.
#. A NOP flit, if one is due.

A NOP flit is due when a Nak is requested, when an ack has been owed for
``ACK_DELAY`` cycles with no flit started, when a DLLP is waiting in a slot,
or after a Nak that asked for nothing (see the ack and Nak table). A NOP flit
may start while beat 0 of a new flit is held and its beat 1 has not arrived,
so a protocol layer that stalls between beats never holds up acks, Naks or
DLLPs. Flits are started only in link state Active and only when the output
buffer has room for them, so ``rdi_pl_trdy`` backpressure stops new starts
without losing anything.

The timing rules here and under `Ack, Nak, replay and retrain`_ count clock
edges at the ports. A flit "driven after edge t" has its beat 0 first driven
on ``rdi_lp_valid`` and ``rdi_lp_data`` after edge t. Each rule assumes that
the transmit path is free when the flit could start, and each of these adds
cycles:

* A flit that started in the cycle before, because a start takes two cycles.
  This adds one cycle.
* No room in the output buffer, which holds four flits. The start waits until
  a flit has left.
* A beat in the RDI output register that ``rdi_pl_trdy`` has not yet taken.
* A pending replay or a complete new flit, which starts first. It also
  carries the ack, so a NOP flit that was due for the ack alone is no longer
  needed.

With ``ACK_DELAY`` = D, let E be the edge that samples on ``rdi_pl_data``
beat 1 of the accepted or duplicate payload flit that makes an ack owed.
Unless another flit starts first and carries the ack, a NOP flit carrying it
is driven after edge E + D + 6. Further flits that arrive while the ack is owed do not restart
the count. ``ACK_DELAY`` = 0 adds no wait, so the NOP flit is driven after
E + 6, and ``ACK_DELAY`` = 1 gives E + 7. For example, at the reset value of
16 a flit whose beat 1 is sampled at edge 1000 is acked by a NOP flit driven
after edge 1022.

Sequence numbers and the retry buffer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Sequence numbers are 8 bits and wrap. ``next`` is the next to assign (0 after
Reset) and ``acked`` the last acknowledged (255 after Reset). A new payload
flit gets SEQ = ``next`` and is stored in the retry buffer, as the protocol
layer gave it, until it is retired. At most 64 flits are unacked, that is
(``next`` - ``acked`` - 1) mod 256 never exceeds 64. NOP flits are never
stored and carry SEQ = ``next`` - 1.

Every flit, new, replayed or NOP, gets fresh adapter fields when it is
started: flit kind, SEQ, ack type and ACK_SEQ = expected - 1 as the receive
side holds it at that moment. A replayed flit gets a fresh DLP exactly like a
new one. Only a standard-mode Flit_Marker comes from the retry buffer.

The ack type is Nak in a flit that carries a requested Nak, and Ack
otherwise. A Nak also acknowledges everything up to its ACK_SEQ.

DLLP store
~~~~~~~~~~

Every accepted DLLP from ``fdi_lp_dllp`` is checked in this order, and the
first rule that applies decides:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Condition
     - Action
   * - ``fdi_lp_dllp_ofc`` changed between the beats of the DLLP
     - Drop. ``CNT_DLLP_TX_OFC_CHANGE``, ``ERR_DLLP_TX_OFC_CHANGE``.
   * - All 32 bits zero
     - Drop. ``CNT_DLLP_TX_ZERO``, ``ERR_DLLP_TX_ZERO``.
   * - Optimized_Update_FC with bit 31 set
     - Drop. ``CNT_DLLP_TX_OFC_BIT31``, ``ERR_DLLP_TX_OFC_BIT31``.
   * - No valid row of its kind matches
     - Drop. ``CNT_DLLP_TX_UNCLASSIFIED``, ``ERR_DLLP_TX_UNCLASSIFIED``.
   * - Slot empty
     - Store, join the tail of the order queue.
   * - Slot waiting, row has replace set
     - Overwrite the waiting value, keep its place in the queue.
       ``CNT_DLLP_TX_REPLACED``.
   * - Slot waiting, row has replace clear
     - Drop the new DLLP. ``CNT_DLLP_TX_DROP_NOREPLACE``,
       ``ERR_DLLP_TX_DROP``.

Classification uses byte 0 of the DLLP (bits 7:0). A DLLP with
``fdi_lp_dllp_ofc`` low is looked up in rows 0 to 15 (``PTM_DCLS(0)`` to
``PTM_DCLS(15)``), an Optimized_Update_FC in rows 16 to 31. A row hits when it
is valid and (byte 0 AND mask) equals (match AND mask). The lowest-numbered
hitting row of the kind decides the slot (0 to 15) and the replace flag. An
Update_FC and the Optimized_Update_FC of the same type may be sent to the same
slot, and then the newest wins whatever its format. A slot holds 32 bits and
the Optimized_Update_FC bit.

The order queue holds the waiting slots, oldest first. The slot at its head
is the one the next flit takes.

DLP insertion and the commit point
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The DLP of a flit is chosen at the clock edge that loads its beat 0 into the
RDI output register, that is, the edge after which beat 0 is first driven on
``rdi_lp_data`` with ``rdi_lp_valid`` high. At that edge the flit takes the
head of the order queue and the slot is emptied. This pick is the commit
point. A beat 0 loaded at the edge at which the link state leaves Active is
not driven then, so that edge is no commit point, and the flit picks when it
is loaded again after the Retrain. If no slot is waiting,
the flit carries a NOP DLLP (all zero). A flit carrying an
Optimized_Update_FC has the DLP flag set. A standard-mode Flit_Marker flit
takes nothing. A flit that is rewound by Retrain keeps the DLP it took and is
not picked again.

A DLLP whose last beat is sampled on ``fdi_lp_dllp`` at edge L is accepted at
edge L + 1 and can be taken at any commit point from edge L + 2 on, that is,
at any commit point after its accept edge. The flit whose commit point is
edge C therefore carries the following:

* The order queue is formed by the accepts at edges up to C - 1 and the picks
  at edges before C. Slots join its tail in the order of the accept edges at
  which they were filled while empty, and a replacement keeps the slot's
  place.
* If the queue is empty, the flit carries a NOP DLLP.
* Otherwise it carries the slot at the head of the queue, with the last value
  accepted into that slot at an edge up to C - 1.

There is no extra delay for an empty queue. A DLLP accepted at edge A while
no other slot waits, or while the only waiting slot is picked at edge A, is
taken by a flit whose commit point is edge A + 1. A DLLP accepted at edge C
is never taken at C. If the flit committed at C picks the slot that this
DLLP is for, the flit takes the old value, and the new value fills the
emptied slot and joins the tail of the queue as a store (counted in
``CNT_DLLP_TX_IN`` only, not as a replacement). For example, with the queue
holding slot 3 (value P) alone, a DLLP Q for slot 3 whose last beat is sampled
at edge 100 and a commit point at edge 101 give P to that flit and leave Q
waiting at the head, so the next flit takes Q.

Every flit that takes a DLLP is counted in ``CNT_DLLP_TX_SENT``.

DLLPs are not stored in the retry buffer and are not replayed. A DLLP whose
flit is corrupted on the link is lost, and the protocol layer's periodic
updates make good for it.

The store keeps these rules:

* A slot never sends a value older than one it has accepted.
* A waiting slot is always in the order queue, exactly once.
* A DLLP that is stored in an empty slot while no older DLLP is waiting,
  with the link Active, is carried by one of the first two flits whose beat 0
  is first driven on ``rdi_lp_data`` after the clock edge that samples the
  DLLP's last beat on ``fdi_lp_dllp``. Standard-mode Flit_Marker flits are
  not counted. The rule holds under any ``rdi_pl_trdy`` backpressure.

The header fields of a flit (kind, SEQ, Nak bit and ACK_SEQ) are fixed
earlier, at the edge that starts the flit (its start edge, see `Flit
arbitration`_). The commit point comes three edges after the start edge when
the transmit path is unloaded, and later otherwise. The transmit path is
unloaded from any cycle in which ``fdi_pl_state_sts`` shows Active, it showed
Active in the cycle before, and ``rdi_lp_valid`` is low, for as long as
``fdi_pl_state_sts`` stays Active and ``rdi_pl_trdy`` is high in every cycle.
The timer rules below that end in a flit use this condition, because only
then is the start edge known at the ports.

Refresh timer
~~~~~~~~~~~~~

The refresh timer covers DLLPs that wait while flits leave that cannot carry
them (a run of standard-mode Flit_Marker flits). The protocol layer answers a
request on ``fdi_pl_nio_req`` with an NIO flit, which takes the waiting
DLLP. Each rise of ``fdi_pl_nio_req`` is counted in ``CNT_NIO_REQ``.

The timer of a slot starts at the edge F that samples the last beat of the
DLLP that fills the slot while it is empty. A replacement keeps F. With
``REFRESH`` = n from 1 to 65535, ``fdi_pl_nio_req`` rises at the later of
these two edges, as long as the slot is then at the head of the order queue:

* edge F + n + 1,
* the edge after the commit point that made the slot the head.

It does not rise at an edge that is itself a commit point taking that slot.
Once high, it stays high until the next commit point that takes a DLLP, at
which edge it falls, and it is low at the edge after the link state enters
Reset. For example, with ``REFRESH`` = 64 and an empty queue, a DLLP whose
last beat is sampled at edge 144 raises the request at edge 209 unless a flit
takes it first. After a pick the request falls for at least one cycle and
then rises again at the next edge if the new head has also waited long
enough, so that each NIO flit answers one rise.

With ``REFRESH`` = 0 the timer is off and ``fdi_pl_nio_req`` stays low. A
write of 0 at edge W takes a raised request low at edge W + 1.

Flit_Marker on transmit
~~~~~~~~~~~~~~~~~~~~~~~

In standard mode a Flit_Marker flit keeps its own DLP and flag on every copy,
first transmission and replays alike, and no DLLP rides in it. In
latency-optimized mode the marker is payload (bytes 244 to 247), is stored
and replayed with the payload, and the flit takes a DLLP as any other does.


Receive
-------

CRC check and sequence window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The adapter acts on no field of a flit before its CRC is checked. A CRC-bad
flit is counted in ``CNT_RX_CRC_BAD`` (class ``ERR_RX_CRC``) and schedules a
Nak if none is pending. Nothing else in it is used.

For a CRC-good flit, with d = (SEQ - expected) mod 256:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Case
     - Action
   * - payload, d = 0
     - Accept. Deliver on FDI, expected + 1, close a Nak episode, ack owed.
       ``CNT_RX_FLIT_ACCEPT``.
   * - payload, d in 192 to 255
     - Duplicate (behind by 1 to 64). Discard, ack owed.
       ``CNT_RX_DUPLICATE``.
   * - payload, d in 1 to 63, Nak pending
     - Go-back-N fill. Discard. ``CNT_RX_GBN_FILL``.
   * - payload, d in 1 to 63, no Nak pending
     - Lost flit. Discard, schedule a Nak. ``CNT_RX_SEQ_GAP``,
       ``ERR_RX_SEQ_GAP``.
   * - payload, d in 64 to 191
     - Out of window. Discard, schedule a Nak if none is pending.
       ``CNT_RX_OUT_OF_WINDOW``, ``ERR_RX_OUT_OF_WINDOW``.
   * - NOP flit, d = 255 (SEQ = expected - 1)
     - The sender has nothing newer. Close a Nak episode.
   * - NOP flit, d in 0 to 63
     - The sender's newest flits were lost. Schedule a Nak if none is
       pending.
   * - NOP flit, d in 64 to 254
     - Discard. ``CNT_RX_NOP_SEQ_BAD``, ``ERR_RX_NOP_SEQ``.
   * - reserved flit kind (2 or 3)
     - Discard the whole flit, its ack fields and DLP included.
       ``CNT_RX_KIND_RSVD``, ``ERR_RX_KIND_RSVD``.

Every CRC-good flit is counted in ``CNT_RX_FLIT_GOOD``. For every CRC-good
payload or NOP flit, whatever the sequence outcome, the ack type and ACK_SEQ
go to the transmit side and the DLP goes to DLP receive, because a replayed or
NOP flit carries a DLP picked fresh. A Flit_Marker belongs to its flit and is
delivered only with an accepted flit.

Nak scheduling and Nak retry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Scheduling a Nak opens a Nak episode, is counted in ``CNT_RX_NAK_SCHED`` and
requests a Nak from the transmit side. The request stays until a flit carrying
it is started, and exactly that flit has the Nak bit set. A request that is
still waiting after the edge at which its episode closes is withdrawn, so
no later flit carries it.
A Nak flit that is still in the output buffer when the link state enters
Reset is discarded with the buffer. The Nak carries
ACK_SEQ = expected - 1. While the episode is open, further errors schedule
nothing. Naks are scheduled only in link state Active.

A received flit is decided at edge B + 2, where B is the edge that samples its
beat 1 on ``rdi_pl_data``. A flit that schedules a Nak requests it at that
edge. The episode closes at the decision edge of a payload flit that is
accepted or of a NOP flit with SEQ = expected - 1, and at the end of the
first cycle in which the link state is not Active. A flit decided at the end
of a cycle outside Active sees no Nak pending. A Nak requested at edge R
is carried by the first flit started after R. With the transmit path
unloaded (see `DLP insertion and the commit point`_) that is the first flit
whose commit point is at edge R + 4 or later. For example, a CRC-bad flit
whose beat 1 is sampled at edge 1000 requests a Nak at edge 1002, and on an
unloaded path the first flit committed at edge 1006 or later carries it.

The Nak retry timer asks for the Nak again when the far side has not answered
it. It starts at the start edge T of the flit that carries the episode's Nak,
the first one or a retried one. With ``NAK_RETRY`` = n from 1 to 65535 the
Nak is requested again at edge T + n (counted in ``CNT_RX_NAK_RETRY``),
unless the episode has closed at that edge or before, and the timer starts
again from the flit that carries the retried Nak. At the ports, when the transmit path is
unloaded from before the commit point N of the flit carrying the previous Nak
until the retried Nak is carried, this gives the following rule. The retried
Nak is carried by the first flit whose commit point is at edge N + n + 1 or
later, unless the episode closes at an edge up to N + n - 3, that is, unless
a flit that closes it has its beat 1 sampled at an edge up to N + n - 5. For
example, with ``NAK_RETRY`` = 300 and the first Nak committed at edge 2040,
the retried Nak is committed at edge 2341 on an idle link.

With ``NAK_RETRY`` = 0 the timer is off. The Nak is sent once per episode,
and the episode waits for the flit that closes it or for the link to leave
Active.

The receive side counts its Nak retry requests since the decision edge of the
last CRC-good flit of any kind. A request at the same edge as that decision
counts as the first. The count is also cleared outside Active and by a
Retrain request of its own. With ``NAK_RUN`` = m from 1 to 255, the request
that brings the count to m also asks for a Retrain (``CNT_RETRAIN_RX``,
``ERR_RETRAIN``) and clears the count. Its Nak is still requested. If that
request is made at edge R, ``rdi_lp_state_req`` shows Retrain from edge R + 1,
provided ``rdi_pl_state_sts`` reports Active in the cycle before that edge (see
`Link states`_). On an unloaded path, R = N + n - 3 for the commit point N of
the flit carrying the previous Nak, so ``rdi_lp_state_req`` changes at edge
N + n - 2. With ``NAK_RUN`` = 0 neither the Nak retry run nor the transmit Nak
run (see `Retrain requests`_) asks for a Retrain. The count then stays at 255
once it gets there. A nonzero ``NAK_RUN`` written later makes the next retry
request ask for a Retrain if the count it reaches is ``NAK_RUN`` or more.

An ack is owed after an accepted or duplicate flit, and stays owed until a
flit carrying ACK_SEQ is started. If the two happen in the same cycle the ack
stays owed.

DLLP holds and pl_dllp
~~~~~~~~~~~~~~~~~~~~~~

A received DLLP or Optimized_Update_FC (see `DLP reading rules`_) is
classified through the same table as on transmit (rows 0 to 15 for DLLPs, 16
to 31 for Optimized_Update_FCs) and goes to the hold the row names, with the
same rules as the transmit slots:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Condition
     - Action
   * - No valid row of its kind matches
     - Drop. ``CNT_DLLP_RX_UNCLASSIFIED``, ``ERR_DLLP_RX_UNCLASSIFIED``.
   * - Hold empty
     - Store, join the tail of the hold order queue.
   * - Hold waiting, row has replace set
     - Overwrite, keep the place in the queue. ``CNT_DLLP_RX_REPLACED``.
   * - Hold waiting, row has replace clear
     - Drop the new one. ``CNT_DLLP_RX_DROP_NOREPLACE``,
       ``ERR_DLLP_RX_DROP``.

Holds are sent on ``fdi_pl_dllp`` oldest first. A hold is emptied when its
first beat is loaded into the output register, and each DLLP is counted in
``CNT_DLLP_RX_FWD`` when its last beat is driven. Every Flit_Marker delivered
with an accepted flit, in either mode, is counted in ``CNT_MARKER_RX``.

At ``DLLP_W`` = 16 a DLLP takes two cycles, one flit time, and at 32 it takes
one, so the holds keep up with a far side that sends a DLLP in every flit.


Ack, Nak, replay and retrain
----------------------------

Received acks and Naks
~~~~~~~~~~~~~~~~~~~~~~

For a received ack or Nak with sequence a, let u = (``next`` - 1 -
``acked``) mod 256 be the number of unacked flits and r = (a - ``acked``) mod
256. "Retire up to a" makes a the new ``acked``.

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Type
     - r
     - Action
   * - Ack
     - 0 to u
     - Retire up to a (nothing if r = 0).
   * - Ack
     - u + 1 to 255
     - Ignore. ``CNT_ACK_BAD``, ``ERR_ACK_BAD``.
   * - Nak
     - 0 to u - 1
     - Retire up to a, replay from a + 1. Counts toward the Nak run.
   * - Nak
     - u
     - Retire up to a. Nothing to replay. ``CNT_NAK_NOOP``, not counted
       toward the Nak run. A NOP flit becomes due, so that its SEQ closes the
       far side's Nak episode.
   * - Nak
     - 192 to 255 (a already retired)
     - Replay from ``acked`` + 1 and count toward the Nak run. If no flit is
       unacked, a NOP flit becomes due instead, and the Nak does not count
       toward the Nak run. ``CNT_NAK_RETIRED``,
       ``ERR_NAK_RETIRED``.
   * - Nak
     - u + 1 to 191
     - Ignore. ``CNT_ACK_BAD``, ``ERR_ACK_BAD``.

A replay that a Nak starts is driven after edge E + 7, where E is the edge
that samples beat 1 of the Nak's flit on ``rdi_pl_data`` (see the timing
rules under `Flit arbitration`_).

Every received Nak, whatever its row, is counted in ``CNT_NAK_RX``. Each
replay that starts is counted in ``CNT_REPLAY`` and each replayed flit
in ``CNT_TX_FLIT_REPLAY``. A replay sends every flit from its start sequence
to ``next`` - 1 in order. New flits, NOP flits and replayed flits started are
counted in ``CNT_TX_FLIT_NEW``, ``CNT_TX_FLIT_NOP`` and ``CNT_TX_FLIT_REPLAY``.
``STATUS`` bit 6 is high while a replay is in progress.

Replay timer
~~~~~~~~~~~~

The replay timer counts in link state Active while at least one flit is
unacked. It restarts on every retirement, when a replay starts and when it
expires, and is held cleared outside Active. When it reaches
``REPLAY_TIMEOUT`` the adapter replays from ``acked`` + 1
(``CNT_REPLAY_TIMEOUT``, ``ERR_REPLAY_TIMEOUT``), and the timeout counts
toward the Nak run. ``REPLAY_TIMEOUT`` = 0 turns the timer off. It is then
held cleared and no timeout replay ever starts.

With ``REPLAY_TIMEOUT`` = T of 1 or more, the first flit of a timeout replay
is driven after the edge in the last column, counted from the event that
last restarted the timer:

.. list-table::
   :header-rows: 1
   :widths: 44 36 20

   * - Last restart
     - Edge t
     - Replay driven after
   * - A received ack or Nak that retires flits, or a Nak that starts a
       replay
     - The edge that samples beat 1 of its flit on ``rdi_pl_data``
     - t + T + 8
   * - The first new flit sent while no flit is unacked
     - The edge after which its beat 0 is first driven
     - t + T + 2
   * - Any replay (on a Nak, a timeout or the return to Active)
     - The edge after which beat 0 of its first flit is first driven
     - t + T + 1

The last two rows assume that the flit at t did not wait for the transmit
path. For example, with T = 40 a lone flit first driven after edge 1000 whose
acks are all lost is replayed after edges 1042, 1083, 1124 and so on, T + 1
apart.

Call Z the edge that a row gives. The timer expires in the cycle that ends
at edge Z - 4, which is also the cycle in which a received flit whose beat 1
was sampled at edge Z - 7 takes effect. Three things can meet the expiry
there:

* A retiring ack or Nak wins. The timer restarts, no timeout replay starts
  and neither ``CNT_REPLAY_TIMEOUT`` nor ``ERR_REPLAY_TIMEOUT`` is raised.
  One whose beat 1 is sampled at edge Z - 6 or later comes after the replay
  has started, and moves the replay up past what it retires.
* A Nak that starts a replay also wins, whether or not it retires flits. Its
  replay is the only one, runs from the Nak's point and is driven after edge
  Z. It is counted in ``CNT_REPLAY`` and counts once toward the Nak run, and
  neither ``CNT_REPLAY_TIMEOUT`` nor ``ERR_REPLAY_TIMEOUT`` is raised.
* A replay still under way, one whose last flit is driven after edge Z - 1
  or later, makes the expiry start nothing. The timer restarts, and the next
  expiry comes T + 1 edges later. An expiry that starts nothing is not
  counted in ``CNT_REPLAY_TIMEOUT`` and raises no ``ERR_REPLAY_TIMEOUT``.

Retrain requests
~~~~~~~~~~~~~~~~

The Nak-run count counts the Naks that start a replay and the replay
timeouts since the last retirement. A retirement clears it, and a Nak that
retires flits and starts a replay leaves it at 1. When such a Nak or a
timeout brings it to ``NAK_RUN`` or above, the adapter asks for a Retrain
(``CNT_RETRAIN_TX``, ``ERR_RETRAIN``) and clears the count. The count then
stays at zero until the link leaves Active, and it is held cleared outside
Active. The replay that the Nak or timeout starts goes ahead.

``NAK_RUN`` = 1 asks for a Retrain on the first Nak that starts a replay or
the first timeout, also when that Nak retires flits. ``NAK_RUN`` = 0 turns
the request off, and the count is held at zero while it is 0.

With the physical layer reporting Active, ``rdi_lp_state_req`` shows Retrain
after edge E + 4 for a Nak whose flit's beat 1 is sampled at edge E, and
after edge Z - 3 for a timeout, Z being the edge of its replay in the table
under `Replay timer`_.

A retrain request from either source (the Nak run above or the receive side's
Nak retry run) sets ``rdi_lp_state_req`` to Retrain as described under
`Link states`_. ``STATUS`` bit 5 shows it.

Timers and thresholds
~~~~~~~~~~~~~~~~~~~~~

All periods are in ``clk`` cycles. A written value applies from the next
cycle, also to a timer that is already running. Each register has an exact
rule in the section named below, counted from the event in the table. The
reset values of ``NAK_RETRY`` and ``REPLAY_TIMEOUT`` exceed the ack loop at a
100-cycle round trip (about 125 cycles), with the replay timeout the longer.

.. list-table::
   :header-rows: 1
   :widths: 17 25 20 20 18

   * - Register
     - Meaning
     - Value 0
     - Started by
     - Exact rule
   * - ``ACK_DELAY``
     - Cycles an owed ack waits before a NOP flit is due
     - A NOP flit is due as soon as an ack is owed
     - The ack becoming owed, or a flit start while it stays owed
     - `Flit arbitration`_
   * - ``NAK_RETRY``
     - Period of the receive-side Nak retry
     - No Nak retry
     - The start edge of the flit carrying the Nak
     - `Nak scheduling and Nak retry`_
   * - ``REPLAY_TIMEOUT``
     - Cycles without a retirement before a replay from ``acked`` + 1
     - No timeout replay
     - A retirement, a replay start, or the first unacked flit in Active
     - `Replay timer`_
   * - ``REFRESH``
     - Wait of the head DLLP before ``fdi_pl_nio_req`` rises
     - No NIO request
     - The last beat of the DLLP that fills the slot
     - `Refresh timer`_
   * - ``NAK_RUN``
     - Length of the transmit Nak run and of the receive Nak retry run that
       request a Retrain
     - No Retrain request from either run
     - A Nak that replays or a replay timeout (transmit), a Nak retry request
       (receive)
     - `Retrain requests`_, `Nak scheduling and Nak retry`_

Values from 1 up behave exactly as the rules state, with no tolerance.


Bad input
---------

Every bad input has a defined action, a counter and no hang. Each error class
also sets its ``ERR_STATUS`` bit and may be logged in ``ERR_LOG``.

.. list-table::
   :header-rows: 1
   :widths: 34 30 20 16

   * - Input
     - Action
     - Counter
     - Error class
   * - CRC-bad flit on RDI
     - Discard, schedule a Nak if none is pending
     - ``CNT_RX_CRC_BAD``
     - ``ERR_RX_CRC``
   * - CRC-good payload flit, d in 1 to 63, no Nak pending
     - Discard, schedule a Nak
     - ``CNT_RX_SEQ_GAP``
     - ``ERR_RX_SEQ_GAP``
   * - CRC-good payload flit out of window (d in 64 to 191)
     - Discard, schedule a Nak if none is pending
     - ``CNT_RX_OUT_OF_WINDOW``
     - ``ERR_RX_OUT_OF_WINDOW``
   * - CRC-good NOP flit, d in 64 to 254
     - Discard
     - ``CNT_RX_NOP_SEQ_BAD``
     - ``ERR_RX_NOP_SEQ``
   * - CRC-good flit of reserved kind
     - Discard whole flit
     - ``CNT_RX_KIND_RSVD``
     - ``ERR_RX_KIND_RSVD``
   * - Half-received flit when the beat count restarts or the link state
       enters Reset
     - Discard
     - ``CNT_RX_PARTIAL_DROP``
     - none
   * - Ack for an unsent or retired sequence, Nak for an unsent sequence
     - Ignore
     - ``CNT_ACK_BAD``
     - ``ERR_ACK_BAD``
   * - Nak for a sequence already retired
     - Replay from ``acked`` + 1
     - ``CNT_NAK_RETIRED``
     - ``ERR_NAK_RETIRED``
   * - Replay timeout
     - Replay from ``acked`` + 1
     - ``CNT_REPLAY_TIMEOUT``
     - ``ERR_REPLAY_TIMEOUT``
   * - Nak run or Nak retry run reaches ``NAK_RUN``
     - Request Retrain
     - ``CNT_RETRAIN_TX`` or ``CNT_RETRAIN_RX``
     - ``ERR_RETRAIN``
   * - Unclassified DLLP or Optimized_Update_FC on ``fdi_lp_dllp``
     - Drop
     - ``CNT_DLLP_TX_UNCLASSIFIED``
     - ``ERR_DLLP_TX_UNCLASSIFIED``
   * - DLLP for a waiting slot whose row forbids replacement
     - Drop the new DLLP
     - ``CNT_DLLP_TX_DROP_NOREPLACE``
     - ``ERR_DLLP_TX_DROP``
   * - All-zero DLLP on ``fdi_lp_dllp``
     - Drop
     - ``CNT_DLLP_TX_ZERO``
     - ``ERR_DLLP_TX_ZERO``
   * - Optimized_Update_FC with bit 31 set on ``fdi_lp_dllp``
     - Drop
     - ``CNT_DLLP_TX_OFC_BIT31``
     - ``ERR_DLLP_TX_OFC_BIT31``
   * - ``fdi_lp_dllp_ofc`` changing within a DLLP
     - Drop
     - ``CNT_DLLP_TX_OFC_CHANGE``
     - ``ERR_DLLP_TX_OFC_CHANGE``
   * - Unclassified received DLLP or Optimized_Update_FC
     - Drop
     - ``CNT_DLLP_RX_UNCLASSIFIED``
     - ``ERR_DLLP_RX_UNCLASSIFIED``
   * - Received DLLP for a waiting hold whose row forbids replacement
     - Drop the new one
     - ``CNT_DLLP_RX_DROP_NOREPLACE``
     - ``ERR_DLLP_RX_DROP``
   * - Header bit 4 (DLP flag) set over an all-zero DLP
     - Drop the DLP, handle the flit normally
     - ``CNT_DLP_FLAG_ZERO``
     - ``ERR_DLP_FLAG_ZERO``
   * - Flit_Marker in the DLP in latency-optimized mode
     - Drop the DLP, handle the flit normally
     - ``CNT_LO_DLP_MARKER``
     - ``ERR_LO_DLP_MARKER``
   * - Standard mode, DLP flag set on FDI with DLP bit 31 clear
     - Clear the flag, fill the DLP
     - ``CNT_FDI_MARKER_FLAG_BAD``
     - ``ERR_FDI_MARKER_FLAG``
   * - Latency-optimized mode, DLP flag set on FDI (marker flag in the wrong
       mode)
     - Clear the flag, fill the DLP
     - ``CNT_FDI_WRONG_MODE``
     - ``ERR_FDI_WRONG_MODE``
   * - APB access outside the map or not word-aligned
     - ``pslverr``, read data 0, no write
     - none
     - none
   * - APB write to a read-only register
     - Ignored, no error
     - none
     - none

Duplicates, go-back-N fills, replays, replaced DLLPs and Naks are part of
normal operation on a noisy link. They are counted but raise no error class.


Registers
---------

APB access
~~~~~~~~~~

The slave follows APB with byte strobes. A transfer is a setup phase (``psel``
high, ``penable`` low) followed by an access phase (``psel`` and ``penable``
high). Out of reset ``pready`` is high, so the access phase lasts one cycle.
A read returns the register as it was in the setup-phase cycle. A write takes
effect at the edge that ends the access phase. In a write, byte lanes whose
``pstrb`` bit is clear are left unchanged, except where a table below says
that any write acts on the whole register. ``pslverr`` is high in the access
phase of a transfer to an address outside the map below, including addresses
that are not word-aligned. Such a read returns 0 and such a write changes
nothing. While ``rst_n`` is low ``pready`` is low and no transfer completes. A
transfer held across the end of reset completes in the first cycle after
reset.

Register map
~~~~~~~~~~~~

Software sees the same map, with ``PTM_CNT(n)`` and ``PTM_DCLS(n)`` for the
arrays, through the C header ``sw/ptm_regs.h``.

.. list-table::
   :header-rows: 1
   :widths: 12 20 10 58

   * - Address
     - Register
     - Access
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x50544D01.
   * - 0x004
     - ``CTRL``
     - RW
     - Bit 0 link enable (reset 0). Bit 1 mode, 0 standard, 1
       latency-optimized (reset 0). Other bits read 0.
   * - 0x008
     - ``STATUS``
     - RO
     - See below.
   * - 0x00C
     - ``IRQ_EN``
     - RW
     - Bit n enables error class n onto ``irq``, bits 19:0 (reset 0).
   * - 0x010
     - ``ERR_STATUS``
     - W1C
     - Bit n is set by error class n and stays set until software writes
       1 to it. Bits 19:0 (reset 0).
   * - 0x014
     - ``ERR_LOG``
     - RO, any write clears
     - The first error since ``ERR_LOG`` was last written, see below
       (reset 0).
   * - 0x020
     - ``ACK_DELAY``
     - RW
     - Bits 15:0, cycles an ack may wait before a NOP flit is due
       (reset 16).
   * - 0x024
     - ``NAK_RETRY``
     - RW
     - Bits 15:0, Nak retry period (reset 160).
   * - 0x028
     - ``REPLAY_TIMEOUT``
     - RW
     - Bits 15:0, replay timeout (reset 240).
   * - 0x02C
     - ``REFRESH``
     - RW
     - Bits 15:0, refresh period for waiting DLLPs (reset 256).
   * - 0x030
     - ``NAK_RUN``
     - RW
     - Bits 7:0, Nak-run and Nak-retry-run threshold for a Retrain
       request (reset 8).
   * - 0x100 + 4n
     - counter n
     - RO, any write clears
     - Counter n of the counter table, n = 0 to 45 (reset 0).
   * - 0x200 + 4n
     - ``PTM_DCLS(n)``
     - RW
     - Classification row n, n = 0 to 31 (reset 0, row invalid).

Bits not listed read 0 and ignore writes.

STATUS
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Bits
     - Field
   * - 1:0
     - The physical layer's state (``rdi_pl_state_sts``).
   * - 3:2
     - The adapter's link state.
   * - 4
     - Active mode, 1 latency-optimized.
   * - 5
     - Retrain requested (``rdi_lp_state_req`` shows Retrain).
   * - 6
     - Replay in progress.

Errors and interrupt
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 32 60

   * - Class
     - Name
     - Raised by
   * - 0
     - ``ERR_RX_CRC``
     - CRC-bad flit
   * - 1
     - ``ERR_RX_SEQ_GAP``
     - Payload flit ahead by 1 to 63 with no Nak pending
   * - 2
     - ``ERR_RX_OUT_OF_WINDOW``
     - Payload flit out of window
   * - 3
     - ``ERR_RX_NOP_SEQ``
     - NOP flit with a bad SEQ
   * - 4
     - ``ERR_RX_KIND_RSVD``
     - Reserved flit kind
   * - 5
     - ``ERR_ACK_BAD``
     - Ack or Nak ignored as outside the window
   * - 6
     - ``ERR_NAK_RETIRED``
     - Nak for a retired sequence
   * - 7
     - ``ERR_REPLAY_TIMEOUT``
     - Replay timer expiry
   * - 8
     - ``ERR_RETRAIN``
     - Retrain request from either source
   * - 9
     - ``ERR_DLLP_TX_UNCLASSIFIED``
     - Unclassified DLLP on transmit
   * - 10
     - ``ERR_DLLP_TX_DROP``
     - Transmit DLLP dropped, replacement not allowed
   * - 11
     - ``ERR_DLLP_TX_ZERO``
     - All-zero DLLP on transmit
   * - 12
     - ``ERR_DLLP_TX_OFC_BIT31``
     - Optimized_Update_FC with bit 31 set on transmit
   * - 13
     - ``ERR_DLLP_TX_OFC_CHANGE``
     - ``fdi_lp_dllp_ofc`` changed within a DLLP
   * - 14
     - ``ERR_DLLP_RX_UNCLASSIFIED``
     - Unclassified received DLLP
   * - 15
     - ``ERR_DLLP_RX_DROP``
     - Received DLLP dropped, replacement not allowed
   * - 16
     - ``ERR_DLP_FLAG_ZERO``
     - DLP flag over an all-zero DLP
   * - 17
     - ``ERR_LO_DLP_MARKER``
     - Flit_Marker in the DLP in latency-optimized mode
   * - 18
     - ``ERR_FDI_MARKER_FLAG``
     - Standard-mode marker flag with DLP bit 31 clear
   * - 19
     - ``ERR_FDI_WRONG_MODE``
     - Marker flag on FDI in latency-optimized mode

``irq`` is the OR of ``ERR_STATUS & IRQ_EN`` and follows both registers in
the cycle after they change.

``ERR_LOG`` holds the first error since it was last written:

.. list-table::
   :header-rows: 1
   :widths: 12 20 68

   * - Bits
     - Field
     - Contents
   * - 31
     - valid
     - An error has been logged.
   * - 21
     - rx_run
     - For class 8, set when the Retrain request came from the receive Nak
       retry run alone. Zero otherwise.
   * - 20:16
     - class
     - Error class number.
   * - 15:8
     - log_seq
     - A sequence number, by class as below.
   * - 7:0
     - log_ref
     - A reference sequence number, by class as below.

The sequence fields hold these values, taken in the cycle in which the error
fires, before that cycle's changes unless the table says otherwise:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Class
     - log_seq
     - log_ref
   * - 0 to 4 (received flit)
     - SEQ of the flit as received, even for a CRC-bad flit
     - Expected sequence
   * - 5, 6 (received ack or Nak)
     - ACK_SEQ as received
     - ``acked``
   * - 7 (replay timeout)
     - ``acked`` + 1, the first flit replayed
     - ``next`` - 1, the last flit replayed
   * - 8, transmit Nak run (rx_run 0)
     - ``acked`` + 1 after the retirement by the Nak that reached
       ``NAK_RUN``, the first flit it replays
     - ``next`` - 1
   * - 8, receive Nak retry run (rx_run 1)
     - Expected sequence - 1, the ACK_SEQ of the retried Nak
     - Expected sequence
   * - 9 to 19
     - 0
     - 0

A transmit Nak run that ends with a replay timeout or with a Nak for a
retired sequence also fires class 7 or 6, which is then the one logged.
When several classes fire in one cycle, the lowest class number is logged.

Counters
~~~~~~~~

Every counter is 32 bits, saturates at 0xFFFFFFFF and resets to 0 with
``rst_n``. Any write to a counter clears it, whatever ``pwdata`` and
``pstrb``. Counters keep their values across link resets. A flush counter may
add more than one in a cycle.

.. list-table::
   :header-rows: 1
   :widths: 7 9 32 52

   * - n
     - Address
     - Name
     - Counts
   * - 0
     - 0x100
     - ``CNT_TX_FLIT_NEW``
     - New payload flits started
   * - 1
     - 0x104
     - ``CNT_TX_FLIT_REPLAY``
     - Replayed flits started
   * - 2
     - 0x108
     - ``CNT_TX_FLIT_NOP``
     - NOP flits started
   * - 3
     - 0x10C
     - ``CNT_REPLAY``
     - Replays started
   * - 4
     - 0x110
     - ``CNT_REPLAY_TIMEOUT``
     - Replay timer expiries that started a replay
   * - 5
     - 0x114
     - ``CNT_NAK_RX``
     - Received Naks, whatever their outcome
   * - 6
     - 0x118
     - ``CNT_NAK_NOOP``
     - Received Naks that ask for nothing
   * - 7
     - 0x11C
     - ``CNT_NAK_RETIRED``
     - Received Naks for a retired sequence
   * - 8
     - 0x120
     - ``CNT_ACK_BAD``
     - Received acks and Naks ignored
   * - 9
     - 0x124
     - ``CNT_RETRAIN_TX``
     - Retrain requests from the Nak run
   * - 10
     - 0x128
     - ``CNT_TX_FLUSH_FLITS``
     - Unacked flits discarded when the link state enters Reset
   * - 11
     - 0x12C
     - ``CNT_RX_FLIT_GOOD``
     - CRC-good flits received
   * - 12
     - 0x130
     - ``CNT_RX_FLIT_ACCEPT``
     - Flits accepted and delivered
   * - 13
     - 0x134
     - ``CNT_RX_CRC_BAD``
     - CRC-bad flits
   * - 14
     - 0x138
     - ``CNT_RX_DUPLICATE``
     - Duplicate flits discarded
   * - 15
     - 0x13C
     - ``CNT_RX_GBN_FILL``
     - Flits discarded as go-back-N fill
   * - 16
     - 0x140
     - ``CNT_RX_SEQ_GAP``
     - Sequence gaps without a Nak pending
   * - 17
     - 0x144
     - ``CNT_RX_OUT_OF_WINDOW``
     - Out-of-window payload flits
   * - 18
     - 0x148
     - ``CNT_RX_NOP_SEQ_BAD``
     - NOP flits with a bad SEQ
   * - 19
     - 0x14C
     - ``CNT_RX_KIND_RSVD``
     - Flits of a reserved kind
   * - 20
     - 0x150
     - ``CNT_RX_NAK_SCHED``
     - Naks scheduled (episodes opened)
   * - 21
     - 0x154
     - ``CNT_RX_NAK_RETRY``
     - Naks requested again by the Nak retry timer
   * - 22
     - 0x158
     - ``CNT_RX_PARTIAL_DROP``
     - Half-received flits discarded
   * - 23
     - 0x15C
     - ``CNT_RETRAIN_RX``
     - Retrain requests from the Nak retry run
   * - 24
     - 0x160
     - ``CNT_DLLP_TX_IN``
     - DLLPs accepted on ``fdi_lp_dllp``
   * - 25
     - 0x164
     - ``CNT_DLLP_TX_SENT``
     - Flits that took a DLLP or Optimized_Update_FC
   * - 26
     - 0x168
     - ``CNT_DLLP_TX_REPLACED``
     - Waiting slot values replaced
   * - 27
     - 0x16C
     - ``CNT_DLLP_TX_DROP_NOREPLACE``
     - Transmit DLLPs dropped, replacement not allowed
   * - 28
     - 0x170
     - ``CNT_DLLP_TX_UNCLASSIFIED``
     - Transmit DLLPs unclassified
   * - 29
     - 0x174
     - ``CNT_DLLP_TX_ZERO``
     - All-zero transmit DLLPs
   * - 30
     - 0x178
     - ``CNT_DLLP_TX_OFC_BIT31``
     - Transmit Optimized_Update_FCs with bit 31 set
   * - 31
     - 0x17C
     - ``CNT_DLLP_TX_OFC_CHANGE``
     - Transmit DLLPs with a changing ``fdi_lp_dllp_ofc``
   * - 32
     - 0x180
     - ``CNT_NIO_REQ``
     - Rises of ``fdi_pl_nio_req``
   * - 33
     - 0x184
     - ``CNT_DLLP_RX_FWD``
     - DLLPs and Optimized_Update_FCs forwarded on ``fdi_pl_dllp``
   * - 34
     - 0x188
     - ``CNT_DLLP_RX_REPLACED``
     - Waiting hold values replaced
   * - 35
     - 0x18C
     - ``CNT_DLLP_RX_DROP_NOREPLACE``
     - Received DLLPs dropped, replacement not allowed
   * - 36
     - 0x190
     - ``CNT_DLLP_RX_UNCLASSIFIED``
     - Received DLLPs unclassified
   * - 37
     - 0x194
     - ``CNT_DLP_FLAG_ZERO``
     - DLP flag over an all-zero DLP
   * - 38
     - 0x198
     - ``CNT_LO_DLP_MARKER``
     - Flit_Markers in the DLP in latency-optimized mode
   * - 39
     - 0x19C
     - ``CNT_MARKER_RX``
     - Flit_Markers delivered with accepted flits
   * - 40
     - 0x1A0
     - ``CNT_FDI_FLIT_IN``
     - Flits accepted on FDI
   * - 41
     - 0x1A4
     - ``CNT_FDI_MARKER``
     - Flit_Marker flits accepted on FDI
   * - 42
     - 0x1A8
     - ``CNT_FDI_MARKER_FLAG_BAD``
     - Standard-mode marker flags with DLP bit 31 clear
   * - 43
     - 0x1AC
     - ``CNT_FDI_WRONG_MODE``
     - Marker flags in latency-optimized mode
   * - 44
     - 0x1B0
     - ``CNT_FDI_FLUSH_FLITS``
     - Flits in the ingress buffer discarded when the link state enters
       Reset, a partial flit included
   * - 45
     - 0x1B4
     - ``CNT_RDI_FLIT_OUT``
     - Flits whose beat 1 left on RDI

A counter, a status bit and the log show an event to any read whose setup
phase comes 16 or more cycles after the port transfer that caused it.

Classification rows
~~~~~~~~~~~~~~~~~~~

``PTM_DCLS(n)`` is at 0x200 + 4n. Rows 0 to 15 classify DLLPs and rows 16 to
31 classify Optimized_Update_FCs, on transmit and receive alike.

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - Bits
     - Field
     - Meaning
   * - 7:0
     - match
     - Value compared with DLLP byte 0.
   * - 15:8
     - mask
     - 1 compares the bit, 0 ignores it.
   * - 19:16
     - slot
     - Slot (transmit) and hold (receive), 0 to 15.
   * - 24
     - replace
     - A newer value replaces one still waiting in the slot.
   * - 31
     - valid
     - The row takes part in classification.

Other bits read 0. All rows reset to 0, so the table starts with every row
invalid and every DLLP unclassified. A row write applies from the next
classification. For example, writing 0x8101_F062 to ``PTM_DCLS(5)`` makes
row 5 send every DLLP whose byte 0 has bits 7:4 = 0x6 to slot 1, with
replacement allowed. A row with mask 0 hits every DLLP of its kind.


Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in one cycle
     - Outcome
   * - A DLLP accepted into a slot and a pick of the same slot at the accept
       edge
     - The pick takes the old value. The accept treats the slot as empty,
       writes the new value and joins the tail of the order queue. It is not
       counted as a replacement.
   * - A received DLLP for a hold and the start of that hold on
       ``fdi_pl_dllp``
     - The same rule. The hold being sent keeps its old value.
   * - An APB write to a ``PTM_DCLS`` row whose access phase is the cycle
       in which a DLLP is classified
     - The classification uses the old row. It sees the new row from the
       next cycle.
   * - A received ack that retires flits and a replay timer expiry
     - The retirement wins. The timer restarts and no replay starts.
   * - A replay timer expiry while a replay is in progress
     - Ignored. The timer restarts.
   * - A Nak asking for a replay while a replay is in progress
     - The current flit completes, then the replay restarts from the Nak's
       sequence + 1.
   * - A received ack that retires flits a replay in progress has yet to
       send
     - The order is free. The replay may send them or skip them, and the
       receiver discards them as duplicates.
   * - An ack owed and a Nak requested at the next flit
     - The flit carries the Nak, which also acknowledges up to ACK_SEQ.
   * - An ack becoming owed and a flit carrying ACK_SEQ being started
     - The ack stays owed.
   * - A Nak episode closing while its requested Nak waits
     - A flit whose start edge is the edge at which the episode closes
       still carries the Nak. A request not carried by then is withdrawn.
       Either is harmless because its ACK_SEQ is current.
   * - A replay pending, a complete new flit and a NOP flit due
     - Replay first, then the new flit, then the NOP flit.
   * - Retrain requests from the Nak run and the Nak retry run
     - One Retrain request. Both counters count, ``ERR_RETRAIN`` is set once
       and a log entry takes the Nak run's fields with rx_run clear.
   * - A Retrain request and the link leaving Active
     - The request to the physical layer is dropped. It is still counted in
       ``CNT_RETRAIN_TX`` or ``CNT_RETRAIN_RX`` and raises ``ERR_RETRAIN``.
   * - Reset or LinkError from the physical layer, or link enable cleared,
       during Retrain, a replay or a half-sent flit
     - The link state enters Reset and everything is flushed.
   * - A mode write while the link is up
     - Takes effect at the next Reset to Active transition.
   * - A timer or threshold write while the timer runs
     - The new value applies from the next cycle.
   * - A counter clear and an increment of that counter
     - The counter reads the increment afterwards.
   * - A write of 1 to an ``ERR_STATUS`` bit and that class firing
     - The bit stays set.
   * - A write to ``ERR_LOG`` and an error
     - The new error is logged.
   * - Several error classes firing
     - Every status bit is set and the lowest class is logged.
   * - An APB read and an event counted in the same cycle
     - The read returns the value of its setup-phase cycle.


Performance
-----------

The block must meet these figures in the looped testbench (two adapters joined
by the channel model, one in each direction, the same ``DLLP_W``, the link
Active, rdi_pl_trdy high unless said otherwise):

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Figure
     - Requirement
   * - Throughput, error-free random traffic, a DLLP offered every flit
     - At least 0.98 flits per two cycles delivered each way.
   * - Goodput at a flit error rate of 1e-3 and a 100-cycle ack round trip
       (50 cycles each way)
     - At least 85 % of the error-free figure, 0.833 flits per two cycles,
       with nothing lost, duplicated or reordered.
   * - Latency FDI to RDI, no replay
     - At most 6 cycles per beat from the clock edge that accepts the beat on
       FDI to the clock edge after which it is first driven on
       ``rdi_lp_data``, with back-to-back beats and after an idle period.
   * - Latency RDI to FDI, no replay
     - At most 6 cycles per beat from the clock edge that samples it on
       ``rdi_pl_data`` to the clock edge after which it is driven on
       ``fdi_pl_data``, with the two beats of a flit in consecutive cycles.
       Both beats of a flit then see the same latency.
   * - Update_FC
     - Carried by one of the next two flits, under the rule in `DLP
       insertion and the commit point`_.
   * - DLLPs at full rate
     - A DLLP every flit at ``DLLP_W`` 16 and 32 with no drop on either side.


Two-stack arbiter
-----------------

The stack arbiter, ``ptm_stack_arb``, lets two protocol stacks (stack 0 and
stack 1) share one adapter. It sits on FDI. Each stack sees an FDI with the
same signals and rules as the adapter's own, and the arbiter drives the
adapter's FDI as a single protocol layer would. It interleaves the stacks'
flits a whole flit at a time under a weighted round robin, marks each flit
with its stack, merges the two DLLP streams onto the adapter's
``fdi_lp_dllp``, and on receive hands every flit and DLLP to the stack it
belongs to. Each stack has its own virtual link state, which the two ends
agree on through message flits that travel in the adapter's reliable flit
stream. One stack can therefore be reset or disabled while the other runs
on. Both ends of a link have an arbiter. The adapter is not changed.

Clock, reset and parameters
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The arbiter runs on the adapter's clock, ``clk``, and shares the adapter's
synchronous active-low reset, ``rst_n``. The integration must reset the
arbiter and its adapter together. The reset of one end then takes the link,
and with it both stacks at both ends, to Reset, exactly as an adapter reset
does on its own. No other reset exists, and the arbiter never has to rejoin
an adapter that holds part of one of its flits.

While ``rst_n`` is low, ``s0_pl_trdy``, ``s1_pl_trdy`` and ``pready`` are
low in the same cycle, and beats on ``s0_lp_dllp``, ``s1_lp_dllp``,
``ad_pl_data`` and ``ad_pl_dllp`` are ignored. From the first clock edge that
samples ``rst_n`` low, ``ad_lp_valid``, ``ad_lp_dllp_valid``,
``sN_pl_valid``, ``sN_pl_dllp_valid``, ``sN_pl_nio_req`` and ``irq`` are low
and ``sN_pl_state_sts`` shows Reset. The first cycle after ``rst_n`` rises is
an ordinary cycle, and an APB access whose access phase falls in it completes
normally.

The parameter ``DLLP_W`` (16, the default, or 32) must equal the adapter's.
Both the stack-side and the adapter-side DLLP ports use it, and a DLLP takes
32 / ``DLLP_W`` beats on each.

Ports
~~~~~

``sN`` stands for ``s0`` and ``s1``. The stack-side ports have the adapter's
FDI names without the ``fdi_`` prefix, and each behaves towards its stack as
the adapter's port of that name does, except where this part says otherwise.
The adapter-side ports connect to the adapter's FDI port of the same name
(``ad_lp_valid`` to ``fdi_lp_valid`` and so on). Registered and from-flops
outputs are as defined for the adapter.

.. list-table::
   :header-rows: 1
   :widths: 24 7 10 59

   * - Port
     - Dir
     - Width
     - Timing and meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - The adapter's clock and reset.
   * - ``sN_lp_valid``
     - in
     - 1
     - Sampled. Stack N offers a beat on ``sN_lp_data``.
   * - ``sN_lp_data``
     - in
     - 1024
     - Sampled. One beat of a transmit flit.
   * - ``sN_pl_trdy``
     - out
     - 1
     - From flops, low while ``rst_n`` is low. A beat transfers in every
       cycle with ``sN_lp_valid`` and ``sN_pl_trdy`` high. High only while
       ``sN_pl_state_sts`` shows Active.
   * - ``sN_lp_dllp_valid``, ``sN_lp_dllp``, ``sN_lp_dllp_ofc``
     - in
     - 1, ``DLLP_W``, 1
     - Sampled. A beat of a DLLP or Optimized_Update_FC from stack N, byte 0
       first, no backpressure.
   * - ``sN_pl_nio_req``
     - out
     - 1
     - Registered. High in a cycle after one in which ``ad_pl_nio_req``
       was high and stack N's virtual state was Active.
   * - ``sN_pl_valid``, ``sN_pl_data``
     - out
     - 1, 1024
     - Registered. A delivered beat for stack N. No backpressure.
   * - ``sN_pl_dllp_valid``, ``sN_pl_dllp``, ``sN_pl_dllp_ofc``
     - out
     - 1, ``DLLP_W``, 1
     - Registered. A beat of a received DLLP for stack N.
   * - ``sN_pl_state_sts``
     - out
     - 2
     - From flops. Reset while stack N's virtual state is Reset, else the
       adapter's state as ``ad_pl_state_sts`` showed it one cycle earlier.
   * - ``ad_lp_valid``, ``ad_lp_data``
     - out
     - 1, 1024
     - Registered (the output register). A beat to the adapter.
   * - ``ad_pl_trdy``
     - in
     - 1
     - Sampled. A beat transfers in every cycle with ``ad_lp_valid`` and
       ``ad_pl_trdy`` high.
   * - ``ad_lp_dllp_valid``, ``ad_lp_dllp``, ``ad_lp_dllp_ofc``
     - out
     - 1, ``DLLP_W``, 1
     - Registered. A beat of a merged DLLP to the adapter.
   * - ``ad_pl_nio_req``
     - in
     - 1
     - Sampled. The adapter's NIO request.
   * - ``ad_pl_valid``, ``ad_pl_data``
     - in
     - 1, 1024
     - Sampled. A beat delivered by the adapter.
   * - ``ad_pl_dllp_valid``, ``ad_pl_dllp``, ``ad_pl_dllp_ofc``
     - in
     - 1, ``DLLP_W``, 1
     - Sampled. A beat of a DLLP forwarded by the adapter.
   * - ``ad_pl_state_sts``
     - in
     - 2
     - Sampled every cycle. The adapter's FDI state (``ptm_link_e``).
   * - ``psel`` ... ``pslverr``
     - 
     - 
     - APB, as on the adapter.
   * - ``irq``
     - out
     - 1
     - From flops. OR of ``ERR_STATUS & IRQ_EN``.

Stack bits and message flits
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On the link, bits 7 and 6 of flit byte 0 belong to the arbiter. Bit 7 carries
the stack number and bit 6 marks a message flit. The arbiter writes both on
transmit, whatever the stack put there, and delivers every flit with both
clear. A stack behind an arbiter keeps bit 5 of byte 0 and byte 1 for its
own use. Every other byte passes through the arbiter unchanged in both
directions.

A beat 0 from stack N with bit 7 or bit 6 of byte 0 set is still sent, with
the bits overwritten, and is counted in ``CNT_FLIT_BITS`` with class
``ERR_FLIT_BITS``.

A message flit is a whole flit made by the arbiter: byte 0 has bit 6 set and
bit 7 the stack, byte 4 holds the code, and every other byte is zero. The
codes are 0x01 for ACTIVE(N) and 0x02 for RESET(N). Message flits are never
delivered to a stack.

Transmit flits
~~~~~~~~~~~~~~

**Ingress.** Stack N's beats are counted beat 0, beat 1 from the first beat
after its ``sN_pl_state_sts`` enters Active from Reset. Retrain keeps a
partial flit and the count. ``sN_pl_trdy`` follows the room in a buffer of
two flits, and a stack that offers a beat in every cycle sees it high in
every cycle while the arbiter sends a flit every two cycles.

**Output register and start edges.** ``ad_lp_valid`` and ``ad_lp_data`` come
from the output register. Once ``ad_lp_valid`` is high it stays high with the
beat unchanged until the beat transfers, or until the adapter's state enters
Reset or LinkError (see below). A flit starts at a clock edge at which its
beat 0 is loaded into the output register. A clock edge is a start edge when
``ad_pl_state_sts`` showed Active in the cycle before it and the output
register is then free for a new flit, that is, ``ad_lp_valid`` was low or
the register held a beat 1 that transferred at that edge. Beat 1 of a flit is
loaded at the edge at which its beat 0 transfers, so with ``ad_pl_trdy`` held
high a new flit can start every two cycles with no gap between flits of
different stacks.

**Complete flits.** Stack N has a complete flit at an edge e when beat 0 of
its oldest unsent flit was accepted on ``sN_lp_data`` at an edge before e,
and beat 1 at an edge before e or at e itself.

**Choice at a start edge.** At every start edge the arbiter starts, in this
order of priority:

1. a message flit that is owed, stack 0's before stack 1's;
2. a data flit chosen by the weighted round robin below;
3. nothing.

**Weighted round robin.** The arbiter keeps the turn (a stack), the turn's
limit (that stack's ``WEIGHT`` field, read when the turn began) and the
number of flits started in the turn. At a start edge at which no message
starts, with H the stack that holds the turn and O the other:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Condition
     - Action
   * - H has a complete flit and fewer than the limit have started in the
       turn
     - Start H's flit. The count goes up by one.
   * - otherwise, O has a complete flit
     - A turn for O begins with O's current weight as the limit. Start O's
       flit with a count of one.
   * - otherwise, H has a complete flit
     - A new turn for H begins with H's current weight. Start H's flit with
       a count of one.
   * - neither has a complete flit
     - Start nothing. The turn ends, so the next data flit begins a new
       turn, for O if O then has a complete flit.

After reset the turn belongs to stack 1 and has ended, so the first data flit
goes to stack 0 if stack 0 has a complete flit. A message flit does not
change the turn or the count. A weight written during traffic takes effect at
the next turn.

From this rule, a complete flit of stack N waits while at most the other
stack's limit of flits (at most 15) of the other stack start, plus any
message flits. With both stacks saturated and weights w0 and w1, stack 0
gets w0 flits of every w0 + w1.

**Latency.** With no contention and ``ad_pl_trdy`` high, a beat 0 accepted at
edge e from a stack whose beat 1 is accepted at e + 1 starts at e + 1 and is
on ``ad_lp_data`` in the following cycle, and its beat 1 follows in the next
cycle. Each beat therefore takes one cycle through the arbiter, against the
target of two.

Transmit DLLPs
~~~~~~~~~~~~~~

**Deserializer.** Stack N's DLLP beats are collected as the adapter collects
``fdi_lp_dllp``: 32 / ``DLLP_W`` beats, byte 0 first, any gap allowed and the
partial DLLP kept. Beats are taken while ``sN_pl_state_sts`` shows Active or
Retrain, counted from the stack's entry into Active, and a partial DLLP is
dropped when the stack leaves Active for Reset or the adapter's state enters
Reset or LinkError. A DLLP is accepted at the edge after the one that samples
its last beat, and counted in ``CNT_DLLP_IN`` whatever happens to it next. A
DLLP whose accept edge comes after the stack has left Active, so that
``sN_pl_state_sts`` shows neither Active nor Retrain in the cycle before that
edge, is dropped instead and counted in ``CNT_DLLP_FLUSH`` alone. A DLLP
accepted at the very edge at which the stack leaves Active enters the queue
and is flushed with it, so it is counted in both.
In the cycle between, it is checked in this order:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Check
     - Action
   * - ``sN_lp_dllp_ofc`` not the same on every beat
     - Drop, ``CNT_DLLP_OFC_CHANGE``, class ``ERR_DLLP_OFC_CHANGE``.
   * - all 32 bits zero, or an Optimized_Update_FC with bit 31 set
     - Drop, ``CNT_DLLP_MALFORMED``, class ``ERR_DLLP_MALFORMED``.
   * - no map row takes it (see the map table)
     - Drop, ``CNT_DLLP_UNMAPPED``, class ``ERR_DLLP_UNMAPPED``.
   * - otherwise
     - Byte 0 is rewritten by the row, and the DLLP enters stack N's queue.

**Queue.** Each stack has a queue of four DLLPs, each held with its
Optimized_Update_FC flag and replace flag. At the accept edge, if the row
that took the DLLP has its replace flag set, and the newest entry of the
stack's queue has the same rewritten byte 0 and the same kind and is still in
the queue after that edge, the new DLLP overwrites that entry in place
(``CNT_DLLP_REPLACED``). Otherwise it joins the tail. A DLLP accepted at the
edge at which its stack leaves Active may replace the newest entry in this
way before the queue is flushed. A DLLP that finds the queue full after its
accept edge is dropped (``CNT_DLLP_FULL``, class ``ERR_DLLP_FULL``). Only
the newest entry is ever replaced, because the adapter may hold an Update_FC
and the Optimized_Update_FC of one type in one slot, and replacing an older
entry would send the newer value ahead of a later DLLP for that slot.

**Merge and serializer.** The serializer sends one DLLP at a time on
``ad_lp_dllp`` in 32 / ``DLLP_W`` consecutive cycles, byte 0 first, with
``ad_lp_dllp_ofc`` on every beat of an Optimized_Update_FC. It takes the
head of a queue at the edge at which it loads the first beat. It can load at
an edge when it is idle or its last beat leaves in the cycle before, so
DLLPs follow each other with no gap. When both queues hold DLLPs it takes
them in turn, starting with the stack whose DLLP it did not take last
(stack 0 after ``rst_n``, and a link Reset keeps the turn). A stack's queue
is not taken from once the stack has left Active. At the edge at which a
stack leaves Active the serializer may still take its head, which is then
sent and not counted as flushed. A DLLP accepted at an edge can be taken at
the next edge at the earliest. Each DLLP taken is counted in
``CNT_DLLP_TX``.

With the serializer idle, a DLLP whose last beat is sampled at edge e is on
``ad_lp_dllp`` from the cycle after edge e + 2, so a DLLP takes two cycles
plus its own beats through the arbiter. The merge runs at the adapter's full
``fdi_lp_dllp`` rate, so two stacks that together offer at most one DLLP
every 32 / ``DLLP_W`` cycles never fill a queue.

The adapter then classifies, replaces and inserts the merged DLLPs as it
always does. Its rule that an accepted Update_FC is on the wire within two
flits applies at its own ports. At a stack's port the two to three cycles
that the arbiter adds must be added.

Receive
~~~~~~~

**Flits.** The adapter delivers a flit as two beats in consecutive cycles.
The arbiter reads byte 0 of beat 0 and passes both beats to the stack it
names, two cycles after each is on ``ad_pl_data``, with bits 7 and 6 of
byte 0 cleared. It delivers a beat 0 only once beat 1 has arrived, so a
stack never sees a lone beat 0. A beat 0 whose beat 1 does not follow in the
next cycle is discarded and counted in ``CNT_RX_PARTIAL`` with class
``ERR_RX_PARTIAL``. Because the arbiter shares the adapter's reset, this
happens only if the adapter breaks its own rule.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Flit from the adapter
     - Action
   * - bit 6 clear, stack N's virtual state Active
     - Deliver to stack N, ``CNT_FLIT_RX``.
   * - bit 6 clear, stack N's virtual state Reset
     - Drop, ``CNT_FLIT_RX_DROP``, class ``ERR_RX_DROP``.
   * - bit 6 set, code ACTIVE or RESET
     - Taken by the arbiter (``CNT_MSG_RX``), see virtual link states.
   * - bit 6 set, other code
     - Drop, ``CNT_MSG_BAD``, class ``ERR_MSG_BAD``.

The virtual state that decides is the one in the cycle after beat 0 is on
``ad_pl_data`` (as ``sN_pl_state_sts`` shows it, Reset or not). A message
takes effect before the next flit is routed. A stack that sees Retrain still
takes the flits that the adapter delivers then.

**DLLPs.** DLLP beats on ``ad_pl_dllp`` are collected as on transmit. In the
cycle after the last beat the DLLP is looked up in the map table and byte 0
is restored. The outcome:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Action
   * - no map row takes it
     - Drop, ``CNT_RX_UNMAPPED``, class ``ERR_RX_UNMAPPED``.
   * - the row's stack is in virtual state Reset
     - Drop, ``CNT_RX_DLLP_DROP``, class ``ERR_RX_DROP``.
   * - restored value all zero, or an Optimized_Update_FC with bit 31 set
     - Drop, ``CNT_RX_DLLP_MALFORMED``, class ``ERR_RX_DLLP_MALFORMED``.
   * - otherwise
     - Sent on the stack's ``sN_pl_dllp`` from the next cycle, in
       32 / ``DLLP_W`` consecutive cycles, ``CNT_RX_DLLP_FWD``.

A forwarded DLLP's first beat is on ``sN_pl_dllp`` one cycle after the cycle
of the lookup, that is, 32 / ``DLLP_W`` + 1 cycles after its first beat was
on ``ad_pl_dllp``. The adapter forwards at most one DLLP every
32 / ``DLLP_W`` cycles and each goes to one stack, so no queue is needed.
When the adapter's state enters Reset or LinkError, partial DLLPs are dropped
and DLLPs being sent to a stack are cut off, as the adapter does.

**NIO requests.** ``ad_pl_nio_req`` is passed to every stack whose virtual
state is Active. An NIO flit from either stack answers it.

Virtual link states
~~~~~~~~~~~~~~~~~~~

Each stack has its own virtual link state at each end of the link, and the
two ends agree on it through two message flits, ACTIVE(N) and RESET(N). A
message is a whole flit made by the arbiter (byte 0 bit 6 set, bit 7 the
stack, the code in byte 4, zeros elsewhere). It carries no session number.
A message is sent when its beat 0 is granted into the arbiter's output
register, which fixes its place in the adapter's stream, and it is received
when its beat 1 arrives from the adapter. Messages are granted only while
the adapter is Active, and they are received while it is Active or in
Retrain. A message whose beat 1 arrives while ``ad_pl_state_sts`` shows Reset
or LinkError is still counted in ``CNT_MSG_RX``, and the adapter's state
overrides its effect.

Each end keeps three flags per stack. ``STATUS`` shows sent and got.

.. list-table::
   :header-rows: 1

   * - Flag
     - Meaning
   * - sent
     - Our ACTIVE(N) of this session has been granted and still stands at
       the far end.
   * - got
     - The far end's ACTIVE(N) has been received and still stands here.
   * - RESET owed
     - Our ACTIVE(N) has been withdrawn and the RESET(N) that tells the far
       end has not been granted yet.

The stack is Active while sent and got are both set, and Reset otherwise. An
ACTIVE(N) is owed while the stack is enabled and sent is clear. When both
messages are owed, the RESET(N) is granted first. In one clock cycle the
arbiter applies a grant first, then a received message, then the enable, and
last the adapter's state as ``ad_pl_state_sts`` shows it in that cycle, which
overrides the rest. A message received at edge W + 1 or later sees an enable
written at edge W, and an ACTIVE(N) that the write makes owed is granted at a
start edge W + 2 or later.

.. list-table::
   :header-rows: 1

   * - State or condition
     - Event
     - Action
     - Message sent
     - Counter
   * - RESET owed
     - message grant
     - Clear RESET owed.
     - RESET(N)
     - ``CNT_MSG_TX``
   * - Enabled, sent clear, no RESET owed
     - message grant
     - Set sent. The stack goes Active if got is set.
     - ACTIVE(N)
     - ``CNT_MSG_TX``
   * - Enabled, sent clear, ACTIVE(N) not yet granted
     - enable cleared
     - The ACTIVE(N) is no longer owed.
     - none
     - none
   * - Active
     - enable cleared
     - Clear sent and got, set RESET owed, flush the stack.
     - RESET(N)
     - ``CNT_FLIT_FLUSH``, ``CNT_DLLP_FLUSH``
   * - Sent set, got clear (waiting)
     - enable cleared
     - None. Our ACTIVE(N) stands.
     - none
     - none
   * - Sent set, got clear, RESET owed clear
     - enable set again
     - None. The stack waits for the far ACTIVE(N) as before.
     - none
     - none
   * - RESET owed
     - enable set again
     - The RESET(N) stays owed, and an ACTIVE(N) is owed after it.
     - RESET(N), then ACTIVE(N)
     - none
   * - Got clear, enabled
     - ACTIVE(N) received
     - Set got. The stack goes Active if sent is set.
     - none
     - ``CNT_MSG_RX``
   * - Got clear, sent set, enable clear
     - ACTIVE(N) received
     - Clear sent, set RESET owed. The stack stays Reset.
     - RESET(N)
     - ``CNT_MSG_RX``
   * - Got clear, sent clear, enable clear
     - ACTIVE(N) received
     - Set got. It is kept until the session ends or the adapter enters
       Reset.
     - none
     - ``CNT_MSG_RX``
   * - Got set
     - ACTIVE(N) received
     - Dropped, no change.
     - none
     - ``CNT_MSG_RX``, ``CNT_MSG_BAD``, ``ERR_MSG_BAD``
   * - Active
     - RESET(N) received
     - Clear sent and got, flush the stack. An ACTIVE(N) is owed again if
       the stack is enabled.
     - ACTIVE(N) if enabled
     - ``CNT_MSG_RX``
   * - Got clear
     - RESET(N) received
     - Ignored. It crossed our own RESET(N).
     - none
     - ``CNT_MSG_RX``
   * - Got set, sent clear
     - RESET(N) received
     - Dropped, no change.
     - none
     - ``CNT_MSG_RX``, ``CNT_MSG_BAD``, ``ERR_MSG_BAD``
   * - Any
     - message with an unknown code received
     - Dropped, no change.
     - none
     - ``CNT_MSG_BAD``, ``ERR_MSG_BAD``
   * - Any
     - adapter enters Reset or LinkError
     - Clear sent, got and RESET owed, flush the stack. An ACTIVE(N) is owed
       at the next Active if the stack is enabled.
     - none
     - ``CNT_FLIT_FLUSH``, ``CNT_DLLP_FLUSH``
   * - Any
     - adapter enters Retrain
     - No change. Grants wait for Active, and received messages still act.
     - none
     - none
   * - Active
     - data flit received
     - Delivered to the stack, also during Retrain.
     - none
     - ``CNT_FLIT_RX``
   * - Not Active
     - data flit received
     - Dropped.
     - none
     - ``CNT_FLIT_RX_DROP``, ``ERR_RX_DROP``

For example, suppose both ends are Active and stack 1 is disabled at end A.
End A flushes stack 1 and owes RESET(1). End B receives it after the flits
that A had already sent, goes Reset, flushes its own stack 1 and sends
ACTIVE(1) again, which A keeps with got set. When stack 1 is enabled at A
again, A sends ACTIVE(1), and both ends are Active once B receives it.

The plan left five rules open, and we settled each with the Murphi model of
the handshake. The hardest was the disable of an end that has sent its
ACTIVE but not yet received the far one. A RESET sent at that moment can
cross a far ACTIVE that the far end has already paired with ours, and the far
end then answers our RESET with a second ACTIVE. The first ACTIVE belongs to
the ended session and the second to the next, and because the message
carries no session number we cannot tell them apart. Taking the first one
leads to an old-session flit being accepted, and counting the second as a
duplicate loses the handshake. So the waiting end leaves its ACTIVE standing
and ends the session only when the far ACTIVE arrives, which needs no new
message field. A RESET that finds got clear can then only have crossed our
own RESET, so it is ignored and not counted. A RESET is owed from the moment
our ACTIVE is withdrawn, it is granted ahead of a new ACTIVE, and a
re-enable does not withdraw it, because otherwise the far end would receive
our new ACTIVE while it still holds the old one. An ACTIVE that has not been
granted is simply withdrawn by a disable, since the far end never saw it. A
second ACTIVE while got is set, and a RESET while got is set and sent is
clear, never come from a correct far end, so they are counted as bad
messages and change nothing.

So a stack reset or disabled at one end takes the same stack to Reset at the
far end within one flit round trip, and the other stack never sees a change.

What stack N sees follows from its virtual state:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Virtual state
     - At stack N's ports
   * - Reset
     - ``sN_pl_state_sts`` shows Reset, ``sN_pl_trdy`` is low, DLLP beats
       are ignored, nothing is delivered.
   * - Active
     - ``sN_pl_state_sts`` shows the adapter's state, so a Retrain shows
       through. When the adapter's state enters Reset or LinkError the
       virtual state goes to Reset at the same edge at which
       ``sN_pl_state_sts`` would show it, so the stack sees Reset.
       ``sN_pl_trdy`` may be high only while the adapter is Active.

**Leaving Active.** When stack N's virtual state leaves Active, every flit of
N that has not started is flushed and counted in ``CNT_FLIT_FLUSH``, a
partial flit too, and so are the DLLPs in N's queue and a partial DLLP
(``CNT_DLLP_FLUSH``). A flit of N that has started completes, and a DLLP that
the serializer has begun is sent whole. A delivery to N that has begun
completes, and a forwarded DLLP that has begun is sent whole. The last data
flit of N to start is one that started no later than the edge at which
``sN_pl_state_sts`` leaves Active.

**Adapter Reset.** When ``ad_pl_state_sts`` shows Reset or LinkError, both
virtual states go to Reset and remembered messages are forgotten. Both
ingress buffers, DLLP queues and deserializers are flushed with counts, and
the output register and the DLLP serializer drop what they hold, because the
adapter drops its own partial flit and DLLP. A data flit dropped from the
output register is counted in its stack's ``CNT_FLIT_FLUSH``, and a message
flit dropped there is sent again if it is still owed at the next Active. Beat and byte
framing on every port restart at the next Active. ``ad_lp_valid`` and
``ad_lp_dllp_valid`` are low from the cycle after the first cycle in which
``ad_pl_state_sts`` shows Reset or LinkError.

**Adapter Retrain.** Everything is kept. The output register holds its beat,
DLLPs go on being merged and forwarded, and flits start again at the first
start edge after Active returns.

**Ordering of DLLPs and messages.** The adapter picks a DLLP into whichever
flit leaves next, so a DLLP is not ordered with the message flits that
change its stack's state. A DLLP that a stack sends just after its session
begins can reach the far arbiter before the far end has taken the ACTIVE(N)
that opened the session, and is then dropped as one for a stack in Reset. A
DLLP sent just before a session ends can reach the far stack in the next
session. The protocol layer's periodic Update_FC refresh covers both.

Map table
~~~~~~~~~

DLLPs carry no stack field, and two stacks that both send Update_FC for VC 0
would share one adapter slot, where one would replace the other. The map
table rewrites byte 0 of each stack's DLLPs into codes of their own. It has
8 rows, each with a valid bit, a stack, a kind (DLLP, or Optimized_Update_FC
as flagged by ``ofc``), a replace flag, and a match, a mask and an XOR value
on byte 0.

* Transmit: among the valid rows of the DLLP's stack and kind, a row takes
  the DLLP when (byte 0 AND mask) equals (match AND mask). The lowest such
  row wins and byte 0 leaves as byte 0 XOR the row's XOR value.
* Receive: among the valid rows of the DLLP's kind, a row takes it when
  ((byte 0 XOR value) AND mask) equals (match AND mask). The lowest such
  row names the stack, and byte 0 is restored as byte 0 XOR value.

Bytes 1 to 3 are never changed. For example, rows that XOR stack 1's
Update_FC codes with 0x04 send stack 1's VC 0 as VC 4, and an adapter
classification row for VC 4 gives it its own slot, while stack 0's rows use
an XOR value of 0.

Software must program the tables so that every rewritten value maps back to
its own row at the far end, with the same tables at both ends. If a
rewritten value is taken at the far end by a row of the other stack or of
no stack, the DLLP reaches the wrong stack with a wrong byte 0, or is
dropped as unmapped. The arbiter does not check the tables against each
other.

A map row can be written only while every stack that it names, before and
after the write, is in virtual state Reset at this end (a row whose valid bit
is clear names no stack). Any other write to a map row is refused:
``pslverr`` is high in its access phase, the row keeps its value, and class
``ERR_MAP_REFUSED`` is raised. The state that decides is the one in the
access-phase cycle. A DLLP is therefore never rewritten under one row and
restored under another within a session.

Registers
~~~~~~~~~

The APB slave follows the adapter's conventions: 12-bit byte address,
``pready`` equal to ``rst_n``, write strobes, ``pslverr`` for an address
outside the map or not word-aligned (a read returns 0, a write changes
nothing) and for a refused map write, W1C error status, and 32-bit
saturating counters that any write clears. Software sees the map through
``sw/ptm_arb_regs.h``.

.. list-table::
   :header-rows: 1
   :widths: 16 20 16 48

   * - Address
     - Register
     - Access
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x50544D41.
   * - 0x004
     - ``CTRL``
     - RW
     - Bit 0 enables stack 0, bit 1 stack 1 (reset 0).
   * - 0x008
     - ``STATUS``
     - RO
     - Bits 1:0 the adapter's state as registered (the value that
       ``sN_pl_state_sts`` shows in Active). Bit 4 stack 0's and bit 5
       stack 1's virtual state is Active. Bit 8 and 9: stack 0 and 1 has
       sent ACTIVE(N) in this session. Bits 12 and 13: stack 0 and 1
       holds the far end's ACTIVE(N).
   * - 0x00C
     - ``IRQ_EN``
     - RW
     - Bit n enables error class n onto ``irq``, bits 18:0 (reset 0).
   * - 0x010
     - ``ERR_STATUS``
     - W1C
     - Bit n is set by error class n, bits 18:0 (reset 0).
   * - 0x014
     - ``WEIGHT``
     - RW
     - Bits 3:0 stack 0's weight, bits 11:8 stack 1's (reset 1 each). A
       weight of 0 is stored as 1.
   * - 0x040
     - ``CNT_RX_UNMAPPED``
     - RO, any write clears
     - Received DLLPs that no map row took.
   * - 0x044
     - ``CNT_RX_PARTIAL``
     - RO, any write clears
     - Beats 0 from the adapter whose beat 1 did not follow.
   * - 0x080 + 4n
     - ``MAP(n)``
     - RW, refused as above
     - Map row n, n = 0 to 7 (reset 0, row invalid). Bits 7:0 match,
       15:8 mask, 23:16 XOR value, 28 replace, 29 kind (1
       Optimized_Update_FC), 30 stack, 31 valid.
   * - 0x100 + 0x80 s + 4k
     - stack s counter k
     - RO, any write clears
     - Counter k of stack s, k = 0 to 18, from the table below.

Bits not listed read 0 and ignore writes.

.. list-table:: Per-stack counters
   :header-rows: 1
   :widths: 6 28 66

   * - k
     - Counter
     - Counts
   * - 0
     - ``CNT_FLIT_TX``
     - Data flits whose beat 1 transferred to the adapter.
   * - 1
     - ``CNT_FLIT_RX``
     - Flits delivered to the stack (at beat 1).
   * - 2
     - ``CNT_FLIT_FLUSH``
     - Flits flushed, partial flits included, and flits cut by the
       adapter's Reset after their beat 0 had transferred.
   * - 3
     - ``CNT_FLIT_RX_DROP``
     - Received data flits dropped because the stack was in Reset.
   * - 4
     - ``CNT_FLIT_BITS``
     - Beats 0 from the stack with byte 0 bit 7 or 6 set.
   * - 5
     - ``CNT_MSG_TX``
     - Message flits started.
   * - 6
     - ``CNT_MSG_RX``
     - ACTIVE and RESET messages received, whether the state expects them
       or not.
   * - 7
     - ``CNT_MSG_BAD``
     - Messages with an unknown code, or that the state does not expect.
   * - 8
     - ``CNT_DLLP_IN``
     - DLLPs accepted from the stack.
   * - 9
     - ``CNT_DLLP_TX``
     - DLLPs taken by the serializer.
   * - 10
     - ``CNT_DLLP_REPLACED``
     - DLLPs that overwrote the newest queue entry.
   * - 11
     - ``CNT_DLLP_MALFORMED``
     - All-zero DLLPs and Optimized_Update_FCs with bit 31 set.
   * - 12
     - ``CNT_DLLP_UNMAPPED``
     - DLLPs that no map row took.
   * - 13
     - ``CNT_DLLP_FULL``
     - DLLPs dropped on a full queue.
   * - 14
     - ``CNT_DLLP_OFC_CHANGE``
     - DLLPs whose ``ofc`` flag changed between beats.
   * - 15
     - ``CNT_DLLP_FLUSH``
     - Queued and partial DLLPs flushed.
   * - 16
     - ``CNT_RX_DLLP_FWD``
     - Received DLLPs forwarded to the stack.
   * - 17
     - ``CNT_RX_DLLP_DROP``
     - Received DLLPs dropped because the stack was in Reset.
   * - 18
     - ``CNT_RX_DLLP_MALFORMED``
     - Received DLLPs restored to all zero or to an Optimized_Update_FC
       with bit 31 set.

.. list-table:: Error classes
   :header-rows: 1
   :widths: 14 30 56

   * - Bit
     - Class
     - Raised by
   * - 0 + 8 s
     - ``ERR_DLLP_MALFORMED``
     - ``CNT_DLLP_MALFORMED`` of stack s
   * - 1 + 8 s
     - ``ERR_DLLP_UNMAPPED``
     - ``CNT_DLLP_UNMAPPED``
   * - 2 + 8 s
     - ``ERR_DLLP_FULL``
     - ``CNT_DLLP_FULL``
   * - 3 + 8 s
     - ``ERR_DLLP_OFC_CHANGE``
     - ``CNT_DLLP_OFC_CHANGE``
   * - 4 + 8 s
     - ``ERR_FLIT_BITS``
     - ``CNT_FLIT_BITS``
   * - 5 + 8 s
     - ``ERR_MSG_BAD``
     - ``CNT_MSG_BAD``
   * - 6 + 8 s
     - ``ERR_RX_DROP``
     - ``CNT_FLIT_RX_DROP`` or ``CNT_RX_DLLP_DROP``
   * - 7 + 8 s
     - ``ERR_RX_DLLP_MALFORMED``
     - ``CNT_RX_DLLP_MALFORMED``
   * - 16
     - ``ERR_RX_UNMAPPED``
     - ``CNT_RX_UNMAPPED``
   * - 17
     - ``ERR_RX_PARTIAL``
     - ``CNT_RX_PARTIAL``
   * - 18
     - ``ERR_MAP_REFUSED``
     - a refused map write

A counter and its error bit change together, within three edges of the
event, and the exact edge is not specified. Software reads counters once
traffic has stopped. ``irq`` follows ``ERR_STATUS & IRQ_EN`` one cycle
later.


PCIe-to-AXI bridge
------------------

The bridge, ``ptm_axi_bridge``, connects the transaction layer of a
PCIe/CXL.io protocol stack to an AXI4 fabric. It sits above the protocol
layer on that layer's TLP interface and needs neither the adapter nor the
arbiter. It works in both directions at once. Outbound, an AXI4 slave port
takes reads and writes from the die's masters and turns them into memory
read and write TLPs, and the completions that come back are returned on the
AXI R channel. Inbound, memory requests from the link are issued on an AXI4
master port and read data goes back as completions.

Its main job is PCIe transaction ordering. Posted writes are never blocked
by reads or completions, and reads and completions never pass an earlier
posted write, in either direction, including across AXI's independent read
and write channels. A completion with the Relaxed Ordering (RO) attribute
may pass posted writes. RO never lets a read pass anything.

Clock, reset and parameters
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The bridge has one clock, ``clk`` (2.78 ns), and one synchronous active-low
reset, ``rst_n``, shared with the transaction layer that it serves.
Flow-control credits are only set up again by a link reset, so the
integration resets the bridge only together with its transaction layer, and
the AXI fabric must be idle or reset with it. A reset ends every transaction
in flight without a response.

While ``rst_n`` is low the bridge accepts nothing. ``s_axi_awready``,
``s_axi_wready``, ``s_axi_arready``, ``m_axi_bready``, ``m_axi_rready`` and
``pready`` are low, beats on ``tl_rx`` are ignored, and from the first edge
that samples ``rst_n`` low every valid output (``s_axi_bvalid``,
``s_axi_rvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``,
``tl_tx_valid``), every credit return count, ``tl_rx_buffers_empty`` and
``irq`` are low. The first cycle after ``rst_n`` rises is an ordinary cycle:
a handshake on any port in it completes normally (a request then sees the
reset configuration, so an AXI request is refused because the bridge is
disabled), and an APB access whose access phase falls in it completes.

The datapath is 256 bits (8 DW) on all four streams. AXI addresses are 48
bits. ``AXI_ID_W`` (default 6, at most 8) sets the ID width of both AXI
ports. Every output is driven from a flop.

Ports
~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 7 10 53

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``s_axi_aw*``: ``id``, ``addr``, ``len``, ``size``, ``burst``,
       ``lock``, ``valid``, ``ready``
     - in/out
     - ``AXI_ID_W``, 48, 8, 3, 2, 1, 1, 1
     - AXI4 slave write address channel. Cache, protection, QoS, region and
       user signals are not present.
   * - ``s_axi_w*``: ``data``, ``strb``, ``last``, ``valid``, ``ready``
     - in/out
     - 256, 32, 1, 1, 1
     - AXI4 slave write data. No write interleaving (AXI4).
   * - ``s_axi_b*``: ``id``, ``resp``, ``valid``, ``ready``
     - out/in
     - ``AXI_ID_W``, 2, 1, 1
     - AXI4 slave write response.
   * - ``s_axi_ar*``: ``id``, ``addr``, ``len``, ``size``, ``burst``,
       ``lock``, ``valid``, ``ready``
     - in/out
     - as AW
     - AXI4 slave read address channel.
   * - ``s_axi_r*``: ``id``, ``data``, ``resp``, ``last``, ``valid``,
       ``ready``
     - out/in
     - ``AXI_ID_W``, 256, 2, 1, 1, 1
     - AXI4 slave read data.
   * - ``m_axi_aw*``: ``id``, ``addr``, ``len``, ``size``, ``burst``,
       ``lock``, ``cache``, ``prot``, ``valid``, ``ready``
     - out/in
     - ``AXI_ID_W``, 48, 8, 3, 2, 1, 4, 3, 1, 1
     - AXI4 master write address channel.
   * - ``m_axi_w*``: ``data``, ``strb``, ``last``, ``valid``, ``ready``
     - out/in
     - 256, 32, 1, 1, 1
     - AXI4 master write data.
   * - ``m_axi_b*``: ``id``, ``resp``, ``valid``, ``ready``
     - in/out
     - ``AXI_ID_W``, 2, 1, 1
     - AXI4 master write response. ``bid`` is not used.
   * - ``m_axi_ar*``, ``m_axi_r*``
     - 
     - as AW, as ``s_axi_r*``
     - AXI4 master read channels. ``rid`` is not used.
   * - ``tl_tx_valid``, ``tl_tx_ready``
     - out, in
     - 1, 1
     - A transmit beat transfers in every cycle with both high.
   * - ``tl_tx_sop``, ``tl_tx_eop``, ``tl_tx_hdr``, ``tl_tx_data``
     - out
     - 1, 1, 128, 256
     - Framing, header (valid with ``sop``) and payload of a transmit beat.
   * - ``tl_tx_fc_ph``, ``_pd``, ``_nph``, ``_npd``, ``_cplh``, ``_cpld``
     - in
     - 8, 12, 8, 12, 8, 12
     - The link partner's cumulative credit limits, sampled every cycle.
   * - ``tl_tx_fc_inf``
     - in
     - 6
     - Infinite-credit flags, bits 0 to 5 for PH, PD, NPH, NPD, CplH, CplD.
   * - ``tl_rx_valid``, ``tl_rx_sop``, ``tl_rx_eop``, ``tl_rx_hdr``,
       ``tl_rx_data``
     - in
     - 1, 1, 1, 128, 256
     - A receive beat in every cycle with ``tl_rx_valid`` high. No ready.
   * - ``tl_rx_ret_ph``, ``_pd``, ``_nph``, ``_npd``
     - out
     - 2, 9, 2, 2
     - Credits returned in this cycle, as counts.
   * - ``tl_link_up``
     - in
     - 1
     - High while the link is up. Sampled every cycle.
   * - ``tl_rx_buffers_empty``
     - out
     - 1
     - High when every inbound buffer and queue is empty. Outside a link
       down, how soon it falls after a TLP arrives and whether a completion
       waiting for ``tl_tx`` keeps it low are not specified.
   * - ``psel`` ... ``pslverr``
     - 
     - 
     - APB, as on the adapter.
   * - ``irq``
     - out
     - 1
     - OR of ``ERR_STATUS & IRQ_EN``.

TLP interface
~~~~~~~~~~~~~

Each direction carries one TLP at a time. A TLP is a header of 128 bits
valid with its first beat (``sop``) and a payload that is DW-packed from
lane 0 of the first beat, 8 DW a beat, with its length given by the header's
Length field. DW n of a beat is bits 32n+31 to 32n, and byte n of a DW is
bits 8n+7 to 8n, the lowest address first. A TLP without payload is one beat
with ``sop`` and ``eop``. A TLP with payload has ceil(Length / 8) beats, and
the DWs past Length in its last beat are don't care. Beats of one TLP may
have idle cycles between them on both ports. Once ``tl_tx_valid`` is high it
stays high with the beat unchanged until the beat transfers, except that a
``sop`` beat not yet transferred may be withdrawn at D + 1 of a link down.

Header DW n is ``hdr[32n+31:32n]``. Within a DW the fields sit where PCIe
draws them, so bit 31 of DW0 is bit 7 of the first header byte:

.. list-table::
   :header-rows: 1
   :widths: 14 26 60

   * - DW
     - Bits
     - Field
   * - 0
     - 31:29, 28:24
     - Fmt, Type
   * - 0
     - 22:20, 14, 13, 12, 9:0
     - TC, EP (poisoned), Attr[1] (RO), Attr[0] (No Snoop), Length (0 means
       1024 DW)
   * - 1 (request)
     - 31:16, 15:8, 7:4, 3:0
     - Requester ID, Tag, Last DW BE, First DW BE
   * - 2 (3 DW request)
     - 31:2
     - Address bits 31:2
   * - 2, 3 (4 DW request)
     - 31:0, 31:2
     - Address bits 63:32, address bits 31:2
   * - 1 (completion)
     - 31:16, 15:13, 12, 11:0
     - Completer ID, Status, BCM, Byte Count (0 means 4096)
   * - 2 (completion)
     - 31:16, 15:8, 6:0
     - Requester ID, Tag, Lower Address

Other header bits (T9, T8, Attr[2], LN, TH, TD, AT) are written as 0 and
ignored on receive. The bridge writes a 3 DW request header for an address
below 4 GB and a 4 DW header otherwise, and takes either on receive.
Fmt/Type values follow PCIe: MRd 000/001 and 00000, MWr 010/011 and 00000,
Cpl 000 and 01010, CplD 010 and 01010. The transaction layer converts header
formats in flit mode. The bridge uses only this layout.

The bridge writes these TLPs:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - TLP
     - Fields
   * - MWr
     - TC 0, EP 0, RO and No Snoop from the outbound window, Length, First
       and Last DW BE (Last DW BE 0 when Length is 1), Requester ID from
       ``REQ_ID``, Tag 0, address.
   * - MRd
     - As MWr, with Tag the request's tag (0 to 31).
   * - CplD, Cpl
     - TC, RO and No Snoop copied from the request, EP 0, Completer ID from
       ``REQ_ID``, Status, BCM 0, Byte Count, Requester ID and Tag from the
       request, Lower Address, Length (0 for Cpl).

Transmit credits
~~~~~~~~~~~~~~~~

The transaction layer gives the link partner's cumulative credit limits for
PH, PD, NPH, NPD, CplH and CplD, with an infinite flag each. The bridge
keeps its own consumed counters, 8 bits for headers and 12 bits for data,
which are 0 after reset and restart at 0 at each rising edge of
``tl_link_up``. A TLP needs one header credit of its class and
ceil(Length / 4) data credits (none without payload): an MWr uses PH and PD,
an MRd NPH, a completion CplH and CplD. The bridge starts a TLP only when,
for each credit type it needs, the infinite flag is set or
(limit - (consumed + needed)) mod 2^n is at most 2^(n-1), with n the
counter width (PCIe's rule). The counters add at the edge at which the
TLP's ``sop`` transfers. The limits may change in any cycle. A limit that
falls back is not checked.

Receive credits
~~~~~~~~~~~~~~~

The bridge advertises fixed initial credits, which the transaction layer
uses for flow-control initialization:

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Type
     - Credits
     - Backed by
   * - PH, PD
     - 32, 256
     - The inbound posted buffer (32 writes, 4 KB).
   * - NPH, NPD
     - 16, 2
     - The inbound NP queue (16 requests). NPD only covers unsupported
       non-posted requests with data.
   * - CplH, CplD
     - infinite
     - Completion space reserved before every MRd.

The transaction layer delivers only what these credits allow. A TLP that
needs more than the credits left of its class (consumed and not yet
returned) is a receiver overflow: it is dropped and counted
(``CNT_RX_OVERFLOW``, ``ERR_RX_OVERFLOW``), takes no credits and is not
counted in its class counter. The credits of every other TLP are returned
through ``tl_rx_ret_*`` as counts per cycle:

* a posted write that reaches the AXI master port returns its PH and PD
  credits in the cycle after its last W beat transfers or later;
* an MRd returns its NPH credit once it has left the NP queue (its AR issued,
  or its completion formed without one);
* an unsupported non-posted request with data returns its NPD credits at
  once, and its NPH credit as an MRd does;
* every other TLP that is dropped returns its credits at once.

"At once" means within four cycles of the TLP's last beat.

Windows and translation
~~~~~~~~~~~~~~~~~~~~~~~

Four outbound and four inbound windows translate addresses. A window holds
a source base, a destination base and a size 2^s bytes with s from 12 to 47.
Base bits below the size are ignored, so a window is always aligned to its
size. Translation keeps the address bits below the size and replaces the
bits above with the destination base, so no adder is needed. A window
whose size field is outside 12 to 47 never matches.

An outbound window maps AXI addresses (48 bits) to PCIe addresses (64 bits)
and carries the RO and No Snoop attributes of the TLPs it produces. An
inbound window maps PCIe addresses to AXI addresses. A request hits a window
when the window is enabled and holds the request's first byte. Where several
windows hold the first byte, the lowest-numbered one is used. The request
must then lie whole in that window, otherwise it misses.

For example, outbound window 0 with AXI base 0x0000_8000_0000, size 2^20
and PCIe base 0x0000_0012_3450_0000 turns AXI address 0x0000_8001_2344 into
PCIe address 0x0000_0012_3451_2344.

Outbound writes
~~~~~~~~~~~~~~~

An AW handshake accepts a burst. Its checks, in this order:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Action
   * - Bridge disabled (``CTRL`` bit 0 clear) or link down
     - Refused: W beats drained, B SLVERR, ``CNT_REFUSED``,
       ``ERR_REFUSED``.
   * - ``awburst`` FIXED, WRAP or 3, or ``awsize`` above 5
     - W drained, B SLVERR, ``CNT_S_AXI_ERR``, ``ERR_S_BURST``.
   * - The burst misses every outbound window
     - W drained, B DECERR, ``CNT_S_AXI_ERR``, ``ERR_S_DECODE``.
   * - ``awlock`` set (exclusive)
     - Handled as an ordinary write, B OKAY (exclusive accesses are not
       supported).

A burst's bytes follow AXI4 INCR addressing: beat 0 starts at ``awaddr``,
and beat k is at (``awaddr`` aligned down to 2^``awsize``) +
k × 2^``awsize``. Beat k carries the 2^``awsize`` bytes of its address in
their byte lanes of the 256-bit bus, and beat 0 carries none below
``awaddr``. Strobes of lanes outside these bytes are ignored. Narrow and
unaligned INCR bursts are supported. A burst has ``awlen`` + 1 beats, and
``wlast`` is not checked. An INCR burst must not cross a 4 KB boundary (an AXI
rule); one that does anyway inside a window is split there like any other.
Bursts are processed in AW order.

Writes are store-and-forward per TLP. The DWs of the burst are walked in
address order, each with its byte enables taken from the strobes. A DW with
no strobe set is skipped and closes the open TLP. A DW joins the open TLP
only if it is the next DW address and all of these hold:

* it does not start a new 4 KB page;
* it does not start a new MPS-aligned block (an address that is a multiple
  of MPS bytes);
* the TLP still obeys PCIe's byte-enable rules, which are: Length 1, any
  nonzero First DW BE; Length 2 with the first DW at a QW-aligned address
  (address bit 2 clear), any nonzero First and Last DW BE; otherwise First
  DW BE one of 1111, 1110, 1100, 1000, every middle DW 1111, and Last DW BE
  one of 0001, 0011, 0111, 1111.

Otherwise the open TLP closes and the DW starts a new TLP. The end of the
burst closes the open TLP. A DW has no strobe set when no beat of the burst
sets one of its strobes, so a narrow beat without strobes closes nothing by
itself. Payload bytes whose byte enable is clear, and the DWs past Length in
the last beat, are sent as 0. A narrow beat (``awsize`` 0 or 1) whose DW is the
open TLP's last DW merges its bytes into that DW when the merged DW still
obeys the rules. Otherwise the TLP closes with that DW's earlier bytes and a
new TLP starts at the same DW with the new bytes only. Every byte whose
strobe is set is written exactly once, and no other byte. Sparse strobes
cost throughput, never data.

For example, with MPS 256 a 512-byte burst at 0x1080 with every strobe set
becomes MWr of 128 bytes at 0x1080, 256 bytes at 0x1100 and 128 bytes at
0x1200. A single 32-byte beat at 0x40 with strobe 0x0000_F0FF becomes an MWr
of Length 2 at 0x40 and an MWr of Length 1 at 0x4C, because the DW at 0x48
has no strobe. With strobe 0x0000_FF30 the DW at 0x44 (BE 0011) cannot be
followed in one TLP, since it is not QW-aligned and its BE does not reach
byte 3, so it becomes an MWr of Length 1 and the DWs at 0x48 and 0x4C an MWr
of Length 2.

The TLP's header is queued when it closes. B is returned in AW order, with
``bid`` the burst's ID, when the last TLP of the burst is queued (a burst
with no strobe set gets B once its last beat is taken). Because every later
MRd is queued behind it in the transmit order below, an AXI master that
waits for B before reading sees its write. B OKAY means the write has been
queued, not delivered.

Outbound reads
~~~~~~~~~~~~~~

An AR handshake accepts a burst, with the checks of the write table (SLVERR
when refused, for FIXED, WRAP or 3 and for ``arsize`` above 5, DECERR on a
window miss, exclusive as ordinary). An erroneous burst returns ``arlen`` + 1 beats on R with its
response and data 0, in AR order with the others.

A good burst reads the bytes from ``araddr`` to its last byte, (``araddr``
aligned down to 2^``arsize``) + (``arlen`` + 1) × 2^``arsize`` - 1. It is
split into MRds at 4 KB boundaries and at MRRS-aligned boundaries, each MRd
with First and Last DW BE from its first and last byte. A burst whose bytes
span more than 255 lines of 32 bytes is a burst error instead: SLVERR on
every beat, ``CNT_S_AXI_ERR`` and ``ERR_S_BURST``, and no MRd. Only a burst
that crosses 4 KB against AXI's rule can be that long, for example an aligned
INCR read of 256 beats of 32 bytes (8 KB). Before its first MRd is queued,
the burst reserves its lines in the 8 KB completion buffer: the 32-byte lines
from its first byte to its last, in AR order around the buffer. Each MRd
takes a tag from the free list as it is queued. Completions are therefore
never refused.

Tags are 0 to 31 and are handed out in FIFO order of their return to the
free list, 0 to 31 after reset. This keeps a tag unused as long as
possible.

Up to 17 read bursts can be outstanding at once, with their MRds queued or
sent. Two more are accepted and wait before ``s_axi_arready`` falls, and
further ARs wait. Bursts of one MRd each therefore use at most 17 of the 32
tags.

Completions for outbound reads
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A completion is matched by tag and requester ID. Its checks are listed in
order, and the first row that applies decides. An unexpected completion
therefore counts only as unexpected, whatever its status.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Action
   * - Requester ID not ``REQ_ID``, tag not outstanding (free, in
       quarantine or above 31), or type CplLk/CplDLk. A tag is outstanding
       from the edge its MRd is queued, sent or not, until it is retired.
     - Unexpected: dropped, ``CNT_UNEXPECTED_CPL``,
       ``ERR_UNEXPECTED_CPL``, logged.
   * - Status UR
     - DECERR on every byte of the request not yet received, the tag is
       retired. ``CNT_RX_UR``, ``ERR_CPL_STATUS``, logged.
   * - Status CA or any other value but SC
     - SLVERR likewise. ``CNT_RX_CA``, ``ERR_CPL_STATUS``, logged.
   * - Status SC and: no payload, Lower Address not bits 6:0 of the next
       byte the request expects, Byte Count not the bytes the request still
       expects, Length not as below, or a payload that does not match its
       Length (beats)
     - Malformed: dropped, ``CNT_MALFORMED``, ``ERR_MALFORMED``, logged.
       The request carries on and ends by timeout if nothing good arrives.
   * - EP set (poisoned) on an otherwise good completion
     - Accepted. Its bytes answer SLVERR. ``CNT_POISONED``,
       ``ERR_POISONED``, logged.

Completions of one request arrive in address order (PCIe), and completions
of different tags in any order. A good completion's Length is either the DWs
that cover every byte the request still expects (its final completion, with
Byte Count equal to those bytes) or fewer DWs ending at a 64-byte-aligned
address. So every completion but the first and last of a request fills
whole 32-byte lines. The final completion retires the tag, which returns to
the tail of the free list.

R returns bursts in AR order, which is legal for any ID mix. A burst's beats
stream as its completions fill them. Each beat carries its bytes in their
address lanes. The other lanes are don't care, and a narrow burst reads the
same line more than once. ``rresp`` is OKAY for bytes that arrived in a good
completion, SLVERR for poisoned data, CA, any other non-SC status, a timeout
or a link down, and DECERR after UR. A beat whose bytes have different
responses gives the worst, in the order DECERR, SLVERR, OKAY, and ``rdata``
is 0 on every beat that is not OKAY.

Completion ordering gate. A completion's data is returned on R only after
every inbound posted write that the transaction layer delivered before that
completion has its B response (PCIe: a completion must not pass a posted
write), unless the completion has RO set. Each completion carries the count
of posted writes that had entered the posted buffer when it arrived, and its
data is held until ``posted_done`` (the count of those writes whose B has
arrived, in order) reaches it. Writes that were dropped count as done when
they arrive, so they never hold anything. Held completions are released in
arrival order, so an RO completion behind a held one may wait too.

Completion timeout. A tick occurs every ``CPL_TIMEOUT`` cycles, counted from
the end of reset or from the last write to ``CPL_TIMEOUT``, and none while
it is 0. A request times out at the second tick after the edge at which its
MRd's ``sop`` transferred on ``tl_tx``, unless its final completion came
first, so between ``CPL_TIMEOUT`` and 2 × ``CPL_TIMEOUT`` cycles after it
was sent, give or take two cycles. Its remaining bytes answer SLVERR
(``CNT_CPL_TIMEOUT``, ``ERR_CPL_TIMEOUT``) and its tag goes into quarantine.
A completion whose ``sop`` arrives at the timeout's edge is unexpected.
Several requests that time out at one tick are counted one per cycle.
A quarantined tag returns to the free list at the next tick, which is one
full period later, at once if ``CPL_TIMEOUT`` is 0, or at link down. A
completion that arrives for it meanwhile is unexpected, so a late completion
never fills a new request. This protection assumes that a completer answers,
if at all, within two timeout periods of the request. A request whose MRd has not been sent (credits
withheld) does not time out.

Inbound requests
~~~~~~~~~~~~~~~~

Every TLP from ``tl_rx`` is checked and classified at its arrival. Beats are
taken from the edge after the one that samples ``tl_link_up`` high up to and
including the edge that samples it low (D), and ignored otherwise. After the overflow check of the
receive credits, the cases are, in this order:

.. list-table::
   :header-rows: 1
   :widths: 38 62

   * - Case
     - Action
   * - A TLP prefix (Fmt 100), a Type not named below, or a Fmt that PCIe
       does not define for the Type (MRd and MWr take 3 or 4 DW headers,
       atomics 3 or 4 DW with payload, IO and Cfg requests and completions 3
       DW, messages 4 DW)
     - Malformed: dropped, ``CNT_MALFORMED``, ``ERR_MALFORMED``, logged. It
       uses posted credits, returned at once.
   * - Beats not ceil(Length / 8) for a TLP with payload, or more than one
       beat without; a memory request whose DWs cross a 4 KB boundary; an MWr
       longer than MPS; a memory, IO or Cfg request with Length 1 and Last DW
       BE nonzero, or with Length above 1 and First or Last DW BE zero
     - Malformed, returning the credits of its own class at once. A
       completion with a bad beat count is malformed for the completion
       checks above.
   * - MWr with EP set
     - Dropped, ``CNT_POISONED``, ``ERR_POISONED``, logged.
   * - MWr while disabled, or missing every inbound window
     - Dropped, ``CNT_DROPPED_WR``, ``ERR_UNSUPPORTED``, logged.
   * - MWr of Length 1 with First DW BE 0 (zero-length write)
     - Nothing is written. Done at once.
   * - MWr
     - Written to AXI, below.
   * - Message (Type 10xxx, with or without payload)
     - Dropped, ``CNT_DROPPED_WR``, ``ERR_UNSUPPORTED``, logged.
   * - MRd while disabled, or missing every inbound window
     - Cpl with status UR. ``ERR_UNSUPPORTED``, logged.
   * - MRd of Length 1 with First DW BE 0 (zero-length read)
     - A flush: after the read ordering gate, a CplD with Length 1, Byte
       Count 1 and data 0.
   * - MRd
     - Read on AXI, below.
   * - MRdLk, IORd, IOWr, CfgRd0/1, CfgWr0/1, FetchAdd, Swap, CAS
     - Cpl with status UR, Byte Count 4, Lower Address 0.
       ``ERR_UNSUPPORTED``, logged.
   * - Cpl, CplD, CplLk, CplDLk
     - To the completion checks above.

Every TLP that is not an overflow counts once in ``CNT_RX_P`` (MWr,
messages), ``CNT_RX_NP`` (the request types) or ``CNT_RX_CPL``
(completions), and every TLP of the first row counts in ``CNT_RX_P``.
Dropped TLPs get no completion. A UR completion of an MRd has Byte Count the
request's byte count and Lower Address bits 6:0 of its first enabled byte.
The byte count of a read is, for Length 1, the bytes from the first to the
last set bit of First DW BE (1 when it is 0), and for longer reads Length × 4
less the bytes below the first enabled byte of First DW BE and above the
last enabled byte of Last DW BE.

Inbound writes
~~~~~~~~~~~~~~

Posted writes leave the posted buffer in arrival order, one AXI INCR burst
each: ``awid`` 0, ``awaddr`` the translated address of its first DW (bits
1:0 clear), ``awsize`` 5, ``awlen`` the 32-byte beats that cover its DWs
less one, ``awlock`` 0, ``awcache`` 0000 (Device non-bufferable) and
``awprot`` 010. W carries its bytes in their address lanes, ``wstrb`` from
the byte enables (First DW BE on the first DW, Last DW BE on the last,
all ones between, zero elsewhere).

AXI4 orders same-ID writes only within one peripheral and only for Device
memory. The writes are therefore issued as Device non-bufferable, so the B
comes from the destination, and each inbound window is treated as one
peripheral. A write to a different window than the write issued before it
waits until every earlier write has its B. The window of the last write issued
is kept across link down, and the first write after reset waits for nothing.
A write discarded at link down counts as done, so nothing waits for it. Writes within one window stream back to
back with many outstanding. The fabric must guarantee that each inbound
window maps to one peripheral that observes same-ID Device writes in order.

B responses arrive in order. SLVERR and DECERR count in ``CNT_M_AXI_ERR``
and raise ``ERR_M_AXI``, and nothing is retried. Each B adds one to
``posted_done``.

Inbound reads
~~~~~~~~~~~~~

Reads leave the NP queue (16 entries) in order. The read ordering gate holds
a read until every posted write that arrived before it on ``tl_rx`` has its
B (PCIe: a read must not pass a posted write, and AXI does not order the
read and write channels). RO on a read changes nothing, because RO lets a
completion or a posted write pass a posted write, never a read. A read also
waits for its space in the 4 KB completion data buffer, so ``m_axi_rready``
stays high. Its AR has ``arid`` 0, ``araddr`` the translated address of its
first DW, ``arsize`` 5, ``arlen`` the covering beats less one, INCR,
``arlock`` 0, ``arcache`` 0000 and ``arprot`` 010. A UR request (table
above) skips the gate and the AR.

R data becomes CplD TLPs. A completion ends at the request's end if that is
within MPS bytes of its own DW-aligned start, and otherwise at the highest
RCB-aligned address that keeps its payload within MPS bytes (MPS and RCB as
set when the MRd arrived). Byte Count is the bytes of the request not sent
in earlier completions, this one's included, and Lower Address is bits 6:0
of the completion's first byte (the first enabled byte for the first
completion). A completion is queued for transmit once all its data has
arrived. For example, with MPS 128 and RCB 64 a 256-byte read at 0x1020
becomes CplDs of 96 bytes (0x1020, Byte Count 256), 128 bytes (0x1080, Byte
Count 160) and 32 bytes (0x1100, Byte Count 32).

An AXI error response ends the request. Completions whose data all arrived
OKAY before the first SLVERR or DECERR beat are sent, then one Cpl with
status CA (SLVERR) or UR (DECERR), Byte Count the bytes not covered by them,
and Lower Address bits 6:0 of the first of those bytes. Nothing more is sent
for that request. ``CNT_M_AXI_ERR``, ``ERR_M_AXI``.

Transmit ordering
~~~~~~~~~~~~~~~~~

Three classes share ``tl_tx``: P (MWr), NP (MRd) and Cpl (CplD and Cpl).
Each keeps its own order. Each NP and Cpl entry carries the count of P TLPs
queued before it was queued (a P TLP queued at the same edge counts as
later), and it leaves only after all of those have left. An NP entry waits
whatever its attributes. Only a Cpl entry with RO set may leave ahead of
earlier P. Cpl may pass NP, and P never waits for NP or Cpl. Among classes
that are eligible and have credits, the bridge goes round robin in the
order P, NP, Cpl (the class after the one that last started goes first), so
a class without credits never blocks another.

One TLP goes at a time. A TLP of N payload beats takes N cycles on
``tl_tx`` and one without payload takes one cycle, and the next TLP may
start in the cycle after the last beat of the one before.

Deadlock freedom rests on three things: posted traffic in each direction
never waits for non-posted or completion traffic (separate queues and
credits); completion space is reserved before every read is issued on
either side; and the inbound NP queue stalls only NP credits. The
integration must not make the master port's write progress depend on the
slave port's.

Link down and up
~~~~~~~~~~~~~~~~

``tl_link_up`` low is a mode change. Let D be the edge that samples it low.
A TLP whose last beat is taken at D is received whole and counted. A
completion among them completes no request, so its request is outstanding at
D and answers as below.

* Outbound TLPs whose ``sop`` has not transferred by D + 1 are discarded and
  each counts in ``CNT_TX_DISCARD`` (``ERR_LINK_DOWN``), as do TLPs of
  requests accepted earlier that form while the link is down. The discarded
  TLPs are counted as they leave the queues, one buffer line per cycle, so
  the count can take up to 130 cycles after D to settle. Posted writes among
  them were already answered OKAY, which PCIe allows, because a posted write
  has no delivery guarantee across a link down. A TLP whose ``sop`` has
  transferred completes its beats. No other ``sop`` is valid until the link
  is up again.
* Every outstanding tag completes its AXI read with SLVERR on every byte not
  yet returned on R, completions held by the ordering gate included, except
  for up to three beats already in R's output stage, which keep their
  response. A request whose final completion had arrived is not outstanding
  and keeps its data, which R returns once the ordering gate opens.
  Quarantined tags return to the free list in tag order.
* AXI requests accepted from D + 2 on are refused (SLVERR) until the link is
  up. Requests accepted at D or D + 1 are either refused or accepted and
  then discarded as above. With U the edge that samples ``tl_link_up`` high
  again, requests accepted at U or U + 1 are either refused or served, and
  from U + 2 on they are served.
* Inbound TLPs not yet started on AXI (a write whose AW has not been issued,
  a read whose AR has not been issued, a queued UR request) are discarded
  and each counts in ``CNT_RX_DISCARD`` (``ERR_LINK_DOWN``). Those already
  started finish on AXI. Their completions are discarded, and each read that
  loses a completion this way counts once in ``CNT_CPL_DISCARD``. A UR
  request or flush whose completion has been formed counts as started. Its
  completion counts in ``CNT_TX_DISCARD`` and the request in
  ``CNT_CPL_DISCARD``.
* The credits of the old session are never returned, and the receive credit
  counts restart at zero.

``tl_rx_buffers_empty`` is low from D + 2 at the latest until every inbound
buffer and queue is empty and no AXI master transaction is outstanding. The
transaction layer must keep ``tl_link_up`` low until it is high, so the
fixed initial credits always describe empty buffers. At the rising edge of
``tl_link_up`` the transmit consumed counters restart at zero.

Requests that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - A completion whose ``sop`` arrives within two cycles of the tick that
       times its request out
     - The order is free. It is either taken (filling the request) or
       unexpected (the request answers SLVERR), never both.
   * - A tag returned to the free list and an MRd taking a tag in one cycle
     - The returned tag joins the tail. The MRd takes the head.
   * - An AXI write's B and the MRd of a later AXI read
     - The B is returned when the write's TLPs are queued in P, so the MRd
       is always queued after them and leaves after them.
   * - An inbound posted write and a read or completion delivered after it
     - The read waits for the write's B, the completion (without RO) too.
   * - An inbound posted write and a read delivered before it
     - The order is free on AXI.
   * - Inbound writes to two windows
     - The second waits for every earlier B.
   * - A register write and a request accepted at the same edge or the
       next one
     - The order is free. A request accepted at least two edges after the
       write sees the new value, one accepted before the write's edge the
       old one. A burst or TLP keeps the values it started with.
   * - An APB write to a counter and an event on that counter in one cycle
     - The order is free: the counter reads 0 or 1 afterwards.
   * - ``tl_link_up`` falling while a TLP is being received, its last beat
       not taken by D
     - The TLP is dropped without a count.

Registers
~~~~~~~~~

The APB slave follows the adapter's conventions: 12-bit byte address,
``pready`` equal to ``rst_n``, write strobes, ``pslverr`` for an address
outside the map or not word-aligned (a read returns 0, a write changes
nothing), W1C error status, and 32-bit saturating counters that any write
clears. Software sees the map through ``sw/ptm_axb_regs.h``. A register
write takes effect for requests accepted after it, as the table above says.

.. list-table::
   :header-rows: 1
   :widths: 14 18 14 54

   * - Address
     - Register
     - Access
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x50544D42.
   * - 0x004
     - ``CTRL``
     - RW
     - Bit 0 enable (reset 0).
   * - 0x008
     - ``STATUS``
     - RO
     - Bit 0 link up (``tl_link_up`` registered), bit 1
       ``tl_rx_buffers_empty``, bits 13:8 tags outstanding, bits 21:16 tags
       in quarantine.
   * - 0x00C
     - ``IRQ_EN``
     - RW
     - Bit n enables error class n onto ``irq``, bits 11:0 (reset 0).
   * - 0x010
     - ``ERR_STATUS``
     - W1C
     - Bit n is set by error class n, bits 11:0 (reset 0).
   * - 0x014
     - ``ERR_LOG``
     - RO, any write clears the log
     - Bit 31 valid, bits 3:0 the error class of the first logged TLP since
       the log was last cleared.
   * - 0x018 + 4n
     - ``ERR_LOG_HDR(n)``
     - RO
     - Header DW n of the logged TLP, n = 0 to 3 (0 while the log is empty).
   * - 0x028
     - ``LEVELS0``
     - RO
     - Bits 7:0 outbound posted buffer lines in use, bits 16:8 completion
       buffer lines reserved, bits 31:24 inbound posted buffer lines in use.
   * - 0x02C
     - ``LEVELS1``
     - RO
     - Bits 7:0 inbound completion data buffer lines in use, bits 12:8
       inbound NP queue entries.
   * - 0x030
     - ``REQ_ID``
     - RW
     - Bits 15:0 requester ID (bus, device, function), also the completer
       ID (reset 0).
   * - 0x034
     - ``MPS``
     - RW
     - Bits 1:0, 0 = 128, 1 = 256, 2 = 512 bytes (reset 0). A write of 3
       leaves it unchanged.
   * - 0x038
     - ``MRRS``
     - RW
     - Bits 1:0, as ``MPS`` (reset 2).
   * - 0x03C
     - ``RCB``
     - RW
     - Bit 0, 0 = 64, 1 = 128 bytes (reset 0).
   * - 0x040
     - ``CPL_TIMEOUT``
     - RW
     - Bits 23:0, the timeout tick period in cycles (reset 16384). 0 turns
       the timeout off.
   * - 0x100 + 0x20n
     - ``OW_CTRL(n)``
     - RW
     - Outbound window n = 0 to 3: bit 0 enable, bit 1 RO, bit 2 No Snoop,
       bits 13:8 size s (2^s bytes).
   * - 0x104 + 0x20n, 0x108 + 0x20n
     - ``OW_SRC_LO(n)``, ``OW_SRC_HI(n)``
     - RW
     - AXI base bits 31:12 (in bits 31:12) and 47:32 (in bits 15:0).
   * - 0x10C + 0x20n, 0x110 + 0x20n
     - ``OW_DST_LO(n)``, ``OW_DST_HI(n)``
     - RW
     - PCIe base bits 31:12 (in bits 31:12) and 63:32.
   * - 0x180 + 0x20n
     - ``IW_CTRL(n)``
     - RW
     - Inbound window n = 0 to 3: bit 0 enable, bits 13:8 size s.
   * - 0x184 + 0x20n, 0x188 + 0x20n
     - ``IW_SRC_LO(n)``, ``IW_SRC_HI(n)``
     - RW
     - PCIe base bits 31:12 (in bits 31:12) and 63:32.
   * - 0x18C + 0x20n, 0x190 + 0x20n
     - ``IW_DST_LO(n)``, ``IW_DST_HI(n)``
     - RW
     - AXI base bits 31:12 (in bits 31:12) and 47:32 (in bits 15:0).
   * - 0x200 + 4n
     - counter n
     - RO, any write clears
     - Counter n of the table below, n = 0 to 21 (reset 0).

Window registers reset to 0. Bits not listed read 0 and ignore writes.

Error classes and counters
~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 26 12 54

   * - Bit
     - Class
     - Logged
     - Raised by
   * - 0
     - ``ERR_MALFORMED``
     - yes
     - A malformed TLP or completion.
   * - 1
     - ``ERR_UNSUPPORTED``
     - yes
     - An inbound request that gets UR or is dropped as unsupported.
   * - 2
     - ``ERR_POISONED``
     - yes
     - A poisoned MWr (dropped) or a poisoned completion.
   * - 3
     - ``ERR_UNEXPECTED_CPL``
     - yes
     - An unexpected completion.
   * - 4
     - ``ERR_CPL_TIMEOUT``
     - no
     - A completion timeout.
   * - 5
     - ``ERR_CPL_STATUS``
     - yes
     - A received completion with a status other than SC.
   * - 6
     - ``ERR_RX_OVERFLOW``
     - yes
     - A receiver overflow.
   * - 7
     - ``ERR_M_AXI``
     - no
     - An SLVERR or DECERR on the master port.
   * - 8
     - ``ERR_S_DECODE``
     - no
     - An AXI request that misses every outbound window.
   * - 9
     - ``ERR_S_BURST``
     - no
     - An AXI request with a FIXED, WRAP or reserved burst, or an AXI read
       whose bytes span more than 255 lines of 32 bytes.
   * - 10
     - ``ERR_REFUSED``
     - no
     - An AXI request refused while disabled or link down.
   * - 11
     - ``ERR_LINK_DOWN``
     - no
     - A TLP discarded at link down.

When several TLPs are offered to the log in one cycle, the lowest class
wins.

.. list-table::
   :header-rows: 1
   :widths: 8 26 66

   * - n
     - Counter
     - Counts
   * - 0
     - ``CNT_TX_MWR``
     - MWr TLPs sent (at the ``sop`` transfer on ``tl_tx``).
   * - 1
     - ``CNT_TX_MRD``
     - MRd TLPs sent.
   * - 2
     - ``CNT_TX_CPL``
     - Cpl and CplD TLPs sent.
   * - 3
     - ``CNT_RX_P``
     - Posted TLPs received (not overflows).
   * - 4
     - ``CNT_RX_NP``
     - Non-posted TLPs received.
   * - 5
     - ``CNT_RX_CPL``
     - Completions received.
   * - 6, 7
     - ``CNT_TX_UR``, ``CNT_TX_CA``
     - Completions sent with status UR, CA.
   * - 8, 9
     - ``CNT_RX_UR``, ``CNT_RX_CA``
     - Completions received with status UR, with any other status but SC.
   * - 10
     - ``CNT_MALFORMED``
     - Malformed TLPs and completions.
   * - 11
     - ``CNT_UNEXPECTED_CPL``
     - Unexpected completions.
   * - 12
     - ``CNT_CPL_TIMEOUT``
     - Completion timeouts.
   * - 13
     - ``CNT_POISONED``
     - Poisoned MWr dropped and poisoned completions accepted.
   * - 14
     - ``CNT_DROPPED_WR``
     - Posted TLPs dropped as unsupported (window miss, disabled,
       messages).
   * - 15
     - ``CNT_RX_OVERFLOW``
     - Receiver overflows.
   * - 16
     - ``CNT_M_AXI_ERR``
     - SLVERR and DECERR responses on the master port (per B, per read).
   * - 17
     - ``CNT_S_AXI_ERR``
     - AXI requests answered DECERR or SLVERR for a window miss or a burst
       type, and AXI reads answered SLVERR for spanning more than 255 lines.
   * - 18
     - ``CNT_REFUSED``
     - AXI requests refused while disabled or link down.
   * - 19
     - ``CNT_TX_DISCARD``
     - Outbound TLPs discarded at link down.
   * - 20
     - ``CNT_RX_DISCARD``
     - Inbound requests discarded at link down before they started on AXI.
   * - 21
     - ``CNT_CPL_DISCARD``
     - Inbound reads whose completions were discarded at link down.

A counter and its error bit change within three edges of the event, and the
exact edge is not specified. AXI reads are the exception, because a read's
checks complete in AR order. A read that is refused or answered with an
error, and that comes behind a read waiting for completion-buffer space, is
counted and flagged, and raises ``irq``, only when that read moves on. This
can be hundreds of cycles after its AR, and it comes by the read's first R
beat at the latest. Software reads counters once traffic has stopped.
``irq`` follows ``ERR_STATUS & IRQ_EN`` one cycle later.

Performance
~~~~~~~~~~~

A latency is counted from the edge at which the first event's beat transfers
to the first edge that samples the resulting beat valid, with idle queues,
ready ports and credits.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Figure
     - Target
   * - Outbound writes, 256-byte aligned bursts, MPS 256, infinite credits:
       payload beats per cycle on ``tl_tx``
     - at least 0.95
   * - Outbound reads, 256-byte bursts, MRRS 256, completer latency 100
       cycles, full-rate completions split at 64 bytes: R beats per cycle
     - at least 0.95
   * - Inbound writes, 256-byte MWr at full rate, B latency 50 cycles: W
       beats per cycle
     - at least 0.95
   * - Inbound reads, 256-byte MRd, AXI read latency 50 cycles: CplD payload
       beats per cycle on ``tl_tx``
     - at least 0.9
   * - All four at once: payload beats per cycle summed on ``tl_tx``, MWr
       and CplD each, with ``tl_rx`` at the partner's full rate drained
       without loss of rate
     - at least 0.9 summed, each at least 0.4
   * - Latency: AR to MRd ``sop``; last W beat, or its AW where that
       transfers later, to MWr ``sop``; ``tl_rx`` ``eop`` to AWVALID or
       ARVALID; final completion beat to RVALID; the R beat that completes a
       completion's data to its ``sop``
     - at most 4 cycles each
