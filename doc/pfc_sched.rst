PFC and egress scheduling
-------------------------

``gtm_pfc`` terminates priority flow control on both ports. Its receive side
classifies data frames for admission and consumes MAC control frames. Its
pause timers turn received PFC frames into per-class pause bits for the
schedulers, and its transmit side inserts our own PFC frames between the
frames of each scheduler.

``gtm_sched`` is instantiated once per transmit port. It picks classes by
strict priority over deficit round robin, reads their frames from the cell
pool into a transmit FIFO and hands them to PFC insertion.

In this section a frame's ``tlast`` is "in cycle 0" when its ``tlast`` beat is
accepted at the port in that cycle, and later cycles are counted from it.

Receive classification
~~~~~~~~~~~~~~~~~~~~~~

Every beat with ``tvalid`` high is accepted. The first beat of a frame holds
every field we look at, with byte 0 in ``tdata[7:0]``:

- bytes 0 to 5, destination address;
- bytes 12 and 13, EtherType (or TPID 0x8100 for a tagged frame);
- bytes 14 and 15, the MAC control opcode, or the tag control field whose top
  three bits (byte 14, bits 7 to 5) are the PCP.

A frame is handled by the first row of the table below that matches it. The
frame length is the client length, ``64 x (beats - 1)`` plus the byte count of
the last beat, and ``nbytes`` of the last beat comes from the highest set bit
of ``tkeep``.

.. list-table::
   :header-rows: 1
   :widths: 34 40 26

   * - Frame
     - Outcome
     - Event
   * - Shorter than 60 bytes (one beat with ``tlast``)
     - Dropped
     - ``runt``
   * - EtherType 0x8808, destination 01-80-C2-00-00-01, opcode 0x0101,
       ``tuser`` clear at ``tlast``
     - Consumed. Loads pause timers as given below
     - ``pfc_valid``, ``pfc_class``
   * - Any other frame with EtherType 0x8808 at bytes 12 and 13, including a
       PFC frame with ``tuser`` set
     - Consumed
     - ``mac_ctrl``
   * - Data frame longer than 9,212 bytes, or reaching its 144th beat without
       ``tlast``
     - The first 144 beats are forwarded and the 144th carries ``eof`` and
       ``err``. Later beats up to ``tlast`` are dropped
     - ``giant``
   * - Data frame with ``tuser`` set at ``tlast``
     - Forwarded with ``err`` at ``eof``, so admission discards it
     - ``rx_err``
   * - Other data frame
     - Forwarded to admission
     - ``rx_frame``

Notes on classification:

- A data frame tagged with TPID 0x8100 takes class ``pcp_map[PCP]`` of the
  receive port's configuration. Any other frame takes ``default_class``. The
  tag is kept in the forwarded frame.
- A PFC frame names priorities, never untagged frames. A partner sends its
  untagged frames under its port priority (0 unless configured) and must hold
  them while that priority is paused. ``default_class`` of a lossless class
  must therefore be the class that priority maps to, because untagged frames
  that ignore our XOFF are not covered by any headroom.
- A MAC control frame is recognised only by the EtherType at bytes 12 and 13.
  A tagged frame is always a data frame.
- A PFC frame longer than 60 bytes is accepted. Its fields are taken from the
  first beat and it acts at its ``tlast``.
- The time of a priority whose enable bit is clear is ignored. A PFC frame
  that loads no priority (none enabled, or every enabled one of a lossy class)
  is consumed and counted in no counter.
- A beat accepted in cycle t is on ``o_l2s`` (local port) or ``o_s2l`` (span
  port) in cycle t+2, one beat a cycle at most.

PFC frame format
~~~~~~~~~~~~~~~~

Received and sent PFC frames use this layout. Multi-byte fields are sent most
significant byte first.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
     - Sent value
   * - 0 to 5
     - Destination address
     - 01-80-C2-00-00-01
   * - 6 to 11
     - Source address
     - ``src_mac`` of the port, bits 47 to 40 in byte 6
   * - 12 and 13
     - EtherType
     - 0x8808
   * - 14 and 15
     - Opcode
     - 0x0101
   * - 16 and 17
     - Priority-enable vector, priority ``p`` in bit ``p`` of byte 17
     - Byte 16 is zero. On receive byte 16 is ignored
   * - 18 + 2p and 19 + 2p
     - Time of priority ``p`` in quanta, ``p`` from 0 to 7
     - ``pause_time`` or zero
   * - 34 to 59
     - Padding
     - Zero

A sent PFC frame is one beat with ``tkeep`` covering bytes 0 to 59, ``tlast``
set and ``tuser`` clear.

Received PFC and pause timers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each port has eight timers of 18 bits, one per received priority, counting in
quanta of that port's rate (512 bit times). At the ``tlast`` of an accepted
PFC frame on a port with ``pfc_rx_en`` set, priority ``p`` loads its timer with
its time field when its enable bit is set and the class it maps to is lossless
in the direction that the port's own transmitter carries:

.. list-table::
   :header-rows: 1

   * - Received on
     - Pauses
     - Priority ``p`` maps to class
     - Lossless mask
   * - Local port
     - Local TX (span to local frames)
     - ``span_port.pcp_map[p]``
     - ``s2l.lossless``
   * - Span port
     - Span TX (local to span frames)
     - ``local_port.pcp_map[p]``
     - ``l2s.lossless``

A time of zero clears the timer at once (XON). A later frame replaces the
timer's value. Class ``c`` of a transmit port is paused while any priority that
maps to ``c`` has a nonzero timer, and the maps are applied every cycle, so a
map change moves a running pause to the new class (the register map gives the
cycle). ``pfc_class`` in the
event names the classes of the priorities that were loaded (paused or released).
With ``pfc_rx_en`` clear an accepted PFC frame changes nothing and is reported
with an empty ``pfc_class``.

Quantum ticks come from one phase accumulator per port that adds
``quanta_step`` (1/1024 quanta a core cycle at 100 Gb/s, 500 for 400 MHz) each
cycle. On the local port the step is shifted right by one at 50 Gb/s and by two
at 25 Gb/s. The span port always runs at 100 Gb/s. A carry out of the 10-bit
fraction is one tick, and every running timer drops by one on each tick.

Timing of a received pause, for a time ``T`` that is not zero:

- the pause bit of the class is high at the scheduler from cycle 3 and the
  scheduler applies it in that cycle, so no frame of the class is committed
  from cycle 3 on;
- the timer is loaded in cycle 2, and the pause bit falls in the cycle after
  the T-th tick, which is more than ``T - 1`` and at most ``T`` quanta after
  cycle 2. The error against ``T`` quanta is therefore within one quantum plus
  three cycles of pipeline delay;
- an XON (time zero) clears the pause bit in cycle 3.

When ``local_rate`` changes, every running local timer (the eight receive
timers and the transmit refresh timer) is rescaled in the cycle after
``PREADY`` of the write, so the remaining time in nanoseconds is kept. Going
to a faster rate the value is shifted left by one or two bits, going to a
slower rate it is shifted right with rounding up, so the remaining time is
never shortened and grows by less than one quantum of the new rate. No tick is
counted in the rescaling cycle, and the phase accumulator keeps its fraction.
Rate code 3 is reserved and behaves as 100 Gb/s. A pause received on one port
never changes a timer of the other port.

Sent PFC frames
~~~~~~~~~~~~~~~

Each transmit port has a generator between its scheduler and the port. The XOFF
vector of the controlling admission unit is translated to priorities with the
map of the direction's receive port, as in the table.

.. list-table::
   :header-rows: 1

   * - Port
     - XOFF from
     - Priority ``p`` is XOFF when
   * - Local TX
     - ``adm_l2s``
     - ``l2s_xoff[local_port.pcp_map[p]]``
   * - Span TX
     - ``adm_s2l``
     - ``s2l_xoff[span_port.pcp_map[p]]``

The generator remembers the priorities named XOFF in its last frame. It asks
for a frame when the translated vector differs from that set, or when the
refresh timer has run out while the set is not empty. The frame is built in
the cycle it is offered to the port and carries:

- every priority that is XOFF now, with the port's ``pause_time``;
- every priority named XOFF in the last frame that is no longer XOFF, with
  time zero;
- no other priority (its enable bit and time are zero).

Every frame that names an XOFF priority restarts the refresh timer with
``pause_time / 2`` (``pause_time`` shifted right by one) quanta of the port,
counted from the cycle the frame is offered, so a refresh is requested every
half pause time while any class is XOFF. The refresh is offered at the next
frame boundary after the request, so it can trail the period by the rest of a
frame in progress. The
pause-time register is expected to hold at least 512, so a refresh that waits
behind a maximum frame (about 145 quanta) is still sent well before the far
end's timer runs out.

A requested frame is offered at the next frame boundary, ahead of any data
frame, and is never paused. Two PFC frames of one port are offered at least 48
cycles apart. A change that comes during those 48 cycles is sent in the next
frame, which carries the state at that time. Changes that come before a frame
is offered are merged into it, and a change that is undone before the frame is
offered sends nothing. The ``tx_pfc_valid``
event pulses when a frame is offered, and ``tx_pfc_class`` names the classes of
its enabled priorities.

With ``pfc_tx_en`` clear no frame is sent and the remembered set is empty, so
setting ``pfc_tx_en`` while a class is XOFF sends an XOFF at once.

Transmit stream
~~~~~~~~~~~~~~~

- Frames are sent as the scheduler read them. ``tkeep`` is all ones except on
  the last beat, where it covers ``nbytes + 1`` bytes from byte 0.
- ``tuser`` is set only on the last beat of a frame read with ``err`` set.
- ``tvalid`` is low in reset and never drops inside a frame. The outputs come
  from a two-entry buffer, and ``tready`` reaches only flops.
- PFC insertion keeps a model of the port. Every beat it offers, our PFC
  frames included, is counted with 24 more bytes per frame and drained at line
  rate. The first beat of a data frame is taken from the scheduler only when
  the model holds at most two cycles of wire time. Until then the frame waits
  in the scheduler's FIFO, where the commit rule counts it in full. Beats
  inside a frame are never held back.
- Line rate assumes a MAC that takes beats at its line rate and can take the
  next beat before the previous one has left the wire. A MAC that waits for
  each beat to leave carries a 65-byte frame (two beats) in three cycles
  instead of 2.85 at 100 Gb/s.

Scheduler policy
~~~~~~~~~~~~~~~~

A class is eligible when the pool shows a complete frame (``i_class_ready``)
and the class is not paused. Classes with their bit set in ``strict`` are
served first, the highest eligible class number winning. The other classes
share the remaining bandwidth by deficit round robin:

- every class has a signed deficit in bytes, zero after reset, and the turn
  is on class 0 after reset;
- the class being served keeps its turn while it is eligible and its deficit
  is not negative. Otherwise the turn moves, in increasing class order with
  wrap-around, to the next eligible class whose deficit is not negative;
- when no eligible round-robin class has a deficit that is not negative, a new
  round starts, in which every eligible round-robin class adds its
  ``drr_quantum``, all in one cycle, and the selection waits for the next
  cycle;
- a frame's client length is subtracted from its class's deficit when its last
  beat has been read, so a class may go negative and then waits for a later
  round;
- a class that is not ready has a positive deficit cleared to zero. A negative
  deficit is kept. A paused class keeps its deficit, gets no quantum and loses
  the turn to the next eligible class.

Because the charge comes after the read, a class can be committed again before
its previous frame is charged, so a class can overrun its share by the frames
that were in flight. A quantum of at least one maximum frame (9,212) gives the
usual one-frame-per-turn behaviour. Smaller quanta work, and cost one cycle per
extra round.

Commit rule and pause reaction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Handing a class to the pool reader (``o_deq_valid`` with ``i_deq_ready``)
commits its head frame to the port. ``o_deq_valid`` is raised only in a cycle
with ``i_deq_ready`` high, so a request never waits and a class paused in the
meantime is never handed over. We commit only while the wire time queued
ahead of the new frame is at most the threshold of the port's rate:

.. list-table::
   :header-rows: 1

   * - Rate
     - Threshold (bytes)
     - Threshold (cycles)
     - Line rate (bytes a cycle)
   * - 100 Gb/s
     - 687
     - 22
     - 31.25
   * - 50 Gb/s
     - 296
     - 19
     - 15.625
   * - 25 Gb/s
     - 109
     - 14
     - 7.8125

The queued wire time is the scheduler's own count, in bytes, of every
committed frame that has not yet left the port model and of our own PFC
frames (below). A frame is counted from
its commit as its client length plus 24, where the length is the one the pool
shows on ``i_head_bytes`` for the class at the commit. Once its beats are
handed to PFC insertion the count drains at the line rate of the table. The
pool gives the length of every head frame, so the count is exact at every
commit, for any frame mix and however many committed frames are still being
read.

The thresholds come from the 32-cycle budget, which the interface rules count
at the port's line rate. A frame committed in cycle 2, the last one that cannot
see a pause, starts on the port after the queued wire time, one PFC frame of
our own (84 wire bytes: 2.69, 5.38 and 10.75 cycles) and at most 5 cycles of
insertion slack, buffer latency and port timing, so ``2 + threshold + PFC + 5``
is at most 32. The count drains at line rate whether or not the MAC has taken
the beats, so a MAC that holds ``tready`` low delays a committed frame only by
cycles that the rule does not count.

Every PFC frame of our own offered on the port (the ``tx_pfc_valid`` event) is
added to the count, so it holds back later commits. A PFC frame sent after a
commit is still placed ahead of the committed frame without being in that
commit's count. With a MAC that takes beats at line rate, the 48-cycle spacing
of our PFC frames keeps this to one frame in the budget. A MAC held below its
line rate keeps a committed frame waiting longer, so more than one of our PFC
frames can be placed ahead of it, which the interface bound allows for.

Sustaining 65-byte frames at 100 Gb/s needs about three frames in flight from
the pool, and a threshold of 687 bytes leaves room for seven such frames. At
most seven committed frames may wait for their last beat. The pool's two-entry
command queue keeps the number lower, so this limit only guards the counter.

Pool reads and the transmit FIFO
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The transmit FIFO holds 16 beats. ``o_rd_en`` is registered. It is set for
  the next cycle only if the FIFO count, the beat arriving now, the cycles with
  ``o_rd_en`` high among the last ``POOL_RD_LAT + 1`` cycles and one more come
  to at most 16, so every read issued under it finds room.
- A frame starts toward the port only when its last beat is in the FIFO or at
  least four of its beats are. The pool reads one cell a cycle, more than twice
  as fast as any port, so a started frame cannot run dry.
- ``o_charge`` pulses in the cycle after the last beat of a frame returns, with
  the class and the client length, and the same length is charged to the
  deficit.
- The pool's ``o_class_ready`` and ``o_head_bytes`` must already include a
  dequeue that was accepted in the previous cycle, because the scheduler may
  hand the same class again in the next cycle.
- An assertion checks that every frame read has the length it was committed
  with.

Port events
~~~~~~~~~~~

``o_local_evt`` and ``o_span_evt`` (``gtm_pfc_port_evt_t``) pulse for one cycle
per frame. ``bytes`` is the client length, counted up to 16,383. For a giant it
is the 9,216 forwarded bytes, or the true length when a 144-beat frame ended at
that beat.

.. list-table::
   :header-rows: 1

   * - Field
     - Pulses
   * - ``rx_frame``
     - At the last beat of a forwarded data frame without error
   * - ``rx_err``
     - At the last beat of a forwarded data frame with ``tuser`` set
   * - ``runt``
     - For a dropped runt
   * - ``giant``
     - At the 144th beat of a giant
   * - ``mac_ctrl``
     - At ``tlast`` of a consumed MAC control frame that is not an accepted PFC
       frame
   * - ``pfc_valid``, ``pfc_class``
     - In cycle 3 after an accepted PFC frame, with the classes it paused or
       released on this port's transmitter
   * - ``tx_pfc_valid``, ``tx_pfc_class``
     - When a PFC frame is offered on this port's transmitter, with the classes
       it names
