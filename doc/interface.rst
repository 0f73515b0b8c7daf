Garlic-TM interface specification
=================================

A Garlic-TM instance joins a local Ethernet port running at 25, 50 or
100 Gb/s to a 100 Gb/s span port. Frames received on the local port leave on
the span port through pool A (4,096 cells of 64 bytes). Frames received on
the span port leave on the local port through pool B (4,096 cells), and a
class that outgrows its share of pool B spills to a ring in HBM. Each side
terminates priority flow control (IEEE 802.1Qbb) for eight classes. The two
directions share no buffer and no flow-control state.

Everything seen at the ports and the registers is specified here and in the
sections included at the end, and we write the reference model and the tests
from these alone.

Ports
-----

All ports are synchronous to ``i_clk``. The block has no other AXI signal
(no ``AxCACHE``, ``AxPROT``, ``AxLOCK``, ``AxQOS``, ``AxREGION`` or user
fields), so the HBM controller must tie them to its defaults. The APB slave has
no ``PPROT`` input.

.. list-table::
   :header-rows: 1
   :widths: 30 8 8 54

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
   * - ``i_lrx_tvalid``, ``i_lrx_tlast``, ``i_lrx_tuser``
     - in
     - 1
     - Local receive, AXI4-Stream from the local MAC client
   * - ``i_lrx_tdata``, ``i_lrx_tkeep``
     - in
     - 512, 64
     - Local receive data and byte enables
   * - ``o_lrx_tready``
     - out
     - 1
     - Local receive ready
   * - ``o_ltx_tvalid``, ``o_ltx_tlast``, ``o_ltx_tuser``
     - out
     - 1
     - Local transmit, AXI4-Stream to the local MAC client
   * - ``o_ltx_tdata``, ``o_ltx_tkeep``
     - out
     - 512, 64
     - Local transmit data and byte enables
   * - ``i_ltx_tready``
     - in
     - 1
     - Local transmit ready
   * - ``i_srx_*``, ``o_srx_tready``
     - as local
     - as local
     - Span receive, AXI4-Stream from the span MAC client
   * - ``o_stx_*``, ``i_stx_tready``
     - as local
     - as local
     - Span transmit, AXI4-Stream to the span MAC client
   * - ``o_hbm_awvalid``, ``i_hbm_awready``
     - out, in
     - 1
     - HBM write address handshake
   * - ``o_hbm_awid``, ``o_hbm_awaddr``
     - out
     - 6, 40
     - Write ID (always 0) and byte address
   * - ``o_hbm_awlen``, ``o_hbm_awsize``, ``o_hbm_awburst``
     - out
     - 8, 3, 2
     - Always 3, 6 and INCR
   * - ``o_hbm_wvalid``, ``i_hbm_wready``, ``o_hbm_wlast``
     - out, in, out
     - 1
     - HBM write data handshake and last beat
   * - ``o_hbm_wdata``, ``o_hbm_wstrb``
     - out
     - 512, 64
     - Write data, strobes always all ones
   * - ``i_hbm_bvalid``, ``o_hbm_bready``
     - in, out
     - 1
     - HBM write response handshake
   * - ``i_hbm_bid``, ``i_hbm_bresp``
     - in
     - 6, 2
     - Write response ID (must be 0) and response
   * - ``o_hbm_arvalid``, ``i_hbm_arready``
     - out, in
     - 1
     - HBM read address handshake
   * - ``o_hbm_arid``, ``o_hbm_araddr``
     - out
     - 6, 40
     - Read tag and byte address
   * - ``o_hbm_arlen``, ``o_hbm_arsize``, ``o_hbm_arburst``
     - out
     - 8, 3, 2
     - Always 3, 6 and INCR
   * - ``i_hbm_rvalid``, ``o_hbm_rready``, ``i_hbm_rlast``
     - in, out, in
     - 1
     - HBM read data handshake and last beat
   * - ``i_hbm_rid``, ``i_hbm_rdata``, ``i_hbm_rresp``
     - in
     - 6, 512, 2
     - Read data tag, data and response
   * - ``i_apb_psel``, ``i_apb_penable``, ``i_apb_pwrite``
     - in
     - 1
     - APB4 control
   * - ``i_apb_paddr``, ``i_apb_pwdata``, ``i_apb_pstrb``
     - in
     - 16, 32, 4
     - APB4 byte address, write data and byte strobes
   * - ``o_apb_prdata``, ``o_apb_pready``, ``o_apb_pslverr``
     - out
     - 32, 1, 1
     - APB4 read data, ready and error
   * - ``o_irq``
     - out
     - 1
     - Interrupt, level, from a flop, high while an enabled sticky cause is set

Stream format
-------------

- A beat carries 64 bytes, byte 0 in ``tdata[7:0]``. ``tkeep`` is all ones
  except on the ``tlast`` beat, where it is contiguous from byte 0 and not
  zero. A receive beat that breaks this rule is flagged by an assertion. The
  block takes the byte count of a ``tlast`` beat from its highest set
  ``tkeep`` bit.
- A frame starts at byte 0 of a beat. Frames carry no preamble and no FCS, so a
  client frame is 60 to 9,212 bytes (64 to 9,216 bytes on the wire) and at
  most 144 beats.
- ``tuser`` is the frame's error flag and is valid on the ``tlast`` beat. The
  block drives it low on every other transmit beat.
- Wire time is counted as the client bytes plus 24 bytes of preamble, FCS and
  minimum gap. The scheduler's commit rule and the pacing of frame starts use
  it, and deficit round robin uses client bytes.

Receive ports
-------------

``o_lrx_tready`` and ``o_srx_tready`` are low while ``i_rst_n`` is low and high
otherwise, so every beat offered outside reset is taken. The block sustains
line rate on both receive ports, and the MACs never need receive
backpressure. Each receive port carries at most two beats in any three
consecutive cycles, which a MAC delivering at its line rate meets (a full beat
is 2.05 cycles of line time at 100 Gb/s), except where frames follow each
other back to back and one of them ends with a beat of 1 to 9 bytes (frames
of 65 to 69 bytes, for example). The bound on the spill exit rests on
this rule for the span port. A port that breaks it still has every beat taken
and nothing lost, but the 48-cycle bound on a join in pool B no longer holds.

A frame is handled by the first row of this table that matches it. A beat taken
after reset, and every beat after a ``tlast`` beat, is the first beat of a
frame. The class column gives the class under which the port counters count
the frame.

.. list-table::
   :header-rows: 1

   * - Frame
     - Outcome
     - Counted as
   * - Under 60 bytes (one beat with ``tlast``), of any EtherType and
       whatever ``tuser`` holds
     - Dropped
     - ``RUNT``
   * - EtherType 0x8808, opcode 0x0101, to 01-80-C2-00-00-01, ``tuser`` clear,
       of any length
     - Consumed. Loads the pause timers of its enabled priorities
     - ``PFC_RX`` of each class it paused or released
   * - Any other frame with EtherType 0x8808 at bytes 12 and 13, of any length,
       including a PFC frame with ``tuser`` set
     - Consumed, no effect
     - ``MAC_CTRL``
   * - Data frame over 9,212 bytes
     - Dropped. Nothing of it is transmitted. Every beat up to ``tlast`` is
       taken
     - ``GIANT``, at its 144th beat
   * - Data frame with ``tuser`` set on ``tlast``
     - Dropped. Nothing of it is transmitted
     - ``RX_ERR``
   * - Other data frame
     - Classified and admitted, or tail-dropped (lossy classes only)
     - ``RX_FRAMES``, ``RX_BYTES``, then an admission counter

A data frame's class comes from its 802.1Q PCP (TPID 0x8100 at bytes 12
and 13) through the receive port's PCP map. Any other frame, a MAC control frame
included, takes the port's default class. A tagged frame is always a data
frame. Frames are forwarded unchanged, tag included. The class of a runt is
taken from bytes 12 to 14 of its beat even where ``tkeep`` is low, so a
checker must drive those bytes. Giants and errored data frames reach admission
with their error flag, so admission can also count them as drops (admission
section). A data frame is stored whole before any of it is transmitted
(store and forward through the pools).

Transmit ports
--------------

- ``o_ltx_tvalid`` and ``o_stx_tvalid`` are low in reset and in the first cycle
  after it. Once a frame has started, ``tvalid`` stays high until its
  ``tlast`` beat is accepted.
- ``tdata``, ``tkeep``, ``tlast`` and ``tuser`` are zero while ``tvalid`` is
  low, except in the first cycle of a reset, where they carry no meaning.
- ``tuser`` on the ``tlast`` beat is set only for a frame delivered with the
  HBM error flag (a frame whose record in the HBM ring, header included, has
  any byte in a bad block).
- Within one class of one direction, frames leave in the order they arrived.
  Between classes the order is set by the scheduler and is otherwise free.
- A frame of a lossless class is never dropped after admission, so each is
  transmitted exactly once, provided the HBM ring area is sized for the deep
  buffer's pool limit as the register map states (``SEG_COUNT``). In a
  smaller area a spilled frame can be dropped for want of a segment, which is
  counted (``SEG_DROP_FRAMES``) and raises an interrupt cause. A lossless
  frame is dropped at admission only when no buffer can take it (an overrun),
  which is counted and raises an interrupt cause. XOFF follows the buffer
  counts alone, so this also needs an HBM controller that answers writes
  within about 630 ns (32 blocks of 248 record bytes at 12.5 GB/s). With a
  slower one, or with long stalls on the write channels, the staging fills
  and lossless frames are dropped as overruns.
- PFC frames of our own are inserted between frames, ahead of any waiting data
  frame, and are never paused. Their layout is given in the PFC section.
- A data frame starts only when at most two cycles of wire time at the
  port's rate (``LOCAL_RATE`` for local TX, 100 Gb/s for span TX) are queued
  ahead of it, so frame starts are paced to the port rate. ``tready`` is the
  only other throttle, and beats inside a frame are never held back.

Flow control
------------

- A PFC frame received on the local port pauses the local transmit port for the
  classes its priorities map to (through the span port's PCP map, the map that
  classified the frames that leave on local TX). A PFC frame received on the
  span port pauses the span transmit port likewise (through the local port's
  PCP map). The same maps index ``PFC_RX`` and the ``PAUSE`` bits.
- Timers are kept per priority. A class is paused while any priority that maps
  to it has a running timer, so two priorities of one class pause it until the
  later one runs out.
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
  With a MAC that takes beats below its line rate, each of our own PFC frames
  beyond the first that is placed ahead of the frame adds its 84 wire bytes
  to the 32 cycles.
- Pool A's admission sends PFC on local TX, pool B's on span TX. A sent XOFF
  names every priority that maps to an XOFF class through the receive map of
  that direction, with the port's pause time. A class that has just gone XON is
  named with time zero in one frame. While any class is XOFF, a refresh is sent
  every half pause time in that port's quanta.
- A pause received on one port changes no timer and no sent PFC frame of the
  other port. It can still fill the buffer of the direction it holds and so
  raise XOFF on the other port by the normal admission rules.
- A link partner sends untagged frames under its port priority and holds them
  while that priority is paused. For a lossless default class, the port
  priority must map to the default class through that port's PCP map.

HBM master
----------

- Write bursts: ``AWID`` 0, ``AWLEN`` 3, ``AWSIZE`` 6 (64 bytes), ``AWBURST``
  INCR, 256-byte aligned, all ``WSTRB`` bits set.
- The write address and write data channels are independent. W beats can be
  offered before their AW is accepted, and the four W beats of a burst can
  have idle cycles between them. At most 32 writes await a response. Writes
  of different classes are issued in the order the packer fills their
  blocks, which a checker must treat as free.
- Read bursts: ``ARID`` is a tag from 0 to 63, at most 64 reads outstanding and
  one per tag, ``ARLEN`` 3, ``ARSIZE`` 6, INCR, 256-byte aligned. Reads with
  different IDs may return in any order, and their beats may interleave.
  ``RLAST`` must be on the fourth beat of each burst. Reads of different
  classes are issued in round-robin order, and a checker must treat their
  order as free. A read is queued at most one every four cycles, and the
  queue holds two, so after ``ARREADY`` has been low two reads can be
  accepted in consecutive cycles.
- A tag is reused only after its burst has been unpacked, some cycles after
  its ``RLAST``, so a new read never reuses a tag in the cycle its ``RLAST``
  is accepted.
- Every address lies in ``[hbm_base, hbm_base + seg_count x 64 KiB)``.
- ``o_hbm_bready`` and ``o_hbm_rready`` are low in reset and high at all other
  times.
- ``BRESP`` and ``RRESP`` of ``SLVERR`` (2) or ``DECERR`` (3) are errors.
  ``OKAY`` and ``EXOKAY`` are not. An error on any beat of a read burst makes
  the whole 256-byte block bad, and the burst is counted once. Errors are
  handled as the deep path section states and never stop the block.
- A write response with a ``BID`` other than 0, read data for a tag that is
  not outstanding and a burst whose ``RLAST`` is not on the fourth beat are
  errors of the HBM controller. Assertions flag them, and the block's
  behaviour after one is not specified.
- A block is read only up to the end of records whose write response has
  returned. A flushed block can be written again while a read of it is
  outstanding, and both writes hold the same bytes below the committed end,
  which is all that read returns to the ring. A segment is reused only after
  the last read of it has been unpacked.

Reset
-----

The block has one clock domain and one reset, so a reset always resets all of
it. ``i_rst_n`` must be held low for at least 16 cycles of ``i_clk``, because
the headroom product and the gated spill clock need that long to settle. The
behaviour after a shorter reset is not specified. While ``i_rst_n`` is low:

- every ready output (``o_lrx_tready``, ``o_srx_tready``, ``o_hbm_bready``,
  ``o_hbm_rready``, ``o_apb_pready``), every valid output and ``o_irq`` are
  low, so no port accepts or offers a transfer;
- configuration registers return to their reset values, and pause timers, XOFF
  state, occupancy, spill state and the HBM segment lists are cleared;
- frames in flight in the block and in HBM are lost. The MAC clients and the
  HBM controller must be reset together with the block. A response of the HBM
  controller to a request issued before the reset is an error of the
  controller, as above.

In the first cycle after ``i_rst_n`` rises, a beat on either receive port and an
APB access are accepted and handled. An APB transfer whose setup phase lies in
the last cycle of reset and whose access phase is the first cycle after it is
handled normally. No transmit or HBM valid output rises in the first cycle
after reset. Counters read as zero, and status registers read their reset
values, from the first cycle after reset. Note that data left in HBM by an
earlier run is never read as a valid record (see the deep path section).

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A PFC frame and a data frame ready at the same frame boundary
     - The PFC frame goes first. The boundary is at the input of the port's
       two-entry output buffer, so a data frame whose first beat has entered
       that buffer, offered on ``tvalid`` or waiting behind the last beat of
       the previous frame, goes ahead of the PFC frame
   * - XOFF and XON tests of one class hold at once
     - XOFF
   * - A received pause for a class while its frame is on the wire, or while
       one of our own PFC frames is on the wire
     - The frame completes, the next frame of the class waits. The timer
       loads in cycle 2 after the PFC frame's ``tlast`` whatever the
       transmit port is doing
   * - Two PFC frames for one priority
     - The later one's time replaces the timer
   * - A received PFC frame loading a timer in the cycle it runs out
     - The loaded time wins, and no tick applies to it
   * - A received PFC frame loading a local timer as ``LOCAL_RATE`` changes
     - A time loaded in the ``PREADY`` cycle of the write is rescaled with the
       running timers in the next cycle. One loaded in that next cycle wins
       and is not rescaled
   * - Two XOFF changes of one port, or an XOFF and an XON, before the
       generator offers a frame
     - One frame carries the state when it is offered. A change that returns
       to the advertised state before the frame is offered sends nothing
   * - An XOFF change within 48 cycles of the last PFC frame of the port
     - Sent in the next frame once the 48 cycles have passed, with the state
       at that time
   * - A refill frame and an ingress frame of one class in pool B
     - Never interleaved. All frames of a class that were in pool B when it
       started spilling leave before any frame from its ring, and every ring
       frame leaves before any frame received after the class left spill mode
   * - Pool B ingress (writer 0) and the refill writer (writer 1) in one cycle
     - Writer 0 always writes, and writer 1 waits. Neither drops a frame, and
       receive ports are never held
   * - An enqueue and a dequeue of one class of one pool in one cycle
     - Both apply. The use counts take the charge and the credit in the same
       cycle (admission section)
   * - A configuration write while traffic runs
     - The new value drives the units from the cycle in which ``PREADY`` is
       high. A frame whose first beat is accepted at the receive port in the
       first access cycle of the write or later is classified and admitted
       with the new value of the PCP map, default class and spill limits,
       and an earlier frame with the old value. The lossless mask and spill
       enable apply likewise from a frame accepted one cycle before the
       first access cycle. A frame keeps the class it was given at its first
       beat, so frames that change class across the write may leave in
       either order with respect to each other. The thresholds follow the
       delays of the admission section. The schedulers use the new
       ``STRICT`` and ``DRR_QUANTUM`` from the ``PREADY`` cycle, and deficits
       are kept. A rate change applies at once and rescales running local
       timers
   * - Counter events and register accesses in one cycle
     - As the register map states
   * - Read bursts of different classes
     - Any order at the HBM port. Each class's frames are delivered in ring
       order
   * - An ingress frame for pool B, a drain-through frame, a refill read and
       a ring's first data (its refill guarantee) within a few cycles
     - Each is decided on a pool B count a few cycles old. Pool B's free cells
       less every reservation stay at zero or above, because the guarantee
       takes only cells beyond ``RESERVE_CELLS`` plus 10 and the floor of
       ``RESERVE_CELLS`` covers the other claims (deep path section). The
       guarantee can then be smaller, down to the class's own cells. This
       count is not visible at the registers (``POOL_B_FREE`` shows free cells
       without reservations), and the top-level assertion
       ``a_pool_b_avail_floor`` checks it

.. include:: pfc_sched.rst
.. include:: adm.rst
.. include:: spill.rst
.. include:: ordering.rst
.. include:: registers.rst
