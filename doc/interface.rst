Garlic-TM interface specification
=================================

A Garlic-TM instance joins a local Ethernet port running at 25, 50 or
100 Gb/s to a 100 Gb/s span port. Frames received on the local port leave on
the span port through pool A (4,096 cells of 64 bytes). Frames received on
the span port leave on the local port through pool B (4,096 cells), and a
class that outgrows its share of pool B spills to a ring in HBM. Each side
terminates priority flow control (IEEE 802.1Qbb) for eight classes. The two
directions share no buffer and no flow-control state.

This document is the reference for everything seen at the ports and the
registers. The rules of the units behind them are given in the sections
included at the end (receive, PFC and scheduling, admission, the deep path and
the register map), and the reference model and the tests are written from
these documents alone.

Ports
-----

All ports are synchronous to ``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 10 60

   * - Port
     - Dir
     - Width
     - Function
   * - ``i_clk``
     - in
     - 1
     - Core clock, 400 MHz
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_lrx_*``, ``o_lrx_tready``
     - in
     - 512
     - Local receive, AXI4-Stream from the local MAC client
   * - ``o_ltx_*``, ``i_ltx_tready``
     - out
     - 512
     - Local transmit, AXI4-Stream to the local MAC client
   * - ``i_srx_*``, ``o_srx_tready``
     - in
     - 512
     - Span receive, AXI4-Stream from the span MAC client
   * - ``o_stx_*``, ``i_stx_tready``
     - out
     - 512
     - Span transmit, AXI4-Stream to the span MAC client
   * - ``o_hbm_aw*``, ``o_hbm_w*``, ``i_hbm_b*``
     - out
     - 512
     - AXI4 write channels to the HBM controller
   * - ``o_hbm_ar*``, ``i_hbm_r*``
     - out
     - 512
     - AXI4 read channels to the HBM controller
   * - ``i_apb_*``, ``o_apb_*``
     - in
     - 32
     - APB4 register port, 16-bit byte address
   * - ``o_irq``
     - out
     - 1
     - Interrupt, level, high while an enabled sticky cause is set

Each stream port has ``tvalid``, ``tready``, ``tdata`` (512), ``tkeep`` (64),
``tlast`` and a one-bit ``tuser``.

Stream format
-------------

- A beat carries 64 bytes, byte 0 in ``tdata[7:0]``. ``tkeep`` is all ones
  except on the ``tlast`` beat, where it is contiguous from byte 0.
- A frame starts at byte 0 of a beat. Frames carry no preamble and no FCS, so a
  client frame is 60 to 9,212 bytes (64 to 9,216 bytes on the wire) and at
  most 144 beats.
- ``tuser`` is the frame's error flag and is valid on the ``tlast`` beat.
- Wire time is counted as the client bytes plus 24 bytes of preamble, FCS and
  minimum gap.

Receive ports
-------------

``o_lrx_tready`` and ``o_srx_tready`` are low while ``i_rst_n`` is low and high
otherwise. The block sustains line rate on both receive ports, so the MACs never
need receive backpressure. Each receive port carries at most two beats in any
three consecutive cycles, which a MAC delivering at its line rate meets
(a full beat is 2.05 cycles of line time at 100 Gb/s). The bound on the spill
exit rests on this rule for the span port. Every received frame is one of:

.. list-table::
   :header-rows: 1

   * - Frame
     - Outcome
     - Counted as
   * - EtherType 0x8808, opcode 0x0101, to 01-80-C2-00-00-01, ``tuser`` clear
     - Consumed. Loads the pause timers of its enabled priorities
     - PFC received, per class
   * - Any other MAC control frame (EtherType 0x8808), or an errored PFC frame
     - Consumed, no effect
     - MAC control drop
   * - Under 60 bytes
     - Dropped
     - Runt
   * - Over 9,212 bytes
     - Dropped. Nothing of it is transmitted
     - Giant
   * - ``tuser`` set on ``tlast``
     - Dropped. Nothing of it is transmitted
     - Receive error
   * - Data frame
     - Classified and admitted, or tail-dropped (lossy classes only)
     - Received frames and bytes; lossy drop or overrun drop

A data frame's class comes from its 802.1Q PCP (TPID 0x8100) through the
receive port's PCP map. An untagged frame takes the port's default class. Frames
are forwarded unchanged, tag included.

Transmit ports
--------------

- ``o_ltx_tvalid`` and ``o_stx_tvalid`` are low in reset. Once a frame has
  started, ``tvalid`` stays high until its ``tlast`` beat is accepted.
- ``tuser`` on the ``tlast`` beat is set only for a frame delivered with the
  HBM error flag (a frame with bytes in a bad HBM block).
- Within one class of one direction, frames leave in the order they arrived.
  Between classes the order is set by the scheduler and is otherwise free.
- A frame of a lossless class is never dropped after admission, so each is
  transmitted exactly once, provided the HBM ring area is sized for the deep
  buffer's pool limit as the register map states (``SEG_COUNT``). In a
  smaller area a spilled frame can be dropped for want of a segment, which is
  counted (``SEG_DROP_FRAMES``) and raises an interrupt cause. A lossless frame is dropped at admission only when
  no buffer can take it (an overrun), which is counted and raises an interrupt
  cause.
- PFC frames of our own are inserted between frames, ahead of any waiting data
  frame, and are never paused.

Flow control
------------

- A PFC frame received on the local port pauses the local transmit port for the
  classes its priorities map to (through the span port's PCP map, the map that
  classified the frames that leave on local TX). A PFC frame received on the
  span port pauses the span transmit port likewise (through the local port's
  PCP map).
- A received time is counted in quanta of 512 bit times at that port's own
  rate. A time of zero releases the priority at once.
- No frame of a paused class starts on the paused port later than 32 cycles
  after the ``tlast`` of the PFC frame that paused it. A frame starts in the
  first cycle in which its first beat is offered (``tvalid`` high), and a frame
  already started completes. The 32 cycles are counted at the port's line
  rate. A cycle in which no beat is offered counts as one, and the cycles in
  which beats are offered count as the wire time of what the MAC takes in them
  (client bytes and 24 bytes a frame), at most as their own number. A MAC that
  holds ``tready`` low more than its line rate needs therefore delays frames
  committed before the pause without counting against the bound. With a MAC
  that takes beats at its line rate the count is the plain number of cycles.
- Pool A's admission sends PFC on local TX, pool B's on span TX. A sent XOFF
  names every priority that maps to an XOFF class through the receive map of
  that direction, with the port's pause time. A class that has just gone XON is
  named with time zero. While any class is XOFF, a refresh is sent every half
  pause time in that port's quanta.
- A pause received on one port never changes what is sent on the other port.
- A link partner sends untagged frames under its port priority and holds them
  while that priority is paused. For a lossless default class, the port
  priority must map to the default class through that port's PCP map.

HBM master
----------

- Write bursts: ``AWID`` 0, ``AWLEN`` 3, ``AWSIZE`` 6 (64 bytes), ``AWBURST``
  INCR, 256-byte aligned, all ``WSTRB`` bits set.
- Read bursts: ``ARID`` is a tag from 0 to 63, at most 64 reads outstanding and
  one per tag, ``ARLEN`` 3, ``ARSIZE`` 6, INCR, 256-byte aligned. Reads with
  different IDs may return in any order.
- Every address lies in ``[hbm_base, hbm_base + seg_count x 64 KiB)``.
- ``o_hbm_bready`` and ``o_hbm_rready`` are low in reset. ``SLVERR`` or
  ``DECERR`` on a read burst, or on a write response, is handled as the deep
  path section states and never stops the block.

Reset
-----

The block has one clock domain and one reset, so a reset always resets all of
it. ``i_rst_n`` must be held low for at least 16 cycles of ``i_clk``, because
the headroom product and the gated spill clock need that long to settle. While
``i_rst_n`` is low:

- every ready output (``o_lrx_tready``, ``o_srx_tready``, ``o_hbm_bready``,
  ``o_hbm_rready``, ``o_apb_pready``) and every valid output is low, so no port
  accepts or offers a transfer;
- configuration registers return to their reset values, pause timers, XOFF
  state, occupancy, spill state and the HBM segment lists are cleared;
- frames in flight in the block and in HBM are lost. The MAC clients and the HBM
  controller must be reset together with the block.

In the first cycle after ``i_rst_n`` rises, a beat on either receive port and an
APB access are accepted and handled. Counters read as zero after reset. Note
that data left in HBM by an earlier run is never read as a valid record (see the
deep path section).

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A PFC frame and a data frame ready at the same frame boundary
     - The PFC frame goes first
   * - XOFF and XON tests of one class hold at once
     - XOFF
   * - A received pause for a class while its frame is on the wire
     - The frame completes, the next frame of the class waits
   * - Two PFC frames for one priority
     - The later one's time replaces the timer
   * - A refill frame and an ingress frame of one class in pool B
     - Never interleaved. All frames of a class that were in pool B when it
       started spilling leave before any frame from its ring, and every ring
       frame leaves before any frame received after the class left spill mode
   * - A configuration write while traffic runs
     - A classification, admission or scheduling field applies from the next
       frame that starts after the APB access completes. A rate change applies
       at once and rescales running local timers
   * - Counter events and register accesses in one cycle
     - As the register map states
   * - Read bursts of different classes
     - Any order at the HBM port. Each class's frames are delivered in ring order
   * - An ingress frame for pool B, a drain-through frame, a refill read and
       a ring's first data (its refill guarantee) within a few cycles
     - Each is decided on a pool B count a few cycles old. Pool B's free cells
       less every reservation stay at zero or above, because the guarantee
       takes only cells beyond ``RESERVE_CELLS`` plus 10 and the floor of
       ``RESERVE_CELLS`` covers the other claims (deep path section). The
       guarantee can then be smaller, down to the class's own cells

.. include:: pfc_sched.rst
.. include:: adm.rst
.. include:: spill.rst
.. include:: ordering.rst
.. include:: registers.rst
