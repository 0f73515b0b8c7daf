Register map
------------

The registers sit on a 32-bit APB4 slave with a 16-bit byte address. Every
register is one aligned 32-bit word. Bits not listed in a table read as zero
and ignore writes. Configuration registers drive the units directly, status
registers show the units' state live, and counters are 64 bits wide and take
two words.

APB timing
----------

A counter read has exactly four wait states: ``PREADY`` is low in the first
four cycles of the access phase and high in the fifth. Every other transfer,
including a counter write, has exactly one wait state: ``PREADY`` is low in
the first cycle of the access phase and high in the second. The wait is fixed
and does not depend on traffic. ``PRDATA`` and ``PSLVERR`` come from flops. A
write takes effect at the end of the first access cycle, so the new value
drives the units from the cycle in which ``PREADY`` is high. ``PSTRB`` is
honoured per byte lane on every writable register, and a write with a checked
field is judged on the merged word (old bytes where the strobe is low).
``PPROT`` is not used.

Transfers may follow each other with no idle cycle. ``PSEL`` stays high,
``PENABLE`` drops for the next setup phase, and the next transfer again takes
its own wait states. A cycle with ``PENABLE`` high and ``PSEL`` low is not an
access. It is ignored and flagged by an assertion.

While ``i_rst_n`` is low ``PREADY`` is low and no transfer is accepted. An
access whose setup phase falls in the first cycle after reset is handled
normally. A transfer cut off by reset is dropped without ``PREADY``, and the
master must start it again after reset.

``PSLVERR`` is returned, and a write is then ignored completely, in these
cases:

- the address is not in the tables below, which includes every address with
  bit 1 or bit 0 set (a read returns 0);
- a write to a read-only register;
- a write to ``HBM_BASE_LO``, ``HBM_BASE_HI`` or ``SEG_COUNT`` while any class
  is spilling or the spill unit still holds ring data (``SPILL_MODE`` not
  zero, its ``clk_en`` bit included);
- a write to ``SEG_COUNT`` below a segment that the spill unit may still hand
  out or hold, as given in the field notes below;
- a write that would leave a checked field out of its range, as given in the
  field tables (``QUANTA_STEP`` below 4, ``PAUSE_TIME`` below 512, a
  ``DRR_QUANTUM`` of 0, ``REFILL_CELLS`` below 448, ``RESERVE_CELLS`` below
  317, an alpha code above 9, ``LOCAL_RATE`` of 3, ``SEG_COUNT`` below 9 or
  above 1,024).

``PRDATA`` is zero for every write, for every transfer that returns
``PSLVERR`` and for a read of ``CNT_CLEAR``. An address that is in no table
takes one wait state whatever block it lies in, the counter block and its gaps
included. A write with every ``PSTRB`` bit low leaves an RW register unchanged
and returns no error, unless the register refuses every write in the current
state (the ring area registers while spilling). The same write to a read-only
or unmapped address returns ``PSLVERR``. Writes to a counter never return
``PSLVERR``. Bits of a written word above or between the fields of a register
are ignored, so ``LOCAL_RATE`` is judged on bits 1:0 alone.

The block looks only at cycles with ``PSEL`` and ``PENABLE`` both high, and
takes the first such cycle outside a transfer as its first access cycle, so a
transfer without a setup phase is handled. It is flagged by an assertion
(``a_master_enable_drops``) only where its access cycle follows a ``PREADY``
cycle with ``PENABLE`` still high. ``PADDR``,
``PWRITE``, ``PWDATA`` and ``PSTRB`` must hold through the access phase. An
assertion flags a change, and the outcome of such a transfer is not specified.

The 448-cell floor of ``REFILL_CELLS`` lets one class refilling alone keep up
with line rate at 500 ns reads and 20% AXI backpressure, with 36 reads of 8
cells in flight and one maximum frame and 16 cells in pool B (deep path
section, refill target). Software must also keep every ``REFILL_CELLS[c]``
below its ``SPILL_CELLS[c]``, which the block does not check because the two
are written separately.

The 9-segment floor of ``SEG_COUNT`` is one segment for each class and one
more. Below it, eight spilling classes can each fill their only segment and
wait for another for good (deep path section, segment count). An area that
small prevents a hang, not drops. A ring of ``b`` bytes of records spans at
most ``ceil(b × 256 / 248 / 65,536) + 1`` segments, and one more segment is
held ready, so no spilled frame is dropped for want of a segment while
``SEG_COUNT`` is at least ``ceil(S2L_POOL_LIMIT × 256 / (248 × 65,536)) + 17``.
That is 994 for the reset pool limit of 62,000,000 bytes, which the reset
value of 1,024 meets. Software must keep to this for lossless classes, and the
block does not check it because the two registers are written separately.

The 317-cell floor of ``RESERVE_CELLS`` covers two writers of pool B that
claim cells against an ``o_avail_cells`` a few cycles old. ``adm_s2l`` decides
a SOF from the value of two cycles before, and its claim reaches the value
three cycles after the SOF. The spill unit's refill reads and drain-through
frames claim cells on the same delay, so each side can miss the other's claims
for 8 cycles. In that window we count:

- 145 cells for the admitted frame (a maximum frame and the join cell of a
  hand-over);
- 151 cells of drain-through frames (a maximum frame dispatched last, after
  at most 7 one-cell frames);
- 16 cells for two refill reads, at most one every four cycles;
- 2 cells by which pool B shows a dequeued cell of a class inside its refill
  guarantee as free before the spill unit holds it again;
- 3 cells that writer 1 took in the last three cycles, which pool B already
  counts as used while ``o_pb_resv`` still holds them as reserved.

Pool B's free cells less every reservation, as ``o_avail_cells`` shows them,
then stay at zero or above, however the claims of admission and the spill
unit fall together. Admission tests ``RESERVE_CELLS`` for every frame it sends
to pool B while ``enable`` is set, and also while ``enable`` is clear and a
class is still spilling or waiting for its join, so this holds in both states.

The refill guarantee that a class claims when its ring starts to fill takes
only cells beyond ``RESERVE_CELLS`` and 10 more in the spill unit's view (the
one-beat frames and join cells admission can send in the window when it finds
more room than the floor). It therefore leaves the floor to the claims above
and needs no room of its own. Pool B's free cells less every reservation, the
unused guarantees included, are zero or more on every cycle.

Address blocks
--------------

.. list-table::
   :header-rows: 1

   * - Base
     - Block
   * - ``0x0000``
     - Global and interrupt
   * - ``0x0100``
     - Local port configuration
   * - ``0x0200``
     - Span port configuration
   * - ``0x0300``
     - Local-to-span admission (``l2s``, pool A, cells)
   * - ``0x0400``
     - Span-to-local admission (``s2l``, deep buffer, bytes)
   * - ``0x0500``
     - Deep path (spill and HBM)
   * - ``0x0600``
     - Status
   * - ``0x1000`` to ``0x214F``
     - Counters

Access types are RO (read only), RW (read and write), W1C (write one to
clear) and WO (write only, reads 0). In the tables a ``c`` in an offset or a
bit position is the class (0 to 7) and ``p`` is the received PCP (0 to 7).

Global and interrupt registers
------------------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
   * - ``0x0000``
     - ``ID``
     - 31:0
     - ``id``
     - RO
     - ``0x47544D01``
   * - ``0x0004``
     - ``LOCAL_RATE``
     - 1:0
     - ``local_rate``
     - RW
     - 2
   * - ``0x0008``
     - ``QUANTA_STEP``
     - 10:0
     - ``quanta_step``
     - RW
     - 500
   * - ``0x0010``
     - ``IRQ_STATUS``
     - 5:0
     - ``cause``
     - W1C
     - 0
   * - ``0x0014``
     - ``IRQ_ENABLE``
     - 5:0
     - ``enable``
     - RW
     - 0
   * - ``0x0018``
     - ``CNT_CLEAR``
     - 0
     - ``all``
     - WO
     - 0

- ``local_rate`` is the local port rate: 0 is 25 Gb/s, 1 is 50 Gb/s and 2 is
  100 Gb/s. The value 3 is refused.
- ``quanta_step`` is the number of 1/1024 pause quanta that one core cycle
  lasts at 100 Gb/s. 500 is exact for a 400 MHz clock (2.5 ns over 5.12 ns).
  The local port uses the step shifted right by one bit at 50 Gb/s and by two
  at 25 Gb/s, with the remainder dropped. Values below 4 are refused, because
  they give the 25 Gb/s port a step of 0, and then no received pause and no
  refresh period would ever run out.
- Writing 1 to ``CNT_CLEAR.all`` clears every counter in the first access
  cycle, as a write to each of them in that cycle would. An event presented
  in that cycle is counted after the clear. A write with ``PSTRB[0]`` low
  clears nothing.

Interrupt causes
----------------

``IRQ_STATUS`` holds one sticky bit per cause. A bit is set by its event and
cleared by writing 1 to it with ``PSTRB[0]`` high. A read returns
``IRQ_STATUS`` as it was in the first access cycle, so a cause set in that
cycle shows at the next read. ``o_irq`` is a flop, high while any bit of
``IRQ_STATUS & IRQ_ENABLE`` is set, and it follows a change of either register
one cycle later. In cycle terms:

- a cause whose event is presented in cycle ``e`` (the counter event of the
  same name, at the delay the counter section gives) sets its bit from cycle
  ``e + 1``, and ``o_irq`` can rise in cycle ``e + 2``;
- a write to ``IRQ_ENABLE`` or ``IRQ_STATUS`` with first access cycle ``a``
  changes the register from cycle ``a + 1`` (the ``PREADY`` cycle), and
  ``o_irq`` follows in cycle ``a + 2``;
- causes of several bits in one cycle set every one of them.

.. list-table::
   :header-rows: 1

   * - Bit
     - Cause
     - Set by
   * - 0
     - ``l2s_overrun``
     - a lossless frame dropped by ``l2s`` admission for want of buffer
   * - 1
     - ``s2l_overrun``
     - a lossless frame dropped by ``s2l`` admission for want of buffer
   * - 2
     - ``hbm_wr_err``
     - a write response of ``SLVERR`` or ``DECERR``
   * - 3
     - ``hbm_rd_err``
     - a read response error, or a frame delivered with the HBM error flag
   * - 4
     - ``seg_drop``
     - a spilled frame dropped because no HBM segment was free
   * - 5
     - ``frames_lost``
     - a run of records dropped by the unpacker, as counted by
       ``HBM_LOST_FRAMES``

Port configuration registers
----------------------------

The local port block starts at ``0x0100`` and the span port block at
``0x0200``, with the same layout. ``PCP_MAP`` and ``PORT_CTRL`` act on the
port's receive side, ``STRICT`` and ``DRR_QUANTUM`` on its transmit scheduler,
and ``PAUSE_TIME`` and ``SRC_MAC`` on the PFC frames it sends.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
   * - ``0x0100``
     - ``LOCAL_PCP_MAP``
     - 4p+2:4p
     - ``class``
     - RW
     - p
   * - ``0x0104``
     - ``LOCAL_PORT_CTRL``
     - 2:0
     - ``default_class``
     - RW
     - 0
   * - ``0x0104``
     - ``LOCAL_PORT_CTRL``
     - 8
     - ``pfc_rx_en``
     - RW
     - 1
   * - ``0x0104``
     - ``LOCAL_PORT_CTRL``
     - 9
     - ``pfc_tx_en``
     - RW
     - 1
   * - ``0x0108``
     - ``LOCAL_PAUSE_TIME``
     - 15:0
     - ``pause_time``
     - RW
     - ``0xFFFF``
   * - ``0x010C``
     - ``LOCAL_SRC_MAC_LO``
     - 31:0
     - ``src_mac_lo``
     - RW
     - ``0x00000001``
   * - ``0x0110``
     - ``LOCAL_SRC_MAC_HI``
     - 15:0
     - ``src_mac_hi``
     - RW
     - ``0x0200``
   * - ``0x0114``
     - ``LOCAL_STRICT``
     - 7:0
     - ``strict``
     - RW
     - 0
   * - ``0x0120 + 4c``
     - ``LOCAL_DRR_QUANTUM[c]``
     - 15:0
     - ``quantum``
     - RW
     - 9216
   * - ``0x0200``
     - ``SPAN_PCP_MAP``
     - 4p+2:4p
     - ``class``
     - RW
     - p
   * - ``0x0204``
     - ``SPAN_PORT_CTRL``
     - 2:0
     - ``default_class``
     - RW
     - 0
   * - ``0x0204``
     - ``SPAN_PORT_CTRL``
     - 8
     - ``pfc_rx_en``
     - RW
     - 1
   * - ``0x0204``
     - ``SPAN_PORT_CTRL``
     - 9
     - ``pfc_tx_en``
     - RW
     - 1
   * - ``0x0208``
     - ``SPAN_PAUSE_TIME``
     - 15:0
     - ``pause_time``
     - RW
     - ``0xFFFF``
   * - ``0x020C``
     - ``SPAN_SRC_MAC_LO``
     - 31:0
     - ``src_mac_lo``
     - RW
     - ``0x00000002``
   * - ``0x0210``
     - ``SPAN_SRC_MAC_HI``
     - 15:0
     - ``src_mac_hi``
     - RW
     - ``0x0200``
   * - ``0x0214``
     - ``SPAN_STRICT``
     - 7:0
     - ``strict``
     - RW
     - 0
   * - ``0x0220 + 4c``
     - ``SPAN_DRR_QUANTUM[c]``
     - 15:0
     - ``quantum``
     - RW
     - 9216

- ``PCP_MAP`` gives the class of each received PCP in a 4-bit slot, so the
  reset value ``0x76543210`` is the identity map. Bit 3 of each slot is zero.
- ``pause_time`` is the time in quanta carried by every XOFF the port sends.
  Values below 512 are refused.
- The source address is ``src_mac_hi`` followed by ``src_mac_lo``, most
  significant byte first on the wire. The reset addresses are the locally
  administered 02-00-00-00-00-01 (local port) and 02-00-00-00-00-02 (span
  port). The two words are written separately, so a PFC frame sent between
  the two writes carries half of each address.
- ``strict`` bit ``c`` set makes class ``c`` strict priority on the port's
  transmit side. Other classes share the remaining bandwidth by deficit round
  robin with ``DRR_QUANTUM[c]`` bytes a round.
- A ``quantum`` of 0 is refused, because a class whose deficit is negative would
  then never be served again.

Changes of these registers while traffic runs act as follows.

- A ``PCP_MAP`` write moves a running received pause with its priority. The
  class of the new map is paused from the second cycle after the ``PREADY``
  cycle, and the old class is released then if no other priority holds it.
  The XOFF priorities of sent PFC frames are translated with the new map from
  the cycle after ``PREADY``. A priority that no longer maps to an XOFF class
  is named with time zero in the next frame, and one that now does is named
  with the pause time.
- With ``pfc_rx_en`` clear a received PFC frame is consumed, loads nothing and
  is counted in no counter. Timers already running are kept and run out
  normally. A priority whose class is lossy in the paused direction is not
  loaded or counted either, and a running timer is kept when its class
  becomes lossy.
- With ``pfc_tx_en`` clear the port sends no PFC frame, not even an XON for
  the priorities it last named XOFF, and ``XOFF`` still shows the admission
  state. Setting ``pfc_tx_en`` while a class is XOFF sends an XOFF at once.
- A new ``pause_time`` is carried by the next PFC frame sent and does not by
  itself send one. A refresh period already running keeps its length, and the
  next frame starts a period of the new half time.
- A ``strict`` or ``DRR_QUANTUM`` write keeps every deficit. A frame is charged
  to its class's deficit only if the class is not strict when the frame's
  last beat is read.

Admission registers
-------------------

The ``l2s`` block counts in 64-byte cells of pool A and the ``s2l`` block in
bytes of the deep buffer. Fields that a direction does not use
(``span_km`` and ``hdrm_extra`` for ``l2s``, ``headroom`` for ``s2l``) have no
register and are driven as zero.

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
   * - ``0x0300``
     - ``L2S_LOSSLESS``
     - 7:0
     - ``lossless``
     - RW
     - ``0xFF``
   * - ``0x0304``
     - ``L2S_ALPHA``
     - 4c+3:4c
     - ``alpha``
     - RW
     - 6
   * - ``0x0308``
     - ``L2S_POOL_LIMIT``
     - 31:0
     - ``pool_limit``
     - RW
     - 3840
   * - ``0x030C``
     - ``L2S_HEADROOM``
     - 31:0
     - ``headroom``
     - RW
     - 1280
   * - ``0x0318``
     - ``L2S_XON_DELTA``
     - 31:0
     - ``xon_delta``
     - RW
     - 16
   * - ``0x0400``
     - ``S2L_LOSSLESS``
     - 7:0
     - ``lossless``
     - RW
     - ``0xFF``
   * - ``0x0404``
     - ``S2L_ALPHA``
     - 4c+3:4c
     - ``alpha``
     - RW
     - 6
   * - ``0x0408``
     - ``S2L_POOL_LIMIT``
     - 31:0
     - ``pool_limit``
     - RW
     - 62000000
   * - ``0x0410``
     - ``S2L_SPAN_KM``
     - 7:0
     - ``span_km``
     - RW
     - 100
   * - ``0x0414``
     - ``S2L_HDRM_EXTRA``
     - 31:0
     - ``hdrm_extra``
     - RW
     - 16384
   * - ``0x0418``
     - ``S2L_XON_DELTA``
     - 31:0
     - ``xon_delta``
     - RW
     - 65536

- ``lossless`` bit ``c`` set makes class ``c`` lossless in that direction. It
  then raises XOFF and is never tail-dropped.
- An alpha code ``k`` gives alpha = 2^(k-6), from 1/64 (code 0) to 8 (code 9).
  Codes 10 to 15 are refused. The reset value of each ``ALPHA`` register is
  ``0x66666666`` (alpha 1 for every class).
- ``pool_limit`` is ``P``. The ``l2s`` reset value is the pool's 4,096 cells
  less 256 cells kept back for the pre-allocated tails and frames in flight
  inside the pool.
- ``L2S_HEADROOM`` is ``H`` for the short reach to the local switch, in cells.
- The ``s2l`` headroom is computed by admission from ``span_km`` and
  ``hdrm_extra`` and can be read in ``S2L_HEADROOM``.
- ``xon_delta`` is the hysteresis subtracted from every XOFF limit for the XON
  test.
- The XOFF, XON and drop tests, the charge and credit points of ``USE`` and
  ``TOTAL`` and the delay from a write of each field to ``XOFF`` are given in
  the admission section.
- ``pool_limit``, ``headroom``, ``xon_delta``, ``span_km`` and ``hdrm_extra``
  are not checked. A ``pool_limit`` above what the pool holds only moves XOFF
  later, and the room test at SOF still keeps the pool from overflowing, so
  lossless frames then become overrun drops. A headroom at or above
  ``pool_limit`` gives a shared pool of zero, which holds every lossless class
  XOFF. An ``xon_delta`` at or above an XOFF limit makes that XON limit zero,
  so the class never goes XON while the limit stays there.

The reset value of ``L2S_HEADROOM`` covers the data that can still arrive from
the local switch after a class goes XOFF. We count it at 100 Gb/s
(12.5 bytes a nanosecond) as follows:

- 100 m of fiber at 4.9 ns a metre each way is 980 ns, or 12,250 bytes;
- the switch's reaction to a received pause at 100 Gb/s is at most 394
  quanta of 64 bytes, or 25,216 bytes;
- two maximum frames of 9,216 bytes, one ahead of our PFC frame on local TX
  and one that the switch has already started, are 18,432 bytes.

That is 55,898 wire bytes. The worst density is 65-byte client frames, which
take two cells for 89 wire bytes, so the data fills 55,898 x 2 / 89 = 1,257
cells. We round up to 1,280, which leaves 23 cells (about 1 KB) for the
block's own reaction from the XOFF decision to the PFC frame, and gives a
shared pool ``S = P - H`` of 2,560 cells.

Deep path registers
-------------------

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
   * - ``0x0500``
     - ``SPILL_CTRL``
     - 0
     - ``enable``
     - RW
     - 1
   * - ``0x0504``
     - ``RESERVE_CELLS``
     - 12:0
     - ``reserve_cells``
     - RW
     - 432
   * - ``0x0508``
     - ``FLUSH_CYCLES``
     - 15:0
     - ``flush_cycles``
     - RW
     - 256
   * - ``0x050C``
     - ``HBM_BASE_LO``
     - 31:16
     - ``hbm_base_lo``
     - RW
     - 0
   * - ``0x0510``
     - ``HBM_BASE_HI``
     - 7:0
     - ``hbm_base_hi``
     - RW
     - 0
   * - ``0x0514``
     - ``SEG_COUNT``
     - 10:0
     - ``seg_count``
     - RW
     - 1024
   * - ``0x0520 + 4c``
     - ``SPILL_CELLS[c]``
     - 12:0
     - ``spill_cells``
     - RW
     - 512
   * - ``0x0540 + 4c``
     - ``REFILL_CELLS[c]``
     - 12:0
     - ``refill_cells``
     - RW
     - 480

- ``enable`` lets ``s2l`` admission steer classes to HBM. With it clear no
  class enters spill mode, and a class already spilling finishes normally.
  Until the last such class has left spill mode and joined, a frame for pool B
  still needs ``RESERVE_CELLS`` free cells less reservations, and one that
  finds fewer is dropped (lossless frames as overruns).
- The HBM ring area is ``seg_count`` segments of 64 KiB from the 40-bit byte
  address ``hbm_base``. ``HBM_BASE_LO`` holds address bits 31:16 in its bits
  31:16, and its bits 15:0 read as zero, because the base is 64 KiB aligned.
  ``HBM_BASE_HI`` holds address bits 39:32.
- ``HBM_BASE_LO``, ``HBM_BASE_HI`` and ``SEG_COUNT`` are refused while any
  class is spilling or ``SPILL_MODE.clk_en`` is set. A class that has handed
  over keeps ring data with its spill bit clear until the join, and
  ``clk_en`` stays set until then. ``SEG_COUNT`` takes 9 to 1,024.
- ``SEG_COUNT`` is also refused below the number of segments the spill unit
  has taken from its never-used segments since reset. It takes them in order
  0, 1, 2 and so on, and always one ahead of need, so once segment ``s`` is
  the highest that has been written, a write below ``s + 2`` is refused
  (below ``s + 1`` when ``s + 1`` is the whole area). Every segment under that
  number is held by a class, waits in the free list or is held ready, and
  an idle class keeps its newest one, so a smaller area would leave segments
  outside it in use. Only a reset of the block lowers the number.
- A class spills when its pool B cells reach ``SPILL_CELLS[c]`` or pool B's
  free cells less reservations fall below ``RESERVE_CELLS``. Its refill reads
  stop while its pool B cells plus reservations reach ``REFILL_CELLS[c]``.
  ``REFILL_CELLS`` values below 448 and ``RESERVE_CELLS`` values below 317
  are refused.
- A partly filled HBM block is written out after ``flush_cycles`` cycles
  without a new record of its class. Each class counts the cycles since the
  packer last placed a part of one of its records, saturating at 65,535, and
  the count is compared with ``flush_cycles`` in every cycle, so a new value
  applies at once. With 0 a partial block is written as soon as the packer is
  free.
- ``SPILL_CELLS``, ``REFILL_CELLS`` and ``RESERVE_CELLS`` are used at every
  SOF and every refill pick as they stand, so a ``SPILL_CELLS[c]`` below the
  class's current cells spills the class at its next SOF. Setting ``enable``
  again lets any class enter spill mode at its next SOF.

Status registers
----------------

Status registers are read only and show the units' state in the cycle of the
read (the first access cycle).

.. list-table::
   :header-rows: 1

   * - Offset
     - Register
     - Bits
     - Field
     - Access
     - Reset
   * - ``0x0600``
     - ``PAUSE``
     - 7:0
     - ``local_pause``
     - RO
     - 0
   * - ``0x0600``
     - ``PAUSE``
     - 15:8
     - ``span_pause``
     - RO
     - 0
   * - ``0x0604``
     - ``XOFF``
     - 7:0
     - ``l2s_xoff``
     - RO
     - 0
   * - ``0x0604``
     - ``XOFF``
     - 15:8
     - ``s2l_xoff``
     - RO
     - 0
   * - ``0x0608``
     - ``SPILL_MODE``
     - 7:0
     - ``spill_mode``
     - RO
     - 0
   * - ``0x0608``
     - ``SPILL_MODE``
     - 8
     - ``clk_en``
     - RO
     - 0
   * - ``0x060C``
     - ``SEG_USED``
     - 10:0
     - ``seg_used``
     - RO
     - 0
   * - ``0x0610``
     - ``POOL_A_FREE``
     - 12:0
     - ``pool_a_free``
     - RO
     - 4088
   * - ``0x0614``
     - ``POOL_B_FREE``
     - 12:0
     - ``pool_b_free``
     - RO
     - 4080
   * - ``0x0618``
     - ``L2S_TOTAL``
     - 31:0
     - ``l2s_total``
     - RO
     - 0
   * - ``0x061C``
     - ``S2L_TOTAL``
     - 31:0
     - ``s2l_total``
     - RO
     - 0
   * - ``0x0620``
     - ``S2L_HEADROOM``
     - 31:0
     - ``s2l_headroom``
     - RO
     - 12284816
   * - ``0x0640 + 4c``
     - ``L2S_USE[c]``
     - 31:0
     - ``l2s_use``
     - RO
     - 0
   * - ``0x0660 + 4c``
     - ``S2L_USE[c]``
     - 31:0
     - ``s2l_use``
     - RO
     - 0

- ``local_pause`` bit ``c`` is set while local TX holds class ``c`` paused by a
  received PFC frame, and ``span_pause`` likewise for span TX. The class is
  that of the paused direction's map (the span map for local TX). A bit is set
  from cycle 3 after the PFC frame's ``tlast`` and falls as the PFC section
  gives.
- ``l2s_xoff`` and ``s2l_xoff`` are the XOFF states of the two admission units,
  sent as PFC on local TX and span TX. A change in cycle ``x`` is translated in
  cycle ``x + 1``, and a PFC frame carrying it is offered in that cycle at the
  earliest and starts on the port in cycle ``x + 2`` at the earliest. It waits
  for the end of a frame in progress and for 48 cycles after the port's last
  PFC frame.
- ``spill_mode`` bit ``c`` is the spill bit of class ``c`` (admission
  section). ``clk_en`` is the spill unit's clock enable. It is high in the
  cycle a spill bit is first set and stays high until every class has joined
  and the unit is empty.
- ``seg_used`` is the number of HBM segments held by classes, without the free
  list and the segment held ready. A class that has spilled keeps its newest
  segment when its ring is empty, so after the rings drain ``seg_used`` is the
  number of classes that have spilled since reset.
- ``POOL_A_FREE`` and ``POOL_B_FREE`` are free cells, without any
  reservation.
- ``USE`` and ``TOTAL`` are in cells for ``l2s`` and in bytes for ``s2l``.
  ``S2L_USE`` includes the bytes of the class in the spill unit and in HBM.
  ``S2L_HEADROOM`` shows a write of ``span_km`` or ``hdrm_extra`` four cycles
  after the write takes effect, and admission uses the old value until then.
- The reset column for status gives the value in an idle block from the first
  cycle after reset. Pool A has every cell free except the eight pre-allocated
  tails, and pool B every cell except its eight main and eight side tails. The
  ``s2l`` headroom is that of the default 100 km span
  (100 x 122,500 + 18,432 + 16,384 bytes), because the reset lasts at least
  16 cycles.

Counters
--------

Every counter is 64 bits wide. The low word is at the counter's address and
the high word 4 bytes above. Per-class counters take 8 bytes per class, so
counter ``X`` of class ``c`` is at ``X + 8c``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Counter
     - Counts
   * - ``0x1000 + 8c``
     - ``LOCAL_RX_FRAMES[c]``
     - data frames received on local RX without error, runts and giants
       excluded
   * - ``0x1040 + 8c``
     - ``LOCAL_RX_BYTES[c]``
     - client bytes of those frames
   * - ``0x1080 + 8c``
     - ``LOCAL_TX_FRAMES[c]``
     - frames read for local TX by its scheduler, our own PFC frames
       excluded
   * - ``0x10C0 + 8c``
     - ``LOCAL_TX_BYTES[c]``
     - client bytes of those frames
   * - ``0x1100 + 8c``
     - ``LOCAL_RX_ERR[c]``
     - local RX data frames that ended with the error flag, runts and giants
       excluded
   * - ``0x1140 + 8c``
     - ``LOCAL_RUNT[c]``
     - local RX frames under 60 bytes, dropped
   * - ``0x1180 + 8c``
     - ``LOCAL_GIANT[c]``
     - local RX data frames over 9,212 bytes, dropped
   * - ``0x11C0 + 8c``
     - ``LOCAL_MAC_CTRL[c]``
     - local RX MAC control frames other than a good PFC frame, runts
       excluded
   * - ``0x1200 + 8c``
     - ``LOCAL_PFC_RX[c]``
     - PFC frames accepted on local RX that paused or released class ``c``
   * - ``0x1240 + 8c``
     - ``LOCAL_PFC_TX[c]``
     - PFC frames sent on local TX that named class ``c``
   * - ``0x1400 + 8c``
     - ``SPAN_RX_FRAMES[c]``
     - as ``LOCAL_RX_FRAMES`` for span RX
   * - ``0x1440 + 8c``
     - ``SPAN_RX_BYTES[c]``
     - as ``LOCAL_RX_BYTES`` for span RX
   * - ``0x1480 + 8c``
     - ``SPAN_TX_FRAMES[c]``
     - frames read for span TX by its scheduler
   * - ``0x14C0 + 8c``
     - ``SPAN_TX_BYTES[c]``
     - client bytes of those frames
   * - ``0x1500 + 8c``
     - ``SPAN_RX_ERR[c]``
     - as ``LOCAL_RX_ERR`` for span RX
   * - ``0x1540 + 8c``
     - ``SPAN_RUNT[c]``
     - as ``LOCAL_RUNT`` for span RX
   * - ``0x1580 + 8c``
     - ``SPAN_GIANT[c]``
     - as ``LOCAL_GIANT`` for span RX
   * - ``0x15C0 + 8c``
     - ``SPAN_MAC_CTRL[c]``
     - as ``LOCAL_MAC_CTRL`` for span RX
   * - ``0x1600 + 8c``
     - ``SPAN_PFC_RX[c]``
     - PFC frames accepted on span RX that paused or released class ``c``
   * - ``0x1640 + 8c``
     - ``SPAN_PFC_TX[c]``
     - PFC frames sent on span TX that named class ``c``
   * - ``0x1800 + 8c``
     - ``L2S_ACCEPT_FRAMES[c]``
     - frames charged by ``l2s`` admission at their EOF
   * - ``0x1840 + 8c``
     - ``L2S_ACCEPT_BYTES[c]``
     - client bytes of those frames
   * - ``0x1880 + 8c``
     - ``L2S_LOSSY_DROP[c]``
     - frames tail-dropped by ``l2s`` admission on a lossy class
   * - ``0x18C0 + 8c``
     - ``L2S_OVERRUN_DROP[c]``
     - lossless frames dropped by ``l2s`` admission for want of buffer
   * - ``0x1C00 + 8c``
     - ``S2L_ACCEPT_FRAMES[c]``
     - frames charged by ``s2l`` admission at their EOF
   * - ``0x1C40 + 8c``
     - ``S2L_ACCEPT_BYTES[c]``
     - client bytes of those frames
   * - ``0x1C80 + 8c``
     - ``S2L_LOSSY_DROP[c]``
     - frames tail-dropped by ``s2l`` admission on a lossy class
   * - ``0x1CC0 + 8c``
     - ``S2L_OVERRUN_DROP[c]``
     - lossless frames dropped by ``s2l`` admission for want of buffer
   * - ``0x1D00 + 8c``
     - ``S2L_SPILL_FRAMES[c]``
     - frames steered to the spill unit
   * - ``0x1D40 + 8c``
     - ``S2L_SPILL_BYTES[c]``
     - client bytes of those frames
   * - ``0x2000 + 8c``
     - ``REFILL_FRAMES[c]``
     - frames appended to pool B through the refill writer, drain-through
       frames included
   * - ``0x2040 + 8c``
     - ``REFILL_BYTES[c]``
     - client bytes of those frames
   * - ``0x2080 + 8c``
     - ``HBM_ERR_FRAMES[c]``
     - frames delivered with the HBM error flag
   * - ``0x20C0 + 8c``
     - ``HBM_LOST_FRAMES[c]``
     - runs of lost records, one per run of lanes that the unpacker skips
       (see below)
   * - ``0x2100 + 8c``
     - ``SEG_DROP_FRAMES[c]``
     - spilled frames dropped because no HBM segment was free
   * - ``0x2140``
     - ``HBM_WR_RESP_ERR``
     - write responses with ``SLVERR`` or ``DECERR``
   * - ``0x2148``
     - ``HBM_RD_RESP_ERR``
     - read bursts returned with ``SLVERR`` or ``DECERR``

Every counter is RW with reset value 0 and counts the event of the unit that
owns it, indexed by the class reported with the event. Receive-side drop
counters (``RX_ERR``, ``RUNT``, ``GIANT``, ``MAC_CTRL``) use the class the
receive side gives the frame (receive ports, in the interface section). A
byte counter adds the frame's client bytes, without FCS, preamble or gap.
Every counter wraps modulo 2^64.

A counter read includes exactly the events presented before its first access
cycle. The table gives the cycle in which each event is presented, counted
from the port transfer that causes it (cycle 0).

.. list-table::
   :header-rows: 1

   * - Counters
     - Cause at the port
     - Presented in cycle
   * - ``RX_FRAMES``, ``RX_BYTES``, ``RX_ERR``, ``RUNT``, ``MAC_CTRL``
     - ``tlast`` accepted on the receive port
     - 2
   * - ``GIANT``
     - 144th beat accepted, or ``tlast`` when that beat ends the frame
     - 2
   * - ``PFC_RX``
     - ``tlast`` of the PFC frame accepted
     - 3
   * - ``ACCEPT_*``, ``LOSSY_DROP``, ``OVERRUN_DROP``, ``S2L_SPILL_*``
     - ``tlast`` accepted on the receive port
     - 3
   * - ``TX_FRAMES``, ``TX_BYTES``
     - last cell of the frame read from the pool, before its ``tlast`` leaves
       the port
     - 1 after the read returns
   * - ``PFC_TX``
     - PFC frame offered to the transmit port's two-entry buffer
     - 1, which is the first cycle its beat can show on ``tvalid``
   * - ``HBM_WR_RESP_ERR``
     - ``BVALID`` and ``BREADY`` with an error response
     - 1
   * - ``HBM_RD_RESP_ERR``
     - last beat of a read burst with an error on any beat
     - 2
   * - ``REFILL_*``, ``HBM_ERR_FRAMES``, ``HBM_LOST_FRAMES``,
       ``SEG_DROP_FRAMES``
     - internal to the spill unit (append to pool B, frame handed to pool B,
       end of a run of skipped lanes, dispatch of a staged frame)
     - 1 after that event

A frame can therefore be counted in ``TX_FRAMES`` before its ``tlast`` is
accepted at the port, and a checker that reads after the port has been idle
finds every frame that left.

What each event covers:

- A data frame is counted once on the receive side, in exactly one of
  ``RX_FRAMES``, ``RX_ERR``, ``RUNT`` or ``GIANT``. Errored frames and giants
  still reach admission with their error flag, and admission counts them in
  ``LOSSY_DROP`` or ``OVERRUN_DROP`` when it drops them, and in no counter
  when it forwards them. So for every class, ``RX_FRAMES`` equals ``ACCEPT``
  plus the drops of frames without error.
- ``S2L_ACCEPT`` counts every admitted good frame, those steered to the spill
  unit included. ``S2L_SPILL`` counts those steered to the spill unit,
  drain-through frames included. A spilled frame is later counted once in
  ``REFILL_FRAMES`` (appended to pool B, with or without the HBM error flag)
  or in ``SEG_DROP_FRAMES``, or it is lost in a run that ``HBM_LOST_FRAMES``
  counts.
- ``HBM_ERR_FRAMES`` counts when the flagged frame is handed to pool B, before
  it is transmitted.
- ``HBM_LOST_FRAMES`` uses the class of the ring being read.
- ``SEG_DROP_FRAMES`` counts when the staged frame is dispatched, after its
  ``S2L_ACCEPT`` and ``S2L_SPILL`` events.
- ``HBM_WR_RESP_ERR`` counts write responses and ``HBM_RD_RESP_ERR`` read
  bursts, once each, with ``SLVERR`` or ``DECERR``. ``EXOKAY`` is not an
  error.
- ``PFC_RX[c]`` counts a frame once if it loaded any priority of class ``c``,
  a release (time zero) included, whether or not the class was paused.
  ``PFC_TX[c]`` counts a sent frame once if it names any priority of class
  ``c`` through the port's own PCP map, with the pause time or with zero,
  refreshes included.

Two deep-path counters follow the events of the spill unit rather than their
names:

- ``HBM_LOST_FRAMES`` counts runs, not frames. The unpacker skips lanes from a
  record header it cannot trust (one in a bad block with no known record
  starts, or one that fails its check in a good block), or from the cut of a
  record delimited by the starts alone, to the next known record start, and
  counts one when the run ends. A run holds the rest of a cut record, one
  record or more, so two record headers of class 2 in one bad block add 1.
- ``REFILL_FRAMES`` and ``REFILL_BYTES`` count every frame appended to pool B
  by the refill writer. A drain-through frame never goes to HBM and is still
  counted, once.

Reading and clearing counters
-----------------------------

- A read of a counter's low word returns bits 31:0 and latches bits 63:32 of
  the same value. A read of the high word of that counter returns the latched
  bits, so a low-then-high read pair never tears, and so does every further
  high-word read until the next low-word read. A high-word read returns the
  counter's current high word instead in three cases: no low-word read has
  been made since reset, the last low-word read was of another counter, or
  the counter itself has been cleared since that read (by a write to either
  of its words or by ``CNT_CLEAR.all``). A clear of any other counter leaves
  the latched bits in place.
- A write of any value to either word of a counter clears the whole counter,
  whatever ``PSTRB`` holds. Writing 1 to ``CNT_CLEAR.all`` clears every counter
  in the same cycle.
- Counters read as zero from the first cycle after reset. No access waits for
  a reset or a clear to finish.

Requests that meet on one register
----------------------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Counter event in the first access cycle of a write that clears the
       counter, by its own address or by ``CNT_CLEAR.all``
     - The clear goes first, so the counter holds exactly that event
       afterwards. Every event presented in an earlier cycle is cleared
   * - Counter event and a low-word read of that counter, or a high-word
       read that returns the current high word
     - The read returns exactly the events presented before its first access
       cycle. An event in that cycle or later is left for the next read, and
       is never lost
   * - Counter event between a low-word read and a high-word read of the
       latched counter
     - The high-word read returns the latched bits, which leave out the
       event. The next low-word read includes it
   * - A clear of another counter between a low-word read and a high-word
       read
     - The high-word read returns the latched bits
   * - Events on one counter in consecutive cycles
     - All counted. Each counter has one source, which reports at most one
       event a cycle, so two events never meet on one counter in a cycle
   * - Events on several counters in one cycle, including all eight classes
       of a PFC counter
     - All counted
   * - An interrupt cause and a write of 1 to its ``IRQ_STATUS`` bit in one
       cycle
     - The bit stays set
   * - Several causes of one interrupt bit in one cycle
     - The bit is set once
   * - Causes of different interrupt bits in one cycle
     - Every bit is set
   * - A write to ``IRQ_ENABLE`` and a cause in one cycle
     - Both take effect, and ``o_irq`` reflects both one cycle after the
       ``PREADY`` cycle
   * - A write to ``HBM_BASE_LO``, ``HBM_BASE_HI`` or ``SEG_COUNT`` in the
       cycle a class enters spill mode, or while ``SPILL_CTRL.enable`` is set
       and ``SPILL_MODE`` reads zero
     - Decided by ``SPILL_MODE`` (spill bits and ``clk_en``) in the first
       access cycle, so the write is taken. The new area applies from the
       ``PREADY`` cycle, before the first beat of the entering class reaches
       staging, so that class and every later one use the new area. Software
       should still move the ring area only while ``SPILL_CTRL.enable`` is
       clear and ``SPILL_MODE`` reads zero
   * - A write to ``SEG_COUNT`` and the spill unit taking a new segment
     - They cannot meet, because the unit takes a segment only while
       ``clk_en`` is set, which refuses the write

Counter implementation
----------------------

Every counter has a slot in one register file of 288 words of 64 bits, and a
small delta in flops that collects its events. The slot is ``8k + c`` for
class ``c`` of kind index ``k``:

.. list-table::
   :header-rows: 1

   * - Kind index
     - Counters
   * - 0 to 9
     - Local port block, in address order (``LOCAL_RX_FRAMES`` to
       ``LOCAL_PFC_TX``)
   * - 10 to 19
     - Span port block, in address order
   * - 20 to 23
     - ``l2s`` block, in address order
   * - 24 to 29
     - ``s2l`` block, in address order
   * - 30 to 34
     - Deep path, ``REFILL_FRAMES`` to ``SEG_DROP_FRAMES``
   * - 35
     - ``HBM_WR_RESP_ERR`` (class 0) and ``HBM_RD_RESP_ERR`` (class 1)

A counter's value is its word, or zero while its live bit is clear, plus its
delta. Events only add to the deltas, so any number of counters can count in
one cycle and the register file needs one read and one write port. Under the
ASAP7 mapping it is three ``fakeregfile_128x64`` macros.

A fold adds a delta to its word through a four-stage pipeline with one
operation a cycle:

- F0 takes the slot. It reads the word, samples the live bit, copies the
  delta and restarts the delta from the events of that cycle.
- F1 waits for the RAM word and compares the slot with the sums that F2
  must not take from the RAM.
- F2 adds the copied delta to the newest value of the word.
- F3 writes the sum and sets the live bit.

The RAM read in F0 misses the sums written in that cycle and in the two
after it. When an operation reaches F2, one of them is in F3 and the other
two have left the pipeline, so a history after F3 keeps the last two sums
written, each with its slot and a valid bit. F2 takes its base from the first
match, youngest first: the sum in F3, the sum written one cycle earlier, the
sum written two cycles earlier. With no match it takes the RAM word, or zero
if the live bit sampled in F0 was clear.

A sweep offers one slot a cycle in turn and folds it when its delta is not
zero. A register access takes F0 ahead of the sweep, which then waits a
cycle:

- a counter read is a fold whose sum is also the read data, so it holds
  exactly the events before F0 (the first access cycle). The sum leaves F3 in
  the fourth access cycle and ``PRDATA`` is loaded from it, which gives the
  four wait states;
- a counter write is a fold that writes zero with the live bit set. It drops
  the copied delta, and the delta restarts from the events of that cycle,
  which are kept;
- a write to ``CNT_CLEAR.all`` takes F0 with no slot. In that cycle every
  delta restarts from the events of the cycle and every live bit is cleared.
  The operations in F1 and F2 become zero writes, as a counter write does:
  their sums are forced to zero and written in F3 with the live bit set, so
  the words, live bits and deltas they took before the clear are dropped. A
  sum written by F3 in the clear's own cycle carries an old count, and the
  clear of the live bits wins over its set, which masks it. It also enters
  the write history, but the only operation that could match it there is
  the one in F1 at the clear, whose sum is forced to zero anyway, because
  the clear itself holds F0.

An APB transfer lasts at least three cycles and takes F0 in one of them, so
the sweep advances in two cycles out of three and returns to every slot within
432 cycles. A delta therefore never holds more than 432 events, so frame
deltas are 9 bits wide. Every byte source reports frames that have passed it
at one 64-byte beat a cycle, so a byte delta holds at most 432 beats plus one
maximum frame (36,860 bytes) and is 16 bits wide. An assertion checks in every
simulation that no delta wraps.

Every delta runs on its own clock from the clock-gate wrapper, enabled in a
cycle with an event, a take or a clear of its slot, and in reset. A kind whose
source reports one class a cycle (every kind but the PFC and HBM response
counters) adds through one adder shared by its classes. The live bits are
clocked only in a cycle that writes a sum or clears every counter, and in
reset.

The register file is not reset and never swept. Reset clears the 288 live
bits, restarts every delta with no events and clears the valid bits of the
four stages and of the write history, so a count folded before reset reads as
zero after it. ``CNT_CLEAR.all`` acts on the live bits, the deltas and F1 and
F2 only. No access has to wait after either.

The unit testbench (``make unit-regs``) drives the whole register block
through its APB, event and status ports and compares every transfer, and
``o_cfg`` and ``o_irq`` in every cycle, with its own model of this section.
Its directed tests (``c1_clear_read`` to ``c7_deep_events``) run the cases of
the counter store's design review cycle by cycle.
