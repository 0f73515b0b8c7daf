Deep path (spill unit)
----------------------

The spill unit takes frames of spilling classes from ``adm_s2l``, packs them
into per-class rings of 256-byte blocks in HBM, reads the rings back and
appends their frames to pool B through writer 1. Each class's ring is a chain
of 64 KiB segments taken from one free list. Frames of one class leave the unit
in the order they entered it. Frames of different classes may interleave on
every interface, including writer 1, where cells of different classes can
alternate while the frames of one class never do.

The unit is built from these parts in ``rtl/spill``.

.. list-table::
   :header-rows: 1

   * - Module
     - Part
   * - ``gtm_spill_stage``
     - Staging, a store-and-forward FIFO that drops errored frames
   * - ``gtm_spill_pack``
     - The packer, which dispatches staged frames, turns them into records and
       records into blocks, and keeps one partial block per class in a block
       store
   * - ``gtm_spill_seg``
     - The segment manager, with the free list, the successor table and
       segment release
   * - ``gtm_spill_wr``
     - The write engine, with AXI writes, commit and the failed-write list
   * - ``gtm_spill_rd``
     - The refill engine, with AXI reads, pool B reservations and the pool B
       free count less the unit's own recent claims
   * - ``gtm_spill_trk``
     - The tracker, with 64 tags, the landing buffer and the per-class release
       order
   * - ``gtm_spill_unpack``, ``gtm_spill_unpack_check``
     - The unpacker, which turns blocks back into cells, with the block and
       record header checks of each burst
   * - ``gtm_spill_hand``
     - The hand-over logic, with the caught-up flags, the refill read limits
       and the join request
   * - ``gtm_spill_w1``
     - The writer 1 select between drain-through frames and refilled cells
   * - ``gtm_spill_ret``
     - The charge return to ``adm_s2l`` and the event outputs

Normal operation
~~~~~~~~~~~~~~~~

A frame enters staging beat by beat. A frame with ``err`` set at ``eof`` is
discarded there and leaves no trace (no record, no charge return, no event).
A good frame is offered to the packer once its ``eof`` beat is stored, so
frames are handled whole, in the order their ``eof`` arrived.

For each staged frame the packer decides one of:

- drain-through, when the class's ring is caught up and pool B can take the
  frame (see leaving spill mode);
- a drop, when the record needs a new segment and none is free;
- otherwise a record appended to the class's partial block.

A staged frame never waits for its class.

A record is an 8-byte record header followed by the frame's bytes, padded with
zero bytes to a multiple of 8. Records of one class are packed end to end
through lanes 1 to 31 of the class's blocks (a lane is 8 bytes), so a record
can cross any number of block and segment boundaries. A record takes
``record_bytes(len)`` = ``8 + roundup8(len)`` bytes, which is exactly the
charge ``adm_s2l`` counts for it.

A block is written to HBM when its last lane is filled, as one 256-byte burst.
The class's committed pointer moves when the burst's ``BRESP`` returns, to the
end of the last record that ends in that block or before it. Refill never reads
past the committed pointer.

Refill reads a class's blocks in ring order, up to the committed pointer, and
the unpacker delivers every record of the class in order as a frame on pool B
writer 1, with the class, the length from the record header and ``err`` clear,
unless a read error touched it.

Charge return
~~~~~~~~~~~~~

``o_ret`` carries one return for every frame appended through writer 1 and
for every drop. It is registered on the ungated clock and is forced to zero
while ``i_rst_n`` is low, including the first cycle of a reset.

- Append. One cycle after ``i_pb_append`` pulses, ``o_ret`` returns
  ``record_bytes(i_pb_append.bytes)`` for ``i_pb_append.cls`` with ``drop``
  clear. This covers refilled frames, frames delivered with ``err`` set and
  drain-through frames.
- Segment drop. ``record_bytes(len)`` with ``drop`` set, once per dropped
  frame.
- Skipped lanes. The number of skipped lanes times 8 with ``drop`` set, once
  for every burst in which lanes were skipped (see read errors).

An append always goes first. A drop return waits in a queue for a cycle without
an append. Once a class is caught up and none of its frames is in staging or
on writer 1, the charges returned for it equal the charges sent to the unit
for its good frames.

HBM format
~~~~~~~~~~

Addresses and segments
  Segment ``s`` (0 to ``seg_count`` − 1) covers ``hbm_base + s × 65,536`` to
  the next 64 KiB. Block ``b`` (0 to 255) of a segment is at
  ``hbm_base + s × 65,536 + b × 256``. After reset the free list hands out
  segments 0, 1, 2 and so on in order, and once every segment has been used, in
  the order they were freed. ``hbm_base`` must not change while any ring
  holds data, and ``seg_count`` must not drop below a segment taken since
  reset. The register block refuses both writes (register map section).

Ring position
  Each class counts its blocks from 0 after reset (its block number). Block
  number ``n`` lies in the class's ``(n / 256)``-th segment of its chain, at
  block ``n mod 256`` of that segment. A class takes its first segment with its
  first record, and a new one when a record first needs a lane past block 255.
  It keeps its newest segment even when its ring is empty, so every class that
  has spilled holds one segment.

Segment release
  A segment returns to the free list when the unpacker has finished the last
  lane of its block 255 and the refill engine has looked up its successor.
  Until then the class may still write the successor link into the table entry
  of that segment.

Segment count
  The area must hold at least 9 segments (``NUM_CLASSES`` + 1), and the
  register block refuses a smaller ``seg_count``. We count what a class can
  hold while it waits for a segment:

  - its newest segment, which it keeps even with its ring empty, so eight
    spilling classes can hold eight segments for good;
  - the segment its reads are in, which is only released once its successor
    has been looked up, so a class whose only segment is full frees nothing
    until it takes another one;
  - no further segment for its partial block (kept in the block store), its
    epoch boundary (a ring position) or its side run (in pool B).

  The free list holds one segment ready for whichever class asks first, and
  it belongs to no class. A class that holds two segments or more frees the
  oldest once its reads have passed it, which needs pool B room but no new
  segment. With 9 segments, therefore, either a segment is free or ready, or
  some class holds two and will free one, so every class keeps making progress.
  With 8, each of the eight classes can fill its only segment, and every later
  spilled frame is dropped for good (``seg_drop``), which is the hang of a
  single segment repeated for every class. An area this small drops spilled
  frames whenever the classes hold more data than it has room for, and each
  drop is counted and returned as a charge.

Block layout
  Lane 0 (bytes 0 to 7, ``wdata[63:0]`` of the first beat) is the block
  header. Lanes 1 to 31 hold the record stream. Byte ``i`` of a lane is bits
  ``8i+7:8i``.

.. list-table:: Block header
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 2:0
     - class
     - ring class
   * - 10:3
     - sequence
     - block number mod 256
   * - 15:11
     - first
     - lane (1 to 31) of the first record header in the block, 0 if none
   * - 46:16
     - previous map
     - bit ``i`` − 1 set if a record header starts at lane ``i`` of the
       class's previous block (0 for block number 0)
   * - 63:47
     - check
     - ``h[16:0] ^ h[33:17] ^ {4'b0, h[46:34]} ^ 17'h15A5A``

.. list-table:: Record header
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 13:0
     - length
     - client bytes, 60 to 9,212
   * - 16:14
     - class
     - ring class
   * - 17
     - error
     - 0 (errored frames never reach HBM)
   * - 47:18
     - reserved
     - 0
   * - 63:48
     - check
     - ``h[15:0] ^ h[31:16] ^ h[47:32] ^ 16'hA5C3``

A block header is good when its check matches and its class and sequence are
the expected ones. A record header is good when its check matches, its class is
the ring class and its length lies in 60 to 9,212. Lanes of a written block
past its last record are unspecified. A flushed block's previous map and first
field describe the records placed up to the flush.

Bursts
  Every write is ``AWID`` 0, ``AWLEN`` 3, ``AWSIZE`` 6, ``AWBURST`` INCR, all
  ``WSTRB`` bits set, and always the whole 256-byte block. Every read is the
  same shape with ``ARID`` set to a free tag (0 to 63). ``o_hbm_bready`` and
  ``o_hbm_rready`` are high whenever ``i_rst_n`` is high.

Flush and rewrite
~~~~~~~~~~~~~~~~~

A class's partial block holds records that are not yet in HBM. It is written
out partly filled (a flush) in two cases:

- the class has had no new record for ``flush_cycles`` cycles;
- at once, when every committed lane of the class has been read, no write of
  the class is in flight, and no frame of the class is in staging.

A flush writes the whole block as it stands, commits the records in it at its
``BRESP`` and leaves the block in the block store. New records of the class
keep filling it, and the block is written again, whole, when it fills or at the
next flush. HBM can therefore see several writes of one block address, each
agreeing with the previous one below its committed end. Refill reads such a
block again and parses it only from where the previous read stopped.

Refill
~~~~~~

A round robin over the classes issues one read at a time, at most one every
four cycles. A read covers the lanes of one block from the class's read
position to the committed pointer, the class's epoch boundary while its
hand-over has not joined, or the block's end. A class is eligible only while
all of these hold:

- its read position is below its committed pointer, and below its epoch
  boundary while the hand-over has not joined, so no read covers zero lanes;
- a tag is free (at most 64 reads are outstanding);
- ``cells + resv < max(REFILL_CELLS[c], 152)``, where ``cells`` is
  ``i_pb_main_cells[c]`` and ``resv`` the class's own outstanding
  reservation (the register block accepts only targets of 448 or more, so at
  the block's ports the limit is ``REFILL_CELLS[c]``);
- the pool B rule, which holds when the class is inside its guarantee
  (``cells + resv + 8 ≤ G[c]``, see below), or when ``avail ≥ 13`` and local
  TX does not pause the class (``i_tx_paused[c]`` clear).

``cells`` counts the class list alone. The side run of a class that is handing
over cannot be read before the join, and the join waits for the class's refill,
so counting the side run here could stop refill for good. ``avail`` is
``i_pb_avail`` less every reservation the unit made in the last ``AVAIL_LAT`` +
2 cycles (8 cells for each read issued, ``ceil(len/64)`` for each drain-through
frame started, and each guarantee claimed), because ``o_pb_resv`` reaches
``i_pb_avail`` that late. A refill read and a drain-through frame can start in
one cycle, so the drain-through test keeps room for a read as well.

Every read reserves ``BLOCK_CELLS`` = 8 cells, the most cells one block can
complete. The reservation is released cell by cell as writer 1 takes the cells
and the rest when the burst has been unpacked. ``o_pb_resv`` is, two cycles
late, the sum over classes of the reservations of outstanding reads and of
drain-through frames, plus the unused guarantee ``max(0, G[c] − cells − resv)``
of every class whose ring is not caught up, with ``cells`` the class list
alone.

The two class conditions are registered, so they are one cycle old at the
pick. That is safe because a class's ``cells + resv`` only grows through its
own reads, and the four-cycle spacing lets each read reach the registers
before the next pick. The pool B rule is taken in the cycle of the pick. The
read reaches the tracker and the address queue one cycle after the pick, so
``ARVALID`` rises two cycles after it at the earliest.

Refill target
  Because reads reserve eight cells whatever they carry, one class can keep at
  most ``ceil((REFILL_CELLS[c] − cells) / 8)`` reads in flight. The smallest
  target the register block accepts is 448 cells, sized so that one class
  refilling alone keeps up with line rate at 500 ns reads and 20% AXI
  backpressure, for any frame mix:

  - A record takes ``8 + roundup8(len)`` bytes, never more than the frame's
    ``len + 24`` wire bytes, so at 100 Gb/s a class needs at most 12.5 GB/s
    of record lanes, one 248-byte block every 19.84 ns (7.94 cycles). Jumbo
    frames come closest to this.
  - A read holds its eight cells from its pick until its burst is unpacked:
    the 500 ns read latency, then 2 cycles to ``ARVALID``, waits on
    ``ARREADY``, four R beats with 20% gaps behind other bursts on the R
    channel, landing, in-order release, unpacking and writer 1. We allow
    200 ns for all but the read latency, so 700 ns over 19.84 ns needs 36
    reads (288 cells) in flight.
  - ``cells`` holds the frame that writer 1 has completed and local TX is
    reading, up to one maximum frame (144 cells), because local TX starts a
    frame only once it is complete. Writer 1 meanwhile adds cells of the next
    frame at up to 0.49 a cycle, and from the last cell's write to the
    dequeue (the append, ``o_class_ready`` and the scheduler) we allow 30
    cycles, so 16 cells more.

  With 160 cells in pool B the 36th read is issued at 160 + 280 = 440 cells,
  below 448. In the spill bench (``refill_alone_9212``, local TX modelled at
  0.5 cells a cycle) one class kept up with line rate at 416 cells and fell
  just short at 400, so 448 leaves four reads (about 80 ns) over the least
  target that passed there. The reset value of 480 gives 40 reads.

Per-class guarantee
  Each class whose ring is not caught up keeps cells of pool B for its own
  refill, at most 152 (``MAX_FRAME_CELLS`` plus one block). The guarantee is
  fixed when the ring first takes data, that is in the first cycle in which
  the class is not caught up:

  ``G[c] = min(152, cells + resv + max(0, avail − RESERVE_CELLS − 10))``

  The class's own cells and reservations count towards it. When they are
  released the unused guarantee grows by the same amount, which leaves
  ``avail`` unchanged, so a class that spills with 152 cells or more in pool
  B still keeps a full guarantee. Only free cells beyond ``RESERVE_CELLS``
  and 10 more in the unit's view can be added. ``RESERVE_CELLS`` is the room
  admission needs for a frame to pool B while a class spills, and the floor of
  ``RESERVE_CELLS`` counts the claims that admission and the spill unit can
  make without seeing each other when pool B starts the window at that room
  (register map). With more room, admission can also send up to five one-beat
  frames, each with a join cell, ahead of its maximum frame in the same
  window, and those 10 cells must not be claimed by a guarantee as well. One
  class claims in a cycle, and a claim is taken off ``avail`` like a read, so
  two claims never count the same cells. ``G[c]`` then holds until the ring is
  caught up again.

  Pool B's free cells less every reservation (its ``o_avail_cells``, in which
  the unused guarantees are part of ``o_pb_resv``) are therefore zero or more
  on every cycle (review cases R5 and M4). The top level asserts this, and the
  testbench binds the same property into pool B. A read inside
  the guarantee needs no ``avail`` test,
  because it only turns 8 cells of the class's own unused guarantee into a
  read reservation. A class that starts spilling while pool B is held by
  other classes gets a smaller guarantee, or none, and refills under the
  ``avail`` rule until its ring is caught up.

  The guarantee is what a class needs to make progress (one maximum frame and
  one block), not what it needs for line rate, which is the refill target
  above. ``SPILL_CELLS[c]`` must lie above the refill limit, because refill
  and drain-through fill pool B up to that limit, and a class whose refilled
  cells reach its spill threshold enters spill mode again at its next SOF.

  A class that spills by the pool-low part of the entry rule finds no cells
  beyond ``RESERVE_CELLS`` and gets a guarantee of its own cells only. While
  local TX pauses a class (``i_tx_paused[c]``, the local pause state that
  ``PAUSE.local_pause`` shows), the class therefore reads only inside its
  guarantee and drains nothing through, because cells it took beyond its
  guarantee would stay in pool B for the whole pause. Paused classes cannot
  take the free cells that a class which is not paused refills from, and
  they cannot take the cells guaranteed to it.

Tracker and unpacker
~~~~~~~~~~~~~~~~~~~~

Read data may return in any order across tags. Each class releases only its
oldest outstanding burst, once all four beats have landed, and the unpacker
takes released bursts round robin over classes. While it unpacks one burst it
loads the next, which for the same class is the burst after the head, taken
only when it landed without error and with a good header and its block is not
recorded as a failed write. The tracker looks up the failed-write list and
range for the two oldest bursts of each class, one cycle behind the list. It keeps a parse
state and a partly filled cell per class, so it switches class at every burst.
A tag is free again when its burst has been unpacked.

Read data is registered before the tag table is looked up, so a beat counts
as landed one cycle after its handshake. The two oldest bursts of each class
are kept in registers, which is what the unpacker sees, and the tag table is
read only for the third burst of a class when its head is done. The unpacker
checks every lane of a burst as a record header when the burst starts and
keeps the results for the steps that follow.

Leaving spill mode
~~~~~~~~~~~~~~~~~~

A class leaves spill mode by a hand-over, which needs no gap in its traffic.
Once its ring is near (``o_caught_up``, defined below), ``adm_s2l`` clears the
spill bit at the class's next SOF and sends that frame and every later one to
pool B writer 0. Frames of the class still in the spill unit at that moment are
drained through writer 1 as before, while writer 0 builds a side run of the
class in pool B that the reader cannot see. When the last of the older frames
has been written, the side run joins the end of the class list in one step.

Caught up
  A class's ring is caught up when its read position equals the end of its
  last packed record, no read of the class is outstanding, no write of the
  class is pending, its partial block has no unwritten record and the unpacker
  holds no part of a frame of the class. Frames of the class in staging do not
  count. Drain-through needs this condition.

  Under steady load the ring is never caught up, because every frame that
  arrives meanwhile is packed and is read back only a write and a read latency
  later. ``o_caught_up[c]`` is therefore set while the ring is near, which is
  while the class's read position is less than 64 blocks behind the block of
  its last packed record. It is registered and is 1 in reset. The 64 blocks
  (16 KiB) cover the steady lag at line rate with a 500 ns write and a 500 ns
  read (12.5 KB). Order does not depend on this bit, because the join waits
  for every older frame in any case. It only keeps the side run short. With
  128 blocks (59ae1ca) the side run grew past the class's spill threshold in
  the ``handover_exit_*`` runs and the class spilled again after the exit.

Epochs
  Every class has an epoch bit in three places. ``adm_s2l`` toggles its copy
  (``o_spill_epoch[c]``) at every hand-over, and every frame it steers carries
  the value after that toggle in ``epoch`` on each beat. Pool B keeps the epoch
  of the class list (pool B's ``o_epoch[c]``, seen here as ``i_pb_epoch[c]``),
  and the spill unit keeps the epoch of the frames it may still hand to
  writer 1. Frames of the older epoch are the
  ones steered to the spill unit before the hand-over. At most two epochs of a
  class are live at once, because a hand-over starts only when pool B's epoch
  equals admission's.

Hand-over bound
  The bound is 2 cycles. If ``o_caught_up[c]`` first shows the ring near in
  cycle ``k``, the spill bit is cleared by the first SOF of the class in cycle
  ``k+1`` or later (2 cycles after the near condition itself holds), unless
  the entry rule fires at that SOF, the previous hand-over of the class has
  not joined, the room test with the join cell fails, or the SOF is dropped.
  The ring reaches the near condition under sustained line-rate input only
  when the class may keep enough reads in flight, which every accepted
  ``REFILL_CELLS[c]`` allows (refill target above).
  ``o_spill_mode`` falls one cycle after that SOF.

Staged frames of the class
  Frames of the older epoch that are still in staging drain through writer 1
  whenever the ring is exactly caught up and pool B has room by the rule below.
  Otherwise they are packed into the ring, which only delays the join. A staged
  frame never waits, so frames of other classes never wait behind it. A frame
  drains through when all of these hold:

  - the ring of its class is caught up as defined above (the exact
    condition, which sees the packer's placement of the previous frame in
    the same cycle), never the near bit ``o_caught_up``;
  - its epoch equals ``i_pb_epoch`` of its class;
  - ``cells + resv + ceil(len/64) ≤ max(REFILL_CELLS[c], 152)`` and
    ``avail ≥ ceil(len/64) + 13``, with ``cells`` and ``avail`` as in the
    refill rule (8 of the 13 cells are for a read issued in the same cycle,
    and 5 cover the two lags of row L3: 2 dequeued cells shown free before
    ``o_pb_resv`` takes them back and 3 writer-1 cells counted used before it
    releases them);
  - local TX does not pause its class (``i_tx_paused[c]`` clear).

  It reserves all its ``ceil(len/64)`` cells in the cycle it is dispatched,
  ahead of its SOF on writer 1, and the reservation falls by one for each
  cell writer 1 takes. Its ring is caught up, so the class holds no unused
  guarantee, and ``o_pb_resv`` rises in one step by the frame's cells less any
  that writer 1 has already taken. Its charge is returned at its append like
  any refilled frame.

Join request
  The spill unit raises ``o_pb_join[c]`` for one cycle when its own epoch of
  the class differs from ``i_adm_epoch[c]`` and it holds no frame of its own
  epoch. That means none in staging (counting a SOF beat on ``i_in`` in the
  same cycle), none in the ring up to the epoch boundary, none in a read or in
  the unpacker, and none open on writer 1. It then takes admission's epoch as
  its own. The request is registered on the ungated clock. The last older frame
  must have had its EOF beat taken by writer 1, but it need not have been
  appended, because pool B appends in the order of EOF beats and the join
  follows them.

Writer 1 gate
  The drain-through path and the unpacker start a frame on writer 1 only when
  its epoch equals ``i_pb_epoch`` of its class, so a frame of a newer epoch
  reaches pool B only after the join. For the unpacker the gate sits at read
  issue. No read of a class is issued between its join request and the join,
  and reads before the request stop at the boundary, so every burst the
  unpacker takes is of the epoch of its class list, which is then the unit's
  own epoch. Its beats carry that epoch.

  Writer 1 never finds its class's main tail held by writer 0 either. A
  writer-0 frame of the class on the main tail came through admission before
  any frame that can follow it on writer 1, and staging holds that frame until
  its EOF, so the writer-0 frame has ended in pool B first. ``i_pb_ready`` is
  therefore low only for the write port.

Re-entry during the hand-over
  A class that meets the entry rule again before its side run has joined
  spills again, and its new frames carry the newer epoch. Their charge keeps
  the outstanding ring charge above zero, so the join cannot be conditioned on
  that charge. It is conditioned on the older epoch instead. A staged frame of
  the newer epoch fails the epoch test and is packed. The packer records the
  ring position of the first record whose epoch differs from the unit's own
  epoch of the class (the epoch boundary). The test is against the unit's
  epoch, not the previous record's, because an epoch can pass without leaving
  a record (every frame drained through). While ``i_pb_epoch`` differs from
  the epoch of the records after the boundary, refill reads of the class stop
  at the boundary, exactly as they stop at the committed pointer, so the
  unpacker never holds a record of the newer epoch before the join. After the
  join the next read starts at the boundary, and a block read up to it is read
  again from there.

  The boundary is always a record start, so a skip run ends there. The last
  block read before the join is the block that holds the boundary, or the
  block before it when the boundary is lane 1. The header that repeats its
  record starts lies past the boundary and cannot be read before the join, so
  the packer keeps those starts itself. It takes them when it places the first
  record of the newer epoch, and they are used while reads stop at the
  boundary.

Join in pool B
  Pool B takes at most one join a cycle, in a cycle with no writer-0 beat, and
  takes the write port from writer 1 in that cycle. Pending joins are taken in
  round-robin order from the class after the last one joined. A span MAC that
  keeps the receive rule of the interface specification delivers at most two
  beats in any three cycles, and neither PFC receive nor admission adds a
  beat, so writer 0 is idle at least once in every three cycles. A join also
  waits until every writer-1 frame of its class that has ended is appended,
  which takes at most 24 cycles, and the round robin then takes it within 24
  more (three for each of the eight classes). A join is therefore taken at
  most 48 cycles after its request. Traffic that breaks the receive rule
  (named in the interface specification) can delay a join beyond that. It is described under the cell pools in the design notes. The join
  never searches a RAM and needs one link write. The frame table entry it
  implies is written later, at an append.

Power after the hand-over
  The clock-gate enable stays high while the spill unit's epoch of any class
  differs from admission's. Once the join has been requested, with no spill bit
  set and nothing live, the enable falls.

``adm_s2l`` also clears the spill bit without a SOF, and without a hand-over,
in any cycle in which the outstanding ring charge of the class is zero and no
spilled frame of the class is open or just ended (see the admission notes).
This covers a class whose traffic stops while it spills.

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - Event
     - Outcome
     - Counted
   * - Errored frame in staging
     - Discarded, no charge return
     - nothing
   * - Record needs a segment and none is free
     - Frame dropped, ``o_ret`` with ``drop``
     - ``seg_drop``, one per frame
   * - ``BRESP`` ``SLVERR`` or ``DECERR``
     - Commit proceeds, block recorded as a failed write
     - ``wr_err``
   * - ``RRESP`` ``SLVERR`` or ``DECERR`` on any beat of a burst
     - Block is bad
     - ``rd_err``, one per burst
   * - Block header fails, or block recorded as a failed write
     - Block is bad
     - nothing more
   * - Record with a good header and a byte in a bad block
     - Delivered with ``err`` set and its own length
     - ``hbm_err``
   * - Record whose header lies in a bad block, record starts known
     - Delivered with ``err`` set (see below)
     - ``hbm_err``
   * - Record header in a bad block with no known record starts, a record
       header that fails in a good block, or the lanes after a record cut
       short (see below)
     - Lanes skipped to the next known record start, ``o_ret`` with ``drop``
       for the skipped lanes
     - ``lost``, one per run of skipped lanes when it ends, bytes = lanes × 8,
       saturating at 16,383

A record whose header lies in a bad block is delivered with ``err`` set even
when all of its bytes lie in the next block, as with a header in lane 31.

Record starts of a bad block
  The record starts of block ``n`` come from the packer while it is still
  filling block ``n`` or ``n + 1``, including an empty block ``n + 1``, or
  while block ``n`` is the last block read before the class's epoch boundary.
  Otherwise they come from the previous map in the header of block ``n + 1``,
  once that burst has landed with no error response and a good header, and
  only if block ``n + 1`` is neither in the failed-write list nor in the
  class's range. The header of a block in the list or the range may be a
  stale copy that passes its check, so no field of it is used, neither its
  first field nor its previous map. This applies only to headers read from
  HBM. The packer's starts are always used.

  A bad block whose starts are not yet known waits, and the unpacker serves
  other classes, while the class's next burst is still landing or block
  ``n + 1`` has been filled. Such a block ``n + 1`` is always read before the
  join, because the only block whose successor is not is the last block
  before the boundary, and its starts are known. When block ``n + 1`` has
  landed and gives no starts, the starts of block ``n`` stay unknown and the
  records whose headers lie in it are skipped. Two bad blocks in a row
  therefore lose the records whose headers lie in the first, unless the
  packer holds its starts. Here the second block is one read with an error
  response, with a failed header, or recorded as a failed write.

  With the starts known, a header in the bad block whose check passes and
  whose length ends exactly at the next known start is used, so the frame
  keeps its length. Any other record starting in the bad block is delimited
  by the starts alone. It runs to the next known start (a later start in the
  same block, the first field of a later good block, the map of a later bad
  block, or the end of a read that stopped at the committed pointer or at the
  epoch boundary, also where that lies at the end of the block) and is
  delivered with ``err`` set and a length of 8 × (its lanes − 1), which is
  the frame's length rounded up to a multiple of 8, or 9,212 for a record of
  1,153 lanes. Its charge at append is therefore still the record's charge.

  Where the header's length reaches the end of its block or runs past it, and
  the burst holds no later known start and does not stop at the committed
  pointer or the epoch boundary, the start that decides the fit lies in a
  later burst of the class. The unpacker then reads the record as one
  delimited by the starts and keeps the header's length beside it. When the
  record ends at the next known start with exactly the lanes of that length,
  the frame is delivered with the header's length, and otherwise with
  8 × (its lanes − 1). A stale header in a failed-write block therefore never
  sets the length of a record that runs over the blocks after it.

  A record delimited by the starts alone is cut short in two cases, so that
  it never takes in the records after it:

  - at the first lane of a later bad block whose starts are unknown, where it
    is delivered with ``err`` set and the lanes it has taken (8 × (lanes − 1)
    bytes, or 9,212 for 1,153 lanes);
  - after 1,153 lanes, a maximum record, with ``err`` set and 9,212 bytes,
    except where the next known start lies exactly there.

  A record cut short is never delivered with its header's length.

  The lanes from the cut to the next known start are skipped. The delivered
  part is charged at its append and the skipped lanes as a drop, so together
  they return the charge of every lane.

Skipping
  A skip ends at the next known record start, which includes the epoch
  boundary, or at the end of a read that stopped at the committed pointer,
  which is always a record boundary. A skip that follows a failed record
  header never ends on that header's lane, even when the lane is a known
  start (the first field of a good block). It then ends at the next known
  start after it, in a later burst of the class if the lane is the last of
  its burst. The skipped lanes and the ``lost`` bytes include that lane. No
  error stops the ring.

Failed writes
  ``o_hbm_bready`` is never held low, whatever the state of the failed-write
  record. Holding it while the record is full could deadlock, because a failed
  block can need a later write of its class to commit before any entry can be
  retired.

  - A failed write that finds a free entry in the list of four is kept exactly,
    as its class, its block number and the lanes its write filled. These are
    all 32 for a full block and the lanes up to its commit lane for a flush.
  - A failed write that finds the list full widens its class's range instead.
    The first such failure sets both ends of the range to its block, a later one
    moves the upper end to its block, and the range keeps the lanes filled by
    the write of its upper block. Every block from the lower to the upper end is
    bad, including blocks between them whose writes succeeded.
  - A list entry is retired when a burst of its block has been unpacked that
    reads up to at least the lanes its write filled.
  - The range is retired when a burst of the class has been unpacked for a
    block past its upper end, or for its upper block reading up to at least the
    lanes that block's write filled. A failure of the class in the cycle that
    its range is retired starts a new range at its own block.

  A full block whose last record runs into the next block commits only up to
  that record's start, and refill chasing the commit pointer can read it in two
  bursts. The failure must stay recorded past the first burst, because the
  second reads lanes that the failed write filled and HBM did not take.

  A block in the list or the range is bad even when its header passes, because
  the memory may hold stale but well-formed data (from before a reset, or an
  earlier flush of the same block).

Power
~~~~~

Everything except the clock-gate enable, ``o_ret``, ``o_pb_join`` and ``o_evt``
runs on a clock from ``gtm_clk_gate``. The enable (``o_clk_en``) is high while
any of these holds:

- ``i_rst_n`` is low;
- any bit of ``i_spill_mode`` is set, or ``i_in_valid`` is high;
- the unit's epoch of any class differs from ``i_adm_epoch``;
- staging holds a beat, the packer holds a frame, an unwritten record or a
  pending write, a segment request is pending, a segment release waits for
  the unpacking of its last block or for the free list, a write awaits its
  response, a read is outstanding or reserved, the unpacker holds part of a
  frame, a drop return is queued, or a ring is not caught up.

A segment whose last block has been unpacked but whose successor has not been
looked up does not hold the enable. The lookup needs a later record of the
class, which can be long in coming (the class may have no traffic, or its
frames may be dropped for want of a segment), and that record runs the clock
until the lookup has released the segment.

Because the enable is forced high in reset, a reset of one cycle reaches every
gated flop. The ``adm_s2l`` rule that the spill bit rises at least one cycle
before the first staged beat means the first beat always finds the clock
running. With no class spilling and the unit empty the enable is low. The unit's
flops run on a clock derived from ``i_clk``, so a testbench must change the
unit's inputs only with nonblocking assignments at the clock edge.

Latencies and counts
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Staging size
     - 256 words of two beats (512 beats), and every frame starts on a word
   * - Staging frames
     - at most 128
   * - ``o_room``
     - high while at least 80 words are free and at most 112 frames are
       staged, and low while ``i_rst_n`` is low
   * - Reads outstanding
     - at most 64, one per tag
   * - Reads and writes issued
     - at most one burst each every four cycles, into a two-entry address
       queue each, so after ``ARREADY`` or ``AWREADY`` has been low two bursts
       can be accepted in consecutive cycles
   * - Writes awaiting a response
     - at most 32
   * - ``o_ret`` after ``i_pb_append``
     - 1 cycle
   * - ``o_evt`` after the event
     - 1 cycle (``rd_err``: 2 cycles after the last beat of the burst)
   * - Failed-write list
     - 4 entries plus one range per class
   * - Reservation per read
     - 8 cells
   * - Per-class guarantee
     - at most 152 cells, fixed when the ring first takes data
   * - Spill bit cleared after the ring is caught up
     - at the first SOF of the class 2 or more cycles later
   * - ``o_pb_join`` after the last older frame's EOF beat on writer 1
     - 1 cycle
   * - Join taken after ``o_pb_join``
     - at most 48 cycles

Room
  ``o_room`` means room for one maximum frame plus 4 beats, the most that can
  reach staging after ``adm_s2l`` samples it. A maximum frame takes 72 words.
  Each beat in flight can start a frame of its own and take a word, and one
  more word covers a first beat waiting for its pair, so 77 words are needed
  and 80 are required. The frame limit leaves 16 descriptors for the frames in
  flight. ``o_room`` is low in reset, so no frame is accepted while staging is
  in reset. A SOF in the first cycle after reset does not need it, because every
  spill bit is clear and pool B is empty then.

Events
  ``refilled`` pulses for every frame appended through writer 1 (a copy of
  ``i_pb_append``, so it includes drain-through frames). ``hbm_err`` pulses
  when a frame with ``err`` set is handed to writer 1. ``lost`` pulses once per
  run of skipped lanes, when the run ends at a known record start or at the
  end of a read that stopped at the committed pointer. A run usually holds one
  frame, and can hold several when several record headers lie in the lanes it
  skips, or only the tail of a record cut short. ``seg_drop`` pulses once per dropped frame.
  ``wr_err`` and ``rd_err`` pulse once per failed write response and per read
  burst with an error response.
