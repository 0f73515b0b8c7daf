Garlic-TM design notes
======================

One instance joins a local 25/50/100 Gb/s port to a 100 Gb/s span port. The
two directions share no buffer and no flow-control state, so no pause cycle can
form through the block.

::

   local RX -> pfc rx (L) -> adm_l2s -> pool A -> sched (span TX) -> pfc tx (S) -> span TX
   span RX  -> pfc rx (S) -> adm_s2l -> pool B -> sched (local TX) -> pfc tx (L) -> local TX
                                  |        ^ refill
                                  +-> spill staging -> packer -> AXI4 -> HBM -> tracker -> unpacker

Everything runs on ``i_clk`` (400 MHz) with one synchronous active-low reset
``i_rst_n``. Shared widths and structures are in ``gtm_pkg``. RAMs, the clock
gate and FIFOs sit behind the wrappers in ``rtl/common``.

Unit interfaces
---------------

Inside the block a frame moves as ``gtm_beat_t`` beats. A frame starts at byte
0 of a beat, so a beat is exactly one cell.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``sof``, ``eof``
     - First and last beat of the frame
   * - ``cls``
     - Class, on every beat
   * - ``nbytes``
     - Bytes in the beat minus one, 63 except at ``eof``
   * - ``err``
     - Error flag, valid at ``eof``
   * - ``epoch``
     - The class's epoch at the frame's SOF in ``adm_s2l``, on every beat,
       zero in the local-to-span direction
   * - data
     - 512 bits

Receive to admission
  ``gtm_pfc`` delivers data frames only (no MAC control frames, no runts) with
  a valid strobe and no ready. A giant is cut at its 144th beat, which is sent
  with ``eof`` and ``err`` set. A frame that ended with the MAC error flag has
  ``err`` set at ``eof``. Admission has no backpressure either.

Admission to the pools and staging
  ``gtm_adm`` decides at SOF and forwards the whole frame to one target, and
  neither target waits. The targets are:

  - the pool's writer 0;
  - the spill staging (``adm_s2l`` only);
  - nowhere (drop).

  An errored frame is forwarded with ``err`` at ``eof`` and the target
  discards it. Admission does not charge it.

Pool writer 0 (ingress)
  Writer 0 takes one beat a cycle at most and never stalls. A frame runs from
  SOF to EOF with no beat of another frame in between. At ``eof`` the frame is
  appended to its class list once its last cell has left the write queue. If
  ``err`` is set the frame's cells are released and the class tail is
  unchanged. In pool B a frame whose ``epoch`` differs from ``o_epoch`` of its
  class goes to the class's side run instead of its list (see the cell pools
  below).

Pool writer 1 (unpacker, pool B only)
  Writer 1 is valid/ready. A frame with ``err`` set is kept and later read with
  its flag, because it is an HBM-error frame that must be delivered flagged.
  When a writer-1 frame is appended, ``o_wr1_append`` pulses with its class
  and client bytes.

  A writer holds the tail it writes from the frame's SOF beat to its EOF beat.
  Writer 0 holds the main tail or the side tail of its class, and writer 1
  only the main tail. The spill unit starts a frame of class ``c`` only when
  the frame's ``epoch`` equals ``o_epoch[c]``. With that rule and the
  admission rules, writer 1 never finds its tail held and writer 0 never finds
  the main tail held by writer 1. Assertions check both, and ``o_wr1_ready``
  depends only on the write port, not on the class.

  Frames of different classes may interleave on writer 1 at any beat. The
  unpacker can leave a class-3 frame after any of its cells, write a whole or
  partial frame of class 5, and return to class 3. Frames of one class never
  interleave, so a class has at most one open writer-1 frame, and the pool
  keeps writer 1's open flag, next cell and byte count per class. A beat that
  is offered and not taken must stay unchanged until it is taken. Frames are
  appended in the order of their EOF beats, which keeps every class in order,
  and ``o_wr1_append`` follows the same order.

Pool occupancy
  These outputs are registered. ``o_class_ready`` and ``o_head_bytes`` describe
  the class's following frame in the cycle after a dequeue of the class is
  accepted.

  .. list-table::
     :header-rows: 1

     * - Signal
       - Meaning
     * - ``o_class_ready[c]``
       - Class ``c`` has at least one complete frame
     * - ``o_head_bytes[c]``
       - Client bytes of that frame (the one the next dequeue of ``c`` reads),
         valid while ``o_class_ready[c]`` is high
     * - ``o_class_cells[c]``
       - Cells held by the class in its list, in its side run and in a frame
         being written, excluding the two pre-allocated empty tails
     * - ``o_main_cells[c]``
       - Pool B only. The same without the side run and without an open side
         frame
     * - ``o_free_cells``
       - Free cells
     * - ``o_avail_cells``
       - Signed. Free cells less the ingress reservation (``MAX_FRAME_CELLS``
         less the cells already written, while a writer-0 frame is open), less
         ``i_ext_resv``, less one cell for every class whose side run has
         started and has not joined. It reflects every event at least
         ``AVAIL_LAT`` cycles old

Pool reader
  The scheduler hands a class on ``o_deq_valid``/``o_deq_class`` only when
  ``i_class_ready`` shows a complete frame of that class, and may hand the next
  class while the current frame is still being read. The pool streams the
  frame's cells in order on ``o_rd_valid``/``o_rd_beat``, issuing at most one
  read a cycle and only in cycles with ``i_rd_en`` high. Each read returns
  within ``POOL_RD_LAT`` cycles, so the scheduler keeps ``i_rd_en`` high only
  while its transmit FIFO has room for that many more beats.

  Cells are released as they are read. A dequeue of any class can be accepted
  in every cycle in which the command queue has room, including the same class
  again, so frames of one class are read back to back at one cell a cycle.
  Every frame read has the length shown on ``o_head_bytes`` when it was
  dequeued.

Scheduler to admission
  ``o_charge`` pulses once per frame when its last cell has been read, with the
  class and the client bytes. ``adm_l2s`` credits ``ceil(bytes / 64)`` cells,
  and ``adm_s2l`` credits ``8 + roundup8(bytes)``.

Scheduler to PFC insertion
  This is a valid/ready stream of beats. Once a frame has started,
  ``o_tx_valid`` stays high until its ``eof`` beat. PFC insertion switches
  sources only between frames.

Spill unit and admission
  ``o_room`` means that staging can take one more maximum frame. ``adm_s2l``
  sets a class's spill bit only at a SOF, and the bit is visible on
  ``o_spill_mode`` at least one cycle before the first beat of the frame
  reaches the staging.

  ``o_ret`` returns the record charge of every frame appended to pool B (at its
  append) and of every frame dropped (``drop`` set, which also credits the
  class's use). ``adm_s2l`` clears a class's spill bit by a hand-over at a SOF
  once the spill unit shows the ring caught up, or without a SOF once the
  charge it sent to the ring equals the charge returned.

Hand-over signals
  These carry the spill exit. Every one is a registered vector with one bit
  per class (eight bits).

  .. list-table::
     :header-rows: 1

     * - Signal
       - From, to
       - Meaning
     * - ``o_spill_epoch``
       - ``adm_s2l`` to the spill unit (``i_adm_epoch``)
       - Admission's epoch, toggled in the cycle after a hand-over SOF
     * - ``o_caught_up``
       - spill unit to ``adm_s2l`` (``i_spill_caught``)
       - Ring near, with the read position under 64 blocks behind the block
         of the last packed record (spill notes), 1 in reset
     * - ``o_epoch``
       - pool B to ``adm_s2l`` (``i_pool_epoch``) and the spill unit
         (``i_pb_epoch``)
       - Epoch of the class list, toggled by the join
     * - ``o_pb_join``
       - spill unit to pool B (``i_join``)
       - One-cycle join request, on the ungated clock

Spill unit and pool B reservations
  ``o_pb_resv`` is the spill unit's reservation for outstanding refill reads,
  counted in cells, less the cells already written from them. Pool B subtracts
  it in ``o_avail_cells``. ``o_main_cells`` of pool B reaches the spill unit
  as ``i_pb_main_cells``.

PFC and the schedulers
  ``o_local_pause`` and ``o_span_pause`` are in class terms. A class is paused
  while any received priority that maps to it has a running timer. The map is
  the PCP map of the receive port of the direction that the paused transmit
  port carries (the span map for local TX, the local map for span TX). XOFF
  vectors from admission are translated the same way into priority enable bits
  (the local map for PFC sent on local TX, the span map for span TX).

Micro-architecture
------------------

PFC receive and timers
  The port inputs are registered and parsed in the next stage. The frame type
  (data, MAC control, PFC, or the dropped tail of a giant) is fixed at the
  first beat, and data beats reach admission two cycles after the port.

  Each port has eight 18-bit timers, one per received priority. A phase
  accumulator with a 10-bit fraction adds ``quanta_step`` shifted by the rate,
  and its carry is the quantum tick. A rate change rescales every running
  local timer in one cycle (a left shift going faster, a right shift rounding
  up going slower). The class pause vector is formed from the timers' next
  values, so the pause reaches the scheduler three cycles after the PFC
  frame's ``tlast``.

PFC transmit
  The generator remembers the vector it last advertised and requests a frame
  on a change or at refresh expiry. The frame is built in the cycle it is
  offered and goes out through a two-entry FIFO, so ``tready`` reaches only
  flops.

  A model of the port at line rate holds back a data frame's first beat until
  less than two cycles of wire time are queued. We do this to keep our own PFC
  frames from building up unseen.

Admission
  The steering stage decides each frame at SOF straight from the input, and
  every beat leaves two cycles later or is discarded. The pool-room test
  subtracts the beats sent and the hand-overs made in the last
  ``AVAIL_LAT`` + 2 cycles, because the pool's count lags and each hand-over
  will take one cell at its join.

  The spill bits, the epochs and the outstanding ring charge sit in the
  steering stage, so both exit tests and a SOF of the same class share one
  cycle. ``i_spill_caught`` and ``i_pool_epoch`` are registered at the input,
  so the hand-over test uses them one cycle late. Counts apply three cycles
  after their event.

  The threshold evaluator has three stages (free space and the global tests,
  the alpha shift and the XON level, then the compare with hysteresis), and
  every class is evaluated from one snapshot. The ``adm_s2l`` headroom is a
  three-stage shift-and-add of ``122,500 = 2^17 - 2^13 - 2^8 - 2^7 + 2^2``.

Cell pools
  Each bank has a 2,048 x 512 data RAM and a 2,048 x 21 link RAM sharing one
  address. The link word holds the next cell, the byte count, ``eof``, ``err``
  and ``hop``.

  A beat's cell is its class tail at SOF and otherwise the cell allocated with
  the previous beat. It takes its link cell from the opposite bank's ready
  queue, or from its own bank when that queue is empty, and is pushed into its
  bank's eight-entry write queue. A read owns a bank in every cycle it reads
  it, and the queue head writes in the others. The head takes the bank anyway
  when the queue holds seven entries or the head has waited two cycles. Every
  EOF enters a 32-entry append FIFO with both banks' push counts and is
  appended once both banks have written that far.

  Each bank's 2,048-bit free bitmap is searched in two stages (a group of 64,
  then the lowest free bit) into a four-entry ready queue. The search avoids
  the two groups searched in the last two cycles, so every search finds a
  cell. An errored writer-0 frame's cells drain back one a cycle from a
  144-entry record of its allocations.

  A frame table indexed by a frame's first cell holds its byte length and the
  next frame's first cell. Per-class flops hold the head and next frames, so
  the scheduler sees each head frame's length and a class can be read back to
  back. The reader's next address comes from the link RAM output through a
  3:1 multiplexer, which is the critical loop of the pool.

Side runs and the join (pool B)
  Each class keeps a second pre-allocated empty cell, its side tail, reset to
  a constant cell like its main tail. It also keeps the run head, which is the
  side tail as it was at reset or at the last join. A writer-0 frame whose
  ``epoch`` differs from the class's list epoch starts at the side tail, and
  the side tail moves at its EOF beat as the main tail does. Its EOF enters
  the append FIFO marked as a side frame. When it leaves the FIFO it is
  counted in the class's side run (a frame count, and the length and
  successor of its first good frame) and the reader is not told. An errored
  side frame is released and leaves the side tail where it was.

  The side run holds a frame while the side tail differs from the run head or
  a side frame is open. This test sees a frame that has ended and is still in
  the append FIFO, which the run's counts do not yet show.

  The join of class ``c`` is taken in a cycle after ``i_join[c]`` in which
  writer 0 writes no beat and no writer-1 frame of ``c`` waits in the append
  FIFO (a per-class count). Joins are taken one class a cycle (see the deep
  path notes for the order and the ordering notes for the bound). Writer 1 is
  refused the write port in that cycle. If the side run holds a frame, the
  join:

  - writes the link word of the main tail cell ``T`` alone (no data), with the
    run head as its next cell, ``eof`` clear and the new ``hop`` bit set;
  - makes the side tail the main tail, and takes the cell allocated in that
    cycle as the new side tail and run head;
  - adds ``T`` to the class's cells and sets the class's hop mark to ``T``;
  - pushes a join entry into the append FIFO, behind every EOF written so far.

  In every case the list epoch toggles. An empty side run needs nothing else,
  and the cell stays allocated only when a hop cell was written. When the join
  entry leaves the FIFO, every side EOF that entered before it is in the run,
  and the run's frames are appended in one step (the frame count and the
  reader's table count grow by the run's length). A frame whose EOF entered
  after the join entry was written on the merged tail and is appended
  normally.

  The hop cell's frame table entry carries the length and successor of the
  first good frame after ``T``, so the reader and ``o_head_bytes`` see that
  frame at ``T``. The entry is written at the append of that frame. This is
  the run's first good frame when the join entry leaves the FIFO, or the next
  good append of the class when the run has no good frame. Until then the hop
  mark stays on the class and ``T`` is not visible. An errored frame that was
  open at the join therefore leaves the mark for the next good frame of the
  class, which is written at the merged tail.

  Each join takes one free cell that no admission test saw. Pool B reserves
  that cell in ``o_avail_cells`` from the first SOF beat of a side run until
  its join. Admission counts that SOF beat twice among the beats in flight
  until the reservation shows, so the cell is always free when the join is
  taken.

  The reader reads a hop cell like any other and releases it. Because its
  ``eof`` is clear, the next address is its link as inside a frame, so the
  critical loop is unchanged. The output stage drops the hop cell's beat and
  marks the next beat as SOF. Each join costs one read slot.

  Pool B conservation counts free cells, cells in lists, side runs and frames
  being written, the eight main tails, the eight side tails and cells being
  read. Side-run cells count in ``o_class_cells``, so a class that fills its
  share during a hand-over spills again by the normal entry rule, and
  writer-0 side frames take the ingress reservation like any writer-0 frame.
  Refill limits, the per-class guarantee and drain-through use
  ``o_main_cells`` instead, because the side run cannot drain before the
  join and the join waits for refill.

Schedulers
  The choice of class is registered every cycle and rechecked against the
  current pause and ready vectors before it is handed to the pool. Strict
  classes go first (highest class number), and the rest share by deficit round
  robin. The DRR turn stays on a class while it is eligible with a
  non-negative deficit. When no eligible class has credit, every eligible DRR
  class adds its quantum in one cycle. A frame's length is charged when its
  last beat returns.

  The transmit FIFO has 16 beats. ``o_rd_en`` reserves room for every read
  issued in the last ``POOL_RD_LAT`` + 1 cycles, and a frame starts on the
  port once its EOF or four of its beats are in the FIFO. The queued wire time
  is counted in sixteenths of a byte from each commit (head frame length plus
  24 bytes) and from every PFC frame of our own, and drained at the port rate.

Spill unit
  Staging is a 256 x 1,024 single-port RAM holding two beats a word, with a
  descriptor FIFO. An errored frame is discarded by rolling the write pointer
  back. Each descriptor keeps its frame's epoch.

  The packer handles each staged frame whole, by drain-through, by a drop for
  want of a segment, or by packing it. It records each class's epoch boundary
  (block number and lane of the first record whose epoch differs from the
  unit's own epoch of the class) and the record-start map of the block holding
  it. The refill engine stops at the boundary while the class's hand-over has
  not joined. Each pool B test subtracts the unit's own reservations of the
  last ``AVAIL_LAT`` + 2 cycles from ``i_pb_avail``.

  The join request of a class is raised in one cycle once the unit holds no
  frame of its own epoch of the class. That means none staged or arriving
  (per-class counts of staged frames by epoch), none in the packer or open on
  writer 1, none in the ring up to the epoch boundary (or up to the last
  packed record when there is none), and none in a read or the unpacker.
  Neither the near bit nor the exact caught-up bit is used.

  Records are placed in 8-lane groups at the class's lane offset and written
  row by row into a 32 x 512 block store. The write engine reads a block back,
  puts the block header in lane 0, and issues the burst with one ``AWID``. The
  committed pointer moves on ``BRESP``. The segment free list is a counter of
  never-used segments plus a FIFO of freed ones, so reset needs no RAM walk,
  and the successor table is a single-port RAM.

  Refill issues at most one read every four cycles in round robin. The tracker
  has 64 tags, per-class tag lists linked through the tags and a landing
  buffer of four single-port banks. The unpacker keeps per-class parse state
  and a partial cell, and delimits records in a bad block with the start maps.

  Only the clock-gate enable, ``o_ret``, ``o_pb_join`` and ``o_evt`` run on
  the ungated clock, and the enable is forced high in reset. ``o_pb_join``
  must be on the ungated clock because the enable can fall in the cycle after
  the request, which would leave the request high.

Registers
  Every counter is a 64-bit word in one 288-word register file (three 128x64
  macros) plus a 9-bit or 16-bit delta in flops that takes its events, each
  delta on its own gated clock. A four-stage fold pipeline with forwarding
  adds deltas to words, driven by a sweep over the slots, and a counter read
  is a fold whose sum is the read data. Counter reads therefore take four
  wait states and every other access one, whatever the traffic.

  Live bits, reset and cleared together, make a counter read 0 until it is
  next written, so neither reset nor a clear of every counter sweeps the RAM.
