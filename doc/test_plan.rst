Top-level test plan
===================

The top-level testbench drives ``gtm_top`` only through its ports, as the
interface specification describes them, and predicts every transmitted frame
from a transaction-level model written from the same documents. It is a
module-based SystemVerilog bench in Verilator. ``make test-top`` builds it from
``dv/tb/tb.f`` and runs ``dv/tests/top_tests.txt``. The runs of millions of
cycles are kept in ``dv/tests/long_tests.txt`` and run with the same binary
(``scripts/run_tests.sh build/top/Vtb dv/tests/long_tests.txt <logs>``).

Testbench
---------

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Job
   * - ``tb_top``
     - ``dv/tb/tb_top.sv``
     - Clock, reset, the block, the BFMs, the model, test selection and watchdog
   * - MAC receive driver
     - ``dv/bfm/gtm_axis_src.sv``
     - Sends queued frames at 25, 50 or 100 Gb/s, counting 24 bytes of
       preamble, FCS and gap per frame
   * - MAC transmit sink
     - ``dv/bfm/gtm_axis_sink.sv``
     - Paces ``tready`` at the port rate, checks that ``tvalid`` never drops
       inside a frame, that a beat is held until taken and that ``tkeep`` is
       contiguous, and measures throughput
   * - Link partner
     - ``dv/bfm/gtm_link_partner.sv``
     - The far extender (span port, behind the fiber delay of ``SPAN_KM``) or
       the local switch (100 m of cable). It honours our PFC within its own
       response time after the frame arrives through the delay, resumes on
       XON or on timer expiry in its own quanta, sends its own PFC on command
       and flags a pause timer that runs out while our XOFF still holds
   * - APB master
     - ``dv/bfm/gtm_apb_bfm.sv``
     - Read and write tasks that check ``PSLVERR``, and posted writes
   * - HBM slave
     - ``dv/bfm/gtm_hbm_slave.sv``
     - AXI4 slave with latency, backpressure and error injection
   * - Model and scoreboard
     - ``dv/model/gtm_ref_model.sv``
     - Per-class queues of expected frames, pause state, PFC checks and the
       per-cycle invariants
   * - Frames and PFC helpers
     - ``dv/model/gtm_tb_pkg.sv``
     - Frame class, data frame builder, PFC builder and decoder, case file
       reader

Every data frame carries a testbench header after its EtherType (direction,
priority, sequence number, length), so a transmitted frame names its origin and
the scoreboard finds it in its class queue. Frame contents are compared byte
for byte.

The reference PFC frames are built by ``scripts/gen_pfc_cases.py`` with
scapy's class-based flow control layer and stored in
``dv/tests/cases/pfc_frames.hex``. The partners send them as stimulus, and
every PFC frame the block sends is compared with the file's frame of the same
source, enable vector and times. A frame the file lacks is compared with the
testbench builder, which is itself checked against every frame of the file at
the start of each test.

Checks
------

These run in every test.

.. list-table::
   :header-rows: 1

   * - Check
     - How
     - Requirement
   * - Per-class order and exactly-once delivery
     - A transmitted frame must be at the head of its class queue. Lossy
       frames ahead of it count as dropped, a lossless frame ahead of it is an
       error. Every lossless byte in equals every lossless byte out at the end.
       In the HBM error tests a frame may leave with ``tuser`` set and other
       bytes, and lossless frames may be missing. The model counts both, and
       the test matches them against ``HBM_ERR_FRAMES`` and
       ``HBM_LOST_FRAMES``
     - Lossless in-order delivery, invariants 1 and 2
   * - Headroom never overrun
     - ``L2S_TOTAL`` and ``S2L_TOTAL`` (status, sampled every cycle) never
       above ``P``, no ``overrun_drop`` event, the model's count of lossless
       bytes in flight never above ``P`` plus two maximum frames
     - Invariant 4
   * - Pool A conservation at the status
     - Free cells plus charged cells stay within two maximum frames of 4,088
       every cycle, and equal it exactly when idle (``POOL_A_FREE``). Pool B
       shows 4,080 free cells when idle, because it keeps a side tail per
       class (``POOL_B_FREE``)
     - Invariant 3, as far as the ports show it
   * - Cells inside both pools
     - ``gtm_cell_sva``, bound into pool A and pool B from ``dv/formal/sva``:
       free plus used cells equal the pool every cycle, no class has frames of
       both writers between SOF and append, and every frame is appended at
       most 24 cycles after its EOF
     - Invariant 3, one writer per class, append progress
   * - Hand-over inside pool B
     - ``gtm_cell_sva``: every cell is read at most once and by its own
       class, no side-run cell is read before its join, no frame of a later
       hand-over is read ahead of one of an earlier hand-over, no join is
       taken while a writer holds the main tail, and a join is requested once
       a hand-over
     - Invariant 1 across the hand-over, one writer per tail
   * - Pause reaction
     - No frame of a class paused by a received PFC starts later than 32
       cycles after that PFC frame's ``tlast`` and before its time has run out
     - Pause reaction target
   * - PFC content
     - Destination, opcode, source address, padding, length, the pause time,
       and per priority: named with the pause time while its class (through
       the current map) is XOFF, with zero only if the last frame named it
       XOFF, and not named otherwise; a refresh offered no earlier than half
       the pause time less two quanta after the previous frame was offered
     - PFC insertion
   * - XOFF predicted
     - From the model's per-class use, ``T[c]`` and ``S``: a class far above
       its limit for 1,600 cycles must have been sent XOFF, a class far below
       its XON level must have been released
     - Admission thresholds
   * - Partner timers
     - A partner's pause timer must never run out while our XOFF holds
     - PFC refresh (R11)
   * - Stream rules
     - ``tvalid`` held inside a frame, beat stable until taken, ``tkeep``
       contiguous, ready and valid outputs low in reset, receive ``tready``
       high out of reset
     - Interfaces, reset
   * - Counters
     - After each drain, the port, admission and PFC counters are read over
       APB and compared with the model
     - Registers
   * - Ring lanes of one class (failed-write and stale-header tests only)
     - The lane watch (``tb_lane_watch.svh``) tags every 8-byte lane of the
       class's frames with its run, frame and offset, and follows the class's
       HBM writes and responses. A flagged frame must start at its own record,
       hold no lane past it, and have its own length, a length of the same
       lanes, 8 × its lanes (9,212 for 1,152) or a cut at lane 1 of a later
       bad block. Each of its lanes is its own or, where a failed write carried
       the lane, a value HBM held there before. A frame that never arrives must
       have its record header in a failed-write block or between two of them
     - Record starts of a bad block, failed writes

Tests in make test-top
----------------------

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and expectation
     - Covers
   * - ``smoke``
     - A few frames each way on every priority and untagged
     - Basic path, counters, idle state
   * - ``registers``
     - ID, reset values, ``PSLVERR`` on an unmapped address, a read-only
       register, a pause time of 511 and rate code 3, headroom recomputed
       from ``SPAN_KM``
     - Register map
   * - ``apb_back_to_back``
     - Three writes and four reads with no idle cycle between transfers, read
       back
     - APB protocol
   * - ``first_cycle``
     - A frame on each receive port and an APB read of ``ID`` in the first
       cycle after reset, with the conservation check on
     - R8, reset
   * - ``line_rate``
     - 400 frames of 60 to 9,212 bytes (65 bytes included) each way on random
       priorities, 10% untagged, pauses of 500 to 20,000 quanta from both
       partners every 1,000 to 6,000 cycles, throughput and highest use
       printed
     - Lossless target, headroom, order
   * - ``span_pause_xoff``
     - The far end pauses priority 2, pool A fills, the local switch gets
       XOFF, refreshes every 1,024 quanta and one XON, every PFC frame equal
       to scapy's
     - PFC insertion, short-reach headroom
   * - ``lossy_flood``
     - Classes 6 and 7 lossy, both transmit ports slowed to about half by
       holding ``tready`` low in three cycles of four, lossy frames flood:
       lossy drops counted and equal to the model, no lossless drop. The XOFF
       prediction is off here, because the model learns of a lossy drop only
       when a later frame of the class leaves
     - R14
   * - ``bad_frames``
     - Runts, giants (9,213 bytes and longer), errored frames, 802.3x PAUSE,
       PFC to a unicast address, an unknown opcode and an errored PFC frame
       among good frames of 60 and 9,212 bytes
     - Receive classification, counters
   * - ``pause_react_25``, ``_50``, ``_100``
     - Small frames queued on local TX, eight local pauses: reaction within
       32 cycles, release within one quantum of the pause time (``PAUSE``
       status)
     - Pause reaction and timer targets
   * - ``rate_drop``
     - A 20,000-quantum pause at 100 Gb/s, the local rate set to 25 Gb/s
       after 10,000 cycles: release within one quantum of the time in
       nanoseconds
     - Corner case: rate change during a pause
   * - ``pcp_map``
     - PCP 3 and 5 to class 5 on local RX, a permuted span map: classes,
       pause of the right class on each port, XOFF and XON naming priorities
       3 and 5
     - PCP maps
   * - ``reset_mid``
     - Reset in the middle of traffic, then first-cycle frames and APB read,
       then traffic again: no frame from before the reset, counters from zero
     - Reset under traffic
   * - ``r2_hold``
     - Class 2 held at its threshold while class 4 traffic moves the total:
       one XOFF and no XON until the far end releases, then exactly one XON
     - R2
   * - ``r3_alternate``
     - Alternating one-cell frames of classes 0 and 1, class 0 paused until
       XOFF, no drop
     - R3
   * - ``r4_drain``
     - A class 0 backlog of 65-byte frames drains while class 1 jumbo frames
       arrive: span TX at 97 Gb/s or more over 4,000 cycles
     - R4
   * - ``r11_refresh_25``, ``_50``, ``_100``
     - Both directions held XOFF for 60,000 cycles with a pause time of 512
       and jumbo frames on both transmit ports: no partner timer lapses
     - R11 (shortened)
   * - ``r12_react_25``, ``_50``, ``_100``
     - Small frames queued on local TX, our own PFC frames toggling on local
       TX, twenty local pauses: every reaction within 32 cycles
     - R12
   * - ``r13_small``
     - 3,000 frames of 65 bytes each way: both transmit ports at 97 Gb/s or
       more
     - R13

   * - ``deep_spill``
     - ``SPAN_KM`` 0, HBM reads of 500 ns and 20% backpressure. The local
       switch pauses class 0 while 800 frames of it arrive, so the class
       spills. The backlog then drains in order with other classes flowing
     - Per-class order across the SRAM to HBM transitions, spill counters
   * - ``deep_line_rate``
     - ``SPILL_CELLS`` 500 and ``REFILL_CELLS`` 448 on every class, a short
       pause of every class, then 1,200 frames of every size at line rate:
       local TX at 97 Gb/s or more while the classes run through HBM
     - Line rate through the HBM path
   * - ``deep_load60``
     - 2,000 frames each way at 60% load without pauses: no byte written to
       HBM and the spill clock enable high in under 1% of cycles
     - Power target
   * - ``deep_m4_window``
     - ``RESERVE_CELLS`` at its floor of 317. Class 0, paused, holds pool B,
       and its level is steered before each of 80 attempts so that class 5
       starts at about 350 cells. Classes 1, 3, 4 and 6 are paused, class 2
       is not, and all five spill every frame (``SPILL_CELLS`` 0). An attempt
       sends back to back a class 2 maximum frame, a 60-byte frame of a paused
       class whose ring is empty (its first data), a class 2 frame of 6,000 to
       8,500 bytes (drained through) and a class 5 maximum frame (admitted).
       Rises of the spill unit's reservation are drain-through claims when a
       writer-1 frame of that size follows, and guarantee claims otherwise. A
       window is a guarantee claim, a drain-through claim and a writer-0 start
       within 8 cycles, with ``o_avail_cells`` under 461 before them. The log
       gives the number of windows and how many of them a 152-cell guarantee
       would have taken below zero. The test fails without a window
     - Pool B's free cells less reservations at zero or above on every cycle
       (review row M4)
   * - ``deep_sp1_window``
     - As ``deep_m4_window`` with four one-beat class 5 frames ahead of the
       class 5 maximum frame, and a window also needs a one-beat start and a
       maximum-frame start. A hand-over needs 830 cells in admission's view,
       so the one-beat frames near the floor are frames of a class that does
       not spill, with no join cell
     - Review row SP1
   * - ``deep_sp2_paused``
     - Reset values. The local switch pauses classes 0 to 6. Ten 4,000-byte
       frames each of classes 0 to 5 fill pool B past ``SPILL_CELLS``, then
       class 6 frames follow until class 6 spills below 512 cells, which only
       the pool-low rule does. 150 frames each of classes 6 and 7 of 60 to
       9,212 bytes then arrive at line rate. Class 7 must spill below 512
       cells (pool-low rule), every class 7 frame must leave local TX within
       60,000 cycles while no frame of a paused class does, class 6 must never
       hold more than the larger of its cells at entry and 152, and no class 6
       frame may reach writer 1 when it entered with 144 cells or more
     - Review row SP2, paused class refills only inside its guarantee
   * - ``deep_seg_least``
     - ``SEG_COUNT`` writes below 9 refused with ``PSLVERR``, then a run at 9
       segments with every class spilling: drops counted in
       ``SEG_DROP_FRAMES``, every other frame once and in order, the rings
       drained and ``SPILL_MODE`` zero at the end
     - Smallest ring area (review row L1)
   * - ``deep_refill_least``
     - ``REFILL_CELLS`` 447 refused, class 0 at 448 with 500 ns reads and 20%
       backpressure: local TX at line rate over 100,000 cycles while the
       class spills
     - Smallest refill target (review row L2)
   * - ``deep_pause_refill``
     - Class 0 spills under a local pause. After the local XON, once refill
       reads are outstanding, the far extender pauses every priority on span
       RX with local-to-span frames queued, and no data frame may leave span
       TX for 8,000 cycles. With refill reads outstanding again, the local
       switch pauses class 0 for 20,000 cycles. The frames of class 0
       refilled during that pause are printed
     - Span pause during refill, local pause of a refilling class
   * - ``deep_exit_inflight``
     - Class 2 spills under a local pause. After the XON, 60 more frames keep
       its ring busy, then single probe frames follow every 500 cycles until
       ``SPILL_MODE`` bit 2 reads clear (at most 60 probes). The time to the
       exit is printed. Then 200 frames at 50% load must leave
       ``S2L_SPILL_FRAMES[2]`` and the bytes written to HBM unchanged
     - Exit from spill mode with bursts in flight, R9
   * - ``deep_jumbo_segment``
     - ``SEG_COUNT`` 4. Three rounds of a local pause of class 3 with 16
       frames of 9,212 bytes and 6 small ones, each drained before the next.
       ``SEG_USED`` must reach 2 or more, and no frame is dropped
       (``SEG_DROP_FRAMES`` zero)
     - Records across segment boundaries, segment reuse, R1
   * - ``deep_slverr_intact``
     - Class 0 spills, and the first refill read after the XON returns
       ``SLVERR`` with intact data. Between 1 and 8 frames leave flagged with
       their own bytes, ``HBM_ERR_FRAMES`` equals the flagged frames seen,
       ``HBM_RD_RESP_ERR`` is 1, ``IRQ_STATUS`` bit 3 is set, frames sent after
       the error leave clean, and the block ends idle (charges returned,
       ``SPILL_MODE`` zero)
     - SLVERR on a refill read, R7
   * - ``deep_slverr_garbage``
     - As ``deep_slverr_intact`` with garbage data in the errored burst.
       Frames may leave flagged with other bytes or be dropped. Frames dropped
       must be counted by ``HBM_LOST_FRAMES`` (at least one run, at most one
       per frame) and bit 5 of ``IRQ_STATUS``
     - SLVERR over a record header, R7
   * - ``deep_wr_err``
     - Class 1 spills under a local pause. A partial block is flushed, then
       its rewrite with two more frames gets ``SLVERR``, so HBM keeps the
       earlier well-formed copy. A later write fails too. After the XON the
       two frames of the failed rewrite must not leave clean,
       ``HBM_WR_RESP_ERR`` is 2 and bit 2 of ``IRQ_STATUS`` is set, with the
       accounting of ``deep_slverr_garbage``
     - R6
   * - ``deep_wr_err_stale``, ``deep_wr_err_stale_seed2``
     - Class 2 spills alone under a local pause with 300 frames of 60 to
       9,212 bytes, so its ring starts at segment 0. The pause is released,
       and 100 to 2,000 cycles later the block is reset for 16 to 25 cycles
       while HBM keeps its contents. With ``IRQ_ENABLE`` 0x3F and
       ``FLUSH_CYCLES`` 1 to 64 the class is then paused again, takes 40
       groups of 1 to 8 frames 50 to 400 cycles apart and is released, twice.
       In this phase 15% of write bursts fail with ``SLVERR`` or ``DECERR``
       and leave memory as it was, so a failed block can hold the first run's
       well-formed copy. Reads are OKAY, with 100 to 500 ns of latency and
       20% backpressure on every channel. Every local TX frame is at most 144
       beats and 9,212 bytes (9,216 when flagged), a flagged frame that names
       one of ours is no longer than its own length rounded up to 8, and
       clean frames match the model once and in order, and the lane watch
       judges every flagged and missing frame. ``HBM_ERR_FRAMES``
       equals the flagged frames, ``S2L_SPILL_FRAMES[2]`` less
       ``REFILL_FRAMES[2]`` equals the frames that never left,
       ``HBM_LOST_FRAMES`` is at least 1 when any is missing and at most
       their number plus the flagged frames that may have been cut short,
       ``HBM_WR_RESP_ERR`` equals the error responses given, and the
       block ends idle with ``SPILL_MODE`` zero. At least one failed write
       must leave a first-run block above another failed block
     - Record starts of a bad block, failed writes over a ring left by an
       earlier run
   * - ``deep_wr_err_stale_chase``, ``deep_wr_err_stale_chase_seed2``
     - As ``deep_wr_err_stale``, but every frame is 31 × m − 1 lanes long, so
       its record fills exactly m blocks and every record of both runs starts
       at lane 1 of a block. The first run takes 3,500 frames of 2 to 4
       blocks. After the reset the class takes 6,000 frames of 1 to 4 blocks
       at about 50% load, and local TX is paused only for 2,000 quanta every
       8,000 to 12,000 cycles, so the class spills briefly and its refill
       reads follow the writes closely. 4% of writes fail with ``SLVERR`` or
       ``DECERR`` and leave memory as it was. The failed-write list fills far
       less often than in ``deep_wr_err_stale``, and a new record header in a
       failed block often lies over an old well-formed header of the class
       with another length that runs past the block. The lane watch judges
       every flagged and missing frame, the counters and interrupts are
       checked as in ``deep_wr_err_stale``, and at least one flagged frame
       must have its record header over such a stale header of other lanes
       than its own (HBM read back after the run)
     - A stale header in a failed-write block whose record runs into later
       blocks, with refill chasing the writes
   * - ``deep_first_hdr_bad``, ``deep_first_hdr_other``,
       ``deep_first_hdr_lane31``
     - Class 4 paused on local TX, 180 frames of 60 to 9,212 bytes spilled
       (31 frames of 300 bytes added in the lane 31 variant), then released.
       The HBM model changes the record header at the ``first`` lane of one
       good block in the read data, by a flipped check bit or by a
       well-formed header of class 5 (at lane 31 in the third test). The
       frames missing at local TX must be one run starting at the damaged
       frame, ``HBM_LOST_FRAMES`` 1, no frame flagged, every other frame once
       and in order, and the block idle with the HBM port quiet afterwards
     - Skipping past a failed record header at a known start
   * - ``deep_err_hdr_lane31``
     - ``SLVERR`` on the last beat, with intact data, of a read of a block
       whose lane 31 holds the header of a frame of at most 240 bytes. That
       frame must leave with ``tuser`` set and count once in
       ``HBM_ERR_FRAMES``, and every frame must be delivered byte-exact
     - A record header in a bad block flags its frame
   * - ``deep_stale_hdr_longer``, ``deep_stale_hdr_longer_seed2``,
       ``deep_stale_hdr_shorter``, ``deep_stale_hdr_shorter_seed2``
     - A class at reset values paused on local TX takes eight 4,096-byte
       frames that stay in pool B, then three frames whose first to spill is
       the ring's first record (block 0, lane 1), then 20 more of 60 to 9,212
       bytes, and is released. The block is reset for 16 to 25 cycles with HBM
       kept. The class is paused again and takes eight 4,096-byte frames, three
       of a new length and 60 of 60 to 1,500 bytes. The first write after the
       reset, the class's block 0, is answered ``SLVERR`` or ``DECERR`` and
       leaves the old block 0, whose lane 1 holds a well-formed header of the
       same class with the old length (7,603 against 2,690 bytes, and 319
       against 7,239, in the base tests, drawn from the seed otherwise). Read
       data and write responses take 100 to 500 ns with 20% backpressure. The
       record at block 0 lane 1 must leave with ``tuser`` set and its new
       length rounded up to 8, every other frame once, in order and clean,
       ``HBM_ERR_FRAMES`` 1, ``HBM_LOST_FRAMES`` 0 and the block idle, and the
       lane watch runs
     - A stale header in a failed-write block whose record runs into later
       blocks
   * - ``deep_slverr_hdr_exact``
     - A block read with ``SLVERR`` and intact data holds a record header
       whose record ends at the first field of a later good block. That frame
       must leave with ``tuser`` set, its exact length and its own bytes, and
       every other frame once, in order and clean
     - A header in a bad block that ends at the next known start keeps its
       length
   * - ``deep_pad_zero``
     - Spilled 61-byte frames whose last receive beat holds 0xA5 past
       ``tkeep``. The ring in HBM is walked block by block, and every block
       header, record header, record byte and padding byte must match the
       HBM format, with zero padding
     - Record format and padding
   * - ``deep_r1_eight``
     - ``SPAN_KM`` 10, every class lossless. A long local pause of every
       class (refreshed every 60,000 cycles) while 700 frames of every size
       arrive, so every ``S2L_SPILL_FRAMES[c]`` is nonzero. Then 300 more frames with random
       local pauses. No drop, no overrun, no segment drop
     - R1
   * - ``deep_r5_reserve``
     - ``RESERVE_CELLS`` at its floor of 314, ``SPILL_CELLS`` 917 and
       ``REFILL_CELLS`` 887 on classes 0 to 3, which are paused, fill pool B
       and spill. Their refill targets then leave less than the floor and one
       maximum frame of pool B beside them. 60 frames of 9,212 bytes of class
       5 arrive among theirs while one of classes 0 to 3 at a time is
       released for 100 to 300 cycles and paused again for 100 to 300 cycles
       (``+R5_HOLD=300``). A paused class refills only inside its guarantee,
       so the short pauses keep refill reads in flight. At pool B's writer 0 at least one class 5 SOF must find HBM
       reads outstanding and ``o_avail_cells`` under 458 (less than the floor
       after its own reservation). ``o_avail_cells`` must never be negative
       and no frame is dropped. The counts of such starts and the least
       ``o_avail_cells`` are printed
     - R5
   * - ``deep_r5_full``
     - As ``deep_r5_reserve`` with ``SPILL_CELLS`` 1,040 and ``REFILL_CELLS``
       1,000 on classes 0 to 3, whose refill targets together exceed pool B.
       Class 5 must enter spill mode at least once while classes 0 to 3 all
       spill, ``o_avail_cells`` must never be negative and no frame is
       dropped
     - R5 against the S2 guarantee
   * - ``deep_r5_race``
     - As ``deep_r5_reserve`` with ``SPILL_CELLS`` 969 and ``REFILL_CELLS``
       945, so that pool B sits just above the floor once classes 0 to 3 hold
       their targets. They are released one at a time for up to 600 cycles
       and paused for up to 200 (``+R5_HOLD=200``). A class 5 maximum frame,
       with two frames of classes 0 to 3 behind it, is sent whenever the far
       extender is idle, class 5 is not spilling, refill reads are
       outstanding and ``o_avail_cells`` lies between 322 and 331, 60 times
       or for at most 300,000 cycles. Class 4, paused, steers the level: a
       class 4 frame of the excess after 2,000 cycles over the band, a
       100-cycle release after 2,000 cycles under it. At least 5 class 5 SOFs
       must find
       ``o_avail_cells`` under 333 (within two refill reads of the floor)
       with refill reads outstanding, ``o_avail_cells`` must never be
       negative and no frame is dropped
     - R5, admission and refill acting on the same stale room
   * - ``deep_r5_reserve_seed101``
     - ``deep_r5_reserve`` on seed 101, which gives a different interleaving
       of the class 5 starts, the releases and the refill reads
     - R5, and a record ending on the last lane of a segment (it found the
       packer's stale segment link)
   * - ``deep_r5_race_seed201``
     - ``deep_r5_race`` on seed 201
     - R5; a known failure (fewer than 5 close starts)
   * - ``deep_reads_max``
     - HBM latency of 1.3 us on reads and writes. Class 0 is paused locally
       with ``SPILL_CELLS`` 400 and ``REFILL_CELLS`` 300 while 200 frames of
       1,500 to 9,212 bytes arrive at 40% load. After 40,000 cycles the
       targets are raised to 1,100 and 1,000, which leaves room for more reads
       than there are tags, then the XON lets local TX drain the ring at line
       rate. The HBM slave must see 64 reads outstanding, and no frame is
       dropped
     - Largest number of refill reads in flight (``cp_reads_max``)
   * - ``deep_line_rate_small``
     - ``SPILL_CELLS`` 200 and ``REFILL_CELLS`` 160 on every class, a pause of
       every class, then 10,000 frames of 65 bytes on all eight priorities.
       Local TX at 97 Gb/s or more, every class spilled, and the record bytes
       of the spilled frames (80 bytes each) fill at least 95% of the write
       bursts' 248 record bytes
     - Line rate through HBM with small frames, burst fill
   * - ``reg_walk``
     - Reset value of every configuration and status register, two values
       written and read back over each field, the reset value restored,
       refused writes (``REFILL_CELLS`` 151, ``RESERVE_CELLS`` 313 and 0, alpha
       code 10, ``SEG_COUNT`` 0 and 1,025, ``PAUSE_TIME`` 511, ``QUANTA_STEP``
       0, 3 and a strobed write that merges to 0, ``DRR_QUANTUM`` 0, bit 16
       alone and a strobed write that merges to 0, read-only registers) leaving
       the value,
       ``IRQ_STATUS`` with no cause, a counter cleared by a write to its high
       word and every counter by ``CNT_CLEAR``
     - Register map, counter clear
   * - ``deep_s2_guarantee``
     - ``SPILL_CELLS`` 1,200 and ``REFILL_CELLS`` 1,100 on classes 0 to 6.
       Class 7 is paused and spills 150 frames of 1,000 to 4,000 bytes while
       pool B is empty. Classes 0 to 6 are then paused and 300 of their frames
       fill pool B and spill, so every class spills. They are released for
       5,000 cycles into a local TX whose tready is low in 90% of cycles
       (``+S2_HOLD=5000``), so their refill holds pool B, because a paused
       class refills only inside its guarantee. They are then paused again
       with what they hold. Class 7 alone is
       released and all of its frames must leave local TX within 150,000
       cycles while classes 0 to 6 stay paused, no frame of theirs leaves,
       and pool B falls to 304 free cells or fewer
     - S2, per-class refill guarantee
   * - ``deep_s2_guarantee_seed3``, ``_seed11``, ``_seed31``
     - ``deep_s2_guarantee`` on seeds 3, 11 and 31 with a 10,000-cycle
       release (``+S2_HOLD=10000``). The classes are paused again while local
       TX still holds tready low in 90% of cycles, and a frame committed just
       before its pause starts 46 to 81 cycles after the PFC frame's
       ``tlast``. The pause checker counts that delay at line rate (11.1 to
       25.2 cycles), and each test fails if no such start occurs
     - Pause reaction under transmit backpressure
   * - ``adm_l2s_no_reserve``
     - ``L2S_POOL_LIMIT`` 1,000,000 and ``SPILL_CTRL.enable`` at its reset
       value 1. The far extender pauses class 3, and the local switch sends
       250 frames of 1,500 bytes (24 cells) of class 3 back to back. With the
       class still paused, ``POOL_A_FREE`` must read 121 to 144 (the room test
       stops admission one frame or less before 145 free cells),
       ``L2S_TOTAL`` must be the accepted frames' cells and add up with
       ``POOL_A_FREE`` to 4,088, every other frame must be counted in
       ``L2S_OVERRUN_DROP``, no XOFF may be sent, and ``IRQ_STATUS`` must hold
       ``l2s_overrun`` alone, with ``o_irq`` rising one cycle after
       ``IRQ_ENABLE`` is written. After the release the accepted frames leave
       span TX once and in order and the missing ones are exactly the
       counted overruns
     - Pool A has no spill reserve
   * - ``deep_seg_drop_idle``
     - ``SEG_COUNT`` 9, ``RESERVE_CELLS`` 317, every ``REFILL_CELLS`` 448 and
       ``SPILL_CELLS`` drawn from 449 to 468. Every class is paused on local
       TX while 300 frames of random classes and 1,000 to 9,212 bytes arrive,
       and some must be dropped for want of a segment. After the release and the
       drain, and 12,000 idle cycles, ``SPILL_MODE`` must read 0,
       ``POOL_B_FREE`` 4,080 and ``S2L_TOTAL`` 0, every frame must have left
       once and in order or be counted in ``SEG_DROP_FRAMES``, and writes of
       ``HBM_BASE_LO``, ``HBM_BASE_HI`` and ``SEG_COUNT`` must be taken
       without ``PSLVERR``. The test does not reach a class's ring ending
       exactly at a segment's end before its drops (none did in 12 seeds on
       RTL without 8239ba3). The spill bench's ``seg_release_idle`` builds
       that case
     - Spill clock enable after segment drops

Coverage
--------

``make coverage`` builds every Verilator unit bench and the top-level testbench again
with Verilator's line and user coverage, runs the same test lists, merges the
data of every run with ``verilator_coverage`` and counts ``rtl/`` only
(``scripts/coverage.py``). A line is a source line inside a block that
Verilator instruments. A branch is an arm of an ``if`` (an implicit ``else``
included), a ``case`` item or a side of a conditional operator. Lines and
branches must each reach 90%, or the target fails. Every line taken out is
listed with its reason in ``dv/coverage/exclusions``, and the target prints the
list. The missed lines and branches are written to ``missed.txt`` beside the
data. A test that fails in the coverage build also fails the target.

Cover points
------------

The cover points are ``cover property`` statements in ``dv/tb/tb_covers.sv``,
which is bound into ``gtm_top`` and sees its ports, status, configuration and
event nets. ``make coverage`` reads their counts from the merged data and
prints each as hit or missed. A missed point does not fail the target, but a
point of this table that is absent from the data does.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Condition
   * - ``cp_span_pause_refill``
     - A span pause rises while an HBM read is outstanding
   * - ``cp_local_pause_refill``
     - A local pause rises on a spilling class while an HBM read is
       outstanding
   * - ``cp_spill_exit_inflight``
     - A spill bit falls while an HBM read or write is outstanding
   * - ``cp_seg_last_block``
     - A write burst to block 255 of a segment (the ring moves to the next
       segment after it)
   * - ``cp_rd_slverr``
     - A read beat with an error response
   * - ``cp_wr_slverr``
     - A write response with an error
   * - ``cp_reads_max``
     - 64 reads outstanding
   * - ``cp_ar_stall``
     - ``ARVALID`` held against a low ``ARREADY``
   * - ``cp_w_stall``
     - ``WVALID`` held against a low ``WREADY``
   * - ``cp_all_spill``
     - Every class in spill mode at once
   * - ``cp_pool_b_short``
     - Fewer than 300 pool B cells free while a class spills
   * - ``cp_seg_drop``
     - A frame dropped for want of a segment
   * - ``cp_hbm_err_frame``
     - A frame delivered with the HBM error flag
   * - ``cp_hbm_lost``
     - A run of records lost to a bad block
   * - ``cp_rate_drop_pause``
     - The local rate changes while a local pause runs
   * - ``cp_local_pause_all``
     - Every class paused on local TX
   * - ``cp_span_pause_all``
     - Every class paused on span TX
   * - ``cp_pfc_rx_local``
     - A PFC frame accepted on local RX
   * - ``cp_pfc_rx_span``
     - A PFC frame accepted on span RX
   * - ``cp_pfc_tx_local``
     - A PFC frame sent on local TX
   * - ``cp_pfc_tx_span``
     - A PFC frame sent on span TX
   * - ``cp_l2s_xoff``
     - An XOFF of the local-to-span direction
   * - ``cp_s2l_xoff``
     - An XOFF of the span-to-local direction
   * - ``cp_l2s_lossy_drop``
     - A lossy tail drop toward the span
   * - ``cp_s2l_lossy_drop``
     - A lossy tail drop toward the local port
   * - ``cp_runt``
     - A runt received
   * - ``cp_giant``
     - A giant received
   * - ``cp_mac_ctrl``
     - A MAC control frame other than a good PFC frame received
   * - ``cp_rx_err``
     - A data frame received with its error flag
   * - ``cp_reset_mid_frame``
     - Reset asserted inside a received frame
   * - ``cp_first_cycle_rx``
     - A beat on both receive ports in the first cycle after reset
   * - ``cp_apb_slverr``
     - An APB transfer ended with ``PSLVERR``

Long runs
---------

``dv/tests/long_tests.txt`` holds the R11 tests with a pause time of
``0xFFFF`` held for 4,000,000 cycles (10 ms) at each local rate, ``line_rate``
with 5,000 frames each way, and ``line_rate_100km``, which keeps the reset
configuration (100 km of fiber, 196,000 cycles each way, and the HBM path with
500 ns reads and 20% backpressure) for 3,000 frames each way.
``deep_r1_eight_100km`` is ``deep_r1_eight`` at ``SPAN_KM`` 100.

Netlist run
-----------

``make gate-top`` runs one test of ``dv/tests/top_tests.txt`` (``smoke`` by
default, ``GATE_TOP_TEST`` picks another) on the netlist of ``make synth``
instead of the RTL, in Verilator, with the test's own stimulus, plusargs and
checks. Yosys writes the standard cells as plain logic from their Liberty
functions, and the SRAM macros and the clock gate have our own models. Flops
and macro words start at random values.

The bench is built with ``GTM_NETLIST``, which leaves out what reads nets
inside ``gtm_top``, because the netlist does not keep them:

- the per-cycle status checks of the model (``L2S_TOTAL`` and ``S2L_TOTAL``
  against ``P``, ``overrun_drop`` events, pool A conservation at the status).
  The model's own count of lossless bytes in flight and the XOFF prediction
  still run;
- ``gtm_cell_sva``, ``gtm_fifo_sva`` and ``gtm_adm_order_sva``, bound into
  units, and the assertions inside the RTL, which synthesis drops;
- the cover points of ``tb_covers`` and the pool B probe;
- the tests that read the pause status or the spill clock enable
  (``pause_react_*``, ``rate_drop``, ``pcp_map``, ``deep_load60``), which fail
  at once in this build, and the tests of the other test files, which are not
  compiled into it.

The checks at the ports, the counter and idle checks over APB and the HBM
slave's assertions all run.

Cell pool unit bench
--------------------

``make unit-cell`` builds ``dv/unit/cell`` and runs ``dv/unit/cell/tests.txt``.
The bench drives three pools through their ports only: pool A (one writer),
pool B (two writers) and a reduced pool B of 32 cells with 6-cell frames. Its
reference model (``dv/unit/cell/gtm_cell_ref_pkg.sv``) is written from the unit
interfaces of the design notes. It keeps each class's frames in EOF order from
both writers, the writer-1 frames still waiting for ``o_wr1_append``, the
frames dequeued and not yet read, and running totals of every event that moves
an occupancy output. Beat contents follow from a frame number and the beat
index, so every byte read is predicted.

The stimulus acts as the units around the pool do. A writer starts a frame
only while ``o_avail_cells`` covers it, writer 0 never starts a class that
writer 1 holds, writer 1 may switch class at any beat, and the reader
dequeues only classes that ``o_class_ready`` shows.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Read frames
     - Every beat's ``sof``, ``eof``, class, ``nbytes``, valid bytes and, at
       ``eof``, error flag against the model's frame. Frames leave in dequeue
       order and each class in EOF order. A frame's length equals
       ``o_head_bytes`` in the cycle its dequeue was accepted
   * - Read issue
     - Each read beat is matched to its own earlier cycle with ``i_rd_en``
       high, at most ``POOL_RD_LAT`` edges before it
   * - Ready and head length
     - ``o_class_ready[c]`` only with an ended frame (from writer 1, one
       already announced on ``o_wr1_append``), ``o_head_bytes[c]`` the length
       of that frame, and ready within 32 cycles of the head frame's EOF
   * - Writer-1 appends
     - ``o_wr1_append`` in the EOF order of writer-1 frames with their class
       and bytes, within 32 cycles of the EOF. Errored writer-1 frames are
       kept and read with the flag, errored writer-0 frames are released
   * - Class lock
     - Writer 1 never takes a SOF of a class while a writer-0 frame of that
       class is open
   * - Occupancy
     - ``o_free_cells``, ``o_class_cells`` and ``o_avail_cells`` lie within
       bounds in which every event shows after 0 to ``AVAIL_LAT`` edges, a
       read up to ``POOL_RD_LAT`` edges before its beat, and the cells of an
       errored writer-0 frame return no slower than one a cycle from 8 cycles
       after its EOF
   * - Conservation
     - In every cycle ``o_free_cells`` plus every ``o_class_cells`` plus the
       eight tails is never above the pool, and below it by no more than the
       errored cells still allowed in release plus ``POOL_RD_LAT`` + 1 cells
       being read
   * - Idle
     - Once the pool is quiet, free cells, class cells, ready bits and
       ``o_avail_cells`` equal the model exactly
   * - Writer 0 never waits
     - Every writer-0 frame is read back whole, so a beat the pool could not
       take is seen as a wrong or missing beat

The 32-cycle append bound and the 8-cycle start of the release are the bench's
own, because the unit interfaces give no figure for either.

.. list-table::
   :header-rows: 1

   * - Tests
     - Stimulus
   * - ``basic_*``, ``random_*``, ``errors_*``
     - Writer 0 alone, one frame per class at 1, 2, 3 and 144 cells, random
       frames with a paused reader, and errored frames up to 100%
   * - ``two_writers_*``, ``lock_*``, ``interleave_*``, ``reset_mix_*``
     - Both writers, writer 1 switching class inside frames, writer 1
       held off a class that writer 0 holds, reset with frames open
   * - ``mixed_b_1``, ``mixed_b_2``, ``mixed_s``
     - Both writers with 15% errored frames, writer 1 switching class at 40%
       of beats, and phases of 100 to 1,200 cycles with ``i_rd_en`` at 0, 30,
       70 or 100%, a random set of readable classes and a random outside
       reservation on ``i_ext_resv``
   * - ``alternate_a``, ``alternate_b``, ``alternate_s``
     - R3: one-cell frames alternating between class 0, never read, and
       class 1, read at once, until ``o_avail_cells`` stops admission. Class 0
       must hold all but two maximum frames of the pool, and nothing is lost
   * - ``drain_rate_a``, ``drain_rate_b``, ``drain_rate_b_wr1``
     - R4: a class 0 backlog of 2-cell frames is read while longest frames of
       class 1 arrive one beat a cycle (and of class 2 on writer 1). The read
       rate must be one cell a cycle
   * - ``b2b_a``, ``one_class_*``, ``pressure_*``
     - Read rate with 2-cell frames on every class (0.702 cells a cycle or
       more), one class read back to back at one cell a cycle, and short
       frames from both writers with the reader at full rate
   * - ``reset_*``, ``resv_*``
     - Reset in traffic and a frame in the first cycle after it, and
       ``o_avail_cells`` against moving ``i_ext_resv`` and open frames

Register block unit bench
-------------------------

``make unit-regs`` builds ``dv/unit/regs`` and runs ``dv/unit/regs/tests.txt``.
The bench drives ``gtm_regs`` through its APB port, its event ports and
``i_status`` only. Its model is written from the register map section and
the unit's port types. It holds every register with its access type,
implemented bits, reset value and write limit, a 64-bit count for each of the
288 counter slots, the latched high word, ``IRQ_STATUS`` and the ``o_irq``
flop. At every edge it first compares the closing cycle and then applies that
cycle's access, the clears and then the events, which is the order the map
gives for requests that meet.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Wait states
     - Every transfer ends with ``PREADY`` after exactly 4 low cycles for a
       counter read and exactly 1 otherwise, unmapped and refused transfers
       included
   * - Read data
     - Every read against the model: configuration words masked to their
       fields, status as ``i_status`` showed it in the first access cycle,
       counters as counted before that cycle, and the latched high word
   * - ``PSLVERR``
     - Unmapped address, write to RO or status, a checked field out of range
       on the merged word, and the ring area while a spill bit or ``clk_en``
       shows in the first access cycle. A refused write changes nothing
   * - ``o_cfg``
     - Every cycle, built from the model's registers, so a write must show in
       the ``PREADY`` cycle and not before
   * - ``o_irq``
     - Every cycle, equal to the OR of ``IRQ_STATUS & IRQ_ENABLE`` of the
       cycle before
   * - Reset
     - ``PREADY`` low in every access cycle with ``i_rst_n`` low and in every
       cycle after the first reset edge, and the map and counters at reset
       from the first cycle after it

A counter near 2^32 or 2^64 cannot be reached by events in a unit test, so
``c5_``, ``c6_``, ``counter_wrap`` and ``counter_latch`` preset a counter
through the simulation model of the counter register file, as the top-level
counter tests do. ``c1_clear_sweep``, ``c2_clear_all_fold`` and
``c4_reset_live`` read the sweep position and fold stages of the store only to
place their case.

.. list-table::
   :header-rows: 1

   * - Tests
     - Stimulus
   * - ``random_*``, ``hot_*``, ``clears_*``, ``dense``, ``reset``
     - Events on every source, random transfers at the shortest APB spacing or
       with up to 3 idle cycles (counter reads, read pairs, clears with random
       strobes, ``CNT_CLEAR``, configuration and ``IRQ`` reads and writes near
       the limits, unmapped words) and ``i_status`` changing under them.
       ``hot`` keeps to three counters, ``clears`` clears often, ``dense``
       fires every source as often as it may with maximum frames, and
       ``reset`` resets in mid-traffic. Every counter is read at the end
   * - ``c1_*`` to ``c7_*``
     - The failing cases of the counter store's design review, placed cycle
       by cycle
   * - ``map_reset``, ``map_access``, ``map_limits``
     - Every word from 0x0000 to 0x21FC at reset, the map after writing all
       ones and after a reset, four patterns and each byte strobe alone on
       every register, and both sides of every write limit, merged words
       included
   * - ``spill_lock``
     - The ring area against each spill bit and ``clk_en``, a class entering
       spill mode at the end of the write cycle, and ``clk_en`` in the first
       access cycle only
   * - ``apb_back_to_back``, ``status_timing``
     - 200 transfers with no idle cycle, and status changing in the first or
       the second access cycle of a read
   * - ``irq_causes``
     - Each cause alone, the mask, write one to clear with other bits and
       with no strobe, a cause in the first access cycle of its clear, and
       every cause in one cycle
   * - ``event_map``
     - Each event field alone on each class, including ``l2s`` spilled
       frames, which have no counter, and PFC class bits without their valid
   * - ``counter_wrap``, ``counter_latch``
     - Byte and frame counters through 2^64 and a carry into the high word,
       the latched word under events and clears of other counters, a clear
       with no strobe, and ``CNT_CLEAR`` with lane 0 unstrobed or bit 0 clear
   * - ``reset_mid_transfer``
     - Reset in each access cycle of a counter read, a counter clear, a
       configuration write and ``CNT_CLEAR``, with events running, then a
       counter read in the first cycle after it
   * - ``unaligned``
     - Reads and writes with address bits 1:0 not zero, which the register
       map does not cover. The test expects ``PSLVERR``, read data 0 and no
       effect

The bench does not drive ``PENABLE`` high with ``PSEL`` low, because the
block's assertion flags it and fails the run. A counter is never carried
through 2^32 by events alone.

Arbiter unit bench
------------------

``make unit-sched`` builds ``dv/unit/sched`` in Icarus and runs
``dv/unit/sched/tests.txt``. The bench drives ``gtm_sched_arb`` alone from
reset in four-state simulation, where a vector read with an index out of its
range gives X, which Verilator's two-state simulation never shows. Every class
has a quantum of 1,500 bytes, and every pick is charged 1,500 bytes in the next
cycle. In every cycle after reset both outputs must be known, and a pick must
be of a class that was eligible when it was made and, while a strict class is
eligible, of the highest such class. The arbiter sees a charge two picks after
its pick, so by the scheduler policy a turn can take three picks of one class
and a deficit can fall to minus three frames. The pick counts of a phase
therefore differ by at most three when the phase starts with equal deficits
and by at most six when it does not. The bench counts no coverage, and the
RTL's concurrent assertions are left out because Icarus cannot parse them.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``drr_rotation``
     - Every class eligible for 2,000 cycles, then only classes 4 to 7 for
       1,000. In each phase every eligible class is picked, no other class
       is, and the pick counts keep within the spread above
   * - ``drr_upper_paused``
     - Classes 0 to 3 ready but paused from reset for 1,000 cycles, then every
       class eligible for 1,000, with the same checks
   * - ``strict_priority``
     - Classes 5 and 7 strict. With every class eligible only class 7 is
       picked, without class 7 only class 5, and without both the other six
       share by round robin with the checks above

Not covered yet
---------------

- The fill of a write burst is measured as record bytes over bursts, not per
  burst, because the HBM slave sees every strobe set.
- The hand-over's corner cases (an errored side frame open at the join, a
  side frame still in the append FIFO, joins of two classes in one cycle, a
  bad block at the epoch boundary, the case of the ordering models' finding
  7) have no directed top-level test yet. Findings 5 and 6 are counted in
  ``handover_after_entry`` and ``handover_join_before_append``.
- In ``deep_slverr_intact`` the flagged frames are counted and bounded, but
  which frames were flagged is not predicted from the errored burst.
- Apart from the ``deep_`` tests, the tests above run with
  ``SPILL_CTRL.enable`` clear, ``SPAN_KM`` of 0 and ``S2L_POOL_LIMIT`` of
  150,000 bytes, so pool B alone holds the span-to-local backlog.
- A 100 km span with the default deep configuration.
- Per-class counter values (only the sums over classes are compared, except
  the PFC counters).
- DRR weights and strict priority are measured only in ``spec_strict_drr``,
  with one frame size and no pause during the release.
- Rules of the interface specification with no top-level test: two XOFF
  changes merged into one PFC frame or held by the 48-cycle spacing, the
  delay from an ``XOFF`` change to the PFC frame, a received PFC frame
  loading a timer in the cycle it runs out, ``STRICT`` or ``DRR_QUANTUM``
  written in mid-round, a frame whose first beat meets a configuration write,
  a tagged frame with EtherType 0x8808 inside the tag, malformed ``tkeep``,
  a receive beat after reset that continues a frame, W beats ahead of their
  AW and interleaved read beats (the HBM slave does neither), and the
  controller errors that the specification leaves unspecified.

Register tests
--------------

These tests read the register map section as a table of offsets, access types,
implemented bits and reset values, kept in ``dv/tb/tb_reg_tests.svh``. The C
header is compiled into the testbench (``dv/tb/tb_regs_header.c``), so the
header is checked against the same table and against the block over APB.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and expectation
     - Covers
   * - ``reg_map``
     - Every register and both words of every counter read their reset value.
       Each RW register is written with all ones, zeros, 0xA5A5A5A5 and
       0x5A5A5A5A: bits outside its fields read zero, and a value out of a
       checked range returns ``PSLVERR`` and changes nothing. RO registers
       refuse writes, W1C and WO registers read zero, and a counter write
       clears. 42 unmapped addresses in every block return ``PSLVERR`` and read
       zero. Byte strobes merge, and a checked field is judged on the merged
       word. A second read of the whole map finds the reset values again.
       Every transfer takes exactly one wait state
     - Register map, APB timing
   * - ``reg_header``
     - Each register of the header at its header offset and class stride,
       with the header's reset value and field bits, against the table and
       against the block; cause bits and write limits
     - C header
   * - ``counters_mixed``
     - Both ports carry runts, giants, errored frames, MAC control frames,
       errored PFC frames and untagged frames (default classes 3 and 5),
       classes 6 and 7 lossy with both transmit ports slowed, and class 1 of
       span-to-local spilled. Good PFC frames come only in the second round,
       which runs at line rate, because the pause reaction bound assumes a MAC
       that takes beats at its line rate. Every per-class counter is compared with the
       model, and spilled frames and bytes equal refilled ones. Then
       ``CNT_CLEAR``, a second round and a clear of one counter through its
       high word with no byte strobe
     - Counters, per class
   * - ``counter_race``
     - Back-to-back reads of ``LOCAL_RX_FRAMES[3]`` while 60-byte frames
       arrive at line rate, and a clear in the middle. Each read must hold
       every frame whose ``tlast`` came at least 12 cycles before its first
       access cycle and none after it, and the final count must hold exactly
       the frames after the clear within the same window
     - Counter events meeting reads and clears
   * - ``irq_overrun``
     - Each partner in turn ignores our XOFF while its class is paused at the
       other end, so both directions overrun. The sticky bits, the enable
       mask, ``o_irq`` one cycle after ``PREADY`` of the enabling or clearing
       write, write one to clear, and ``L2S_OVERRUN_DROP`` and
       ``S2L_OVERRUN_DROP`` equal to the frames the model finds missing
     - Interrupts, overrun counters
   * - ``irq_seg_drop``
     - ``SEG_COUNT`` 1 and one class spilling 170 KB: ``SEG_DROP_FRAMES``
       equals the frames missing, refilled frames equal spilled less dropped,
       and only cause 4 is set
     - Segment exhaustion
   * - ``reg_spill_refuse``
     - ``HBM_BASE_LO``, ``HBM_BASE_HI`` and ``SEG_COUNT`` refused while class
       5 spills and accepted after it has left spill mode
     - Rejected writes
   * - ``reg_hbm_clk_en``
     - Class 5 spills under a local pause and is released while single
       frames of 1,000 to 1,500 bytes keep arriving, so it hands over with
       ring data left. A write to ``HBM_BASE_LO`` in the first
       ``SPILL_MODE`` read with no spill bit set and ``clk_en`` set must
       return ``PSLVERR`` and leave the register at 0. After the drain,
       with ``SPILL_CTRL.enable`` cleared and ``SPILL_MODE`` reading 0, the
       same write is taken. The test fails if that window is never read
     - Ring area locked until the join
   * - ``reg_seg_held``
     - Class 5 spills 200 frames of 1,000 to 1,500 bytes under a local pause
       and drains. With ``SPILL_CTRL.enable`` clear and ``SPILL_MODE`` reading
       0, ``SEG_USED`` must read 1, and with ``s`` the highest segment seen
       in the HBM write addresses (at least 2), ``SEG_COUNT`` writes of ``s``
       and ``s + 1`` must return ``PSLVERR`` and leave 1,024, while ``s + 2``
       and then 1,024 are taken
     - Ring area kept above the segments in use
   * - ``reg_reset_mid``
     - Registers away from reset, traffic both ways, a reset in mid-traffic
       with a frame on each port and an APB read in the first cycle after it,
       then the whole map at reset and every counter equal to the model
     - Reset in mid-traffic

Port and register rules
-----------------------

These tests check rules of the interface specification and the register map
that no other test reaches. They watch the transmit ports directly and record
every frame start with the cycle its first beat was first offered, its PCP and,
for a PFC frame, its enable vector and times.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and expectation
     - Covers
   * - ``spec_pfc_rx_off``
     - With ``LOCAL_PORT_CTRL.pfc_rx_en`` clear a 20,000-quanta PFC frame for
       priority 1 leaves ``PAUSE`` at zero and class 1 flowing. A 2,000-quanta
       pause loaded with the bit set keeps running after the bit is cleared,
       ignores an XON sent then, and runs out at its time. A PFC frame for a
       class made lossy in ``S2L_LOSSLESS`` pauses nothing. ``LOCAL_PFC_RX``
       counts only the loaded frame and ``LOCAL_MAC_CTRL`` stays zero
     - ``pfc_rx_en``, PFC for a lossy class
   * - ``spec_pfc_tx_off``
     - With ``pfc_tx_en`` clear pool A fills behind a far-end pause until
       ``XOFF`` shows class 2, and no PFC frame leaves local TX. Setting the
       bit sends one XOFF naming priority 2 with the pause time within 10
       cycles of ``PREADY``. Cleared again before the far end releases, no XON
       is sent when ``XOFF`` falls. ``LOCAL_PFC_TX[2]`` is 1
     - ``pfc_tx_en``
   * - ``spec_pause_map_move``
     - The local switch pauses priority 1 for 20,000 quanta with 100 class 1
       frames held. ``SPAN_PCP_MAP`` then maps priority 1 to class 4:
       ``PAUSE`` reads class 4 in the first read after the write, the 100
       held frames leave, and no class 4 frame starts until the pause runs out
     - A map write moving a running pause
   * - ``spec_strict_drr``
     - ``SPAN_STRICT`` holds classes 6 and 7, ``SPAN_DRR_QUANTUM`` is 1,500,
       3,000 and 4,500 for classes 0 to 2. 190 frames of 500 bytes wait behind
       a far-end pause of every priority and leave after one XON: the five of
       class 7, then the five of class 6, then classes 0 to 2 with 15, 30 and
       45 of the first 90 frames, within four each
     - Strict order, deficit round robin shares
   * - ``spec_rx_kinds``
     - On each receive port a tagged runt with ``tuser``, a PFC frame cut to
       40 bytes, a 10,000-byte MAC control frame, a 9,500-byte tagged frame
       with ``tuser`` and a PFC frame with no enable bit but a time, then a
       200-byte PFC frame and one with byte 16 set. The first row of the
       receive table decides each: ``RUNT`` of the tag's class and of the
       default class, ``MAC_CTRL``, ``GIANT`` and no ``RX_ERR``, nothing for
       the frame without enable bits, and both long or marked PFC frames
       pause their class (``PAUSE``) and count in ``PFC_RX``
     - Receive table order, PFC length and byte 16
   * - ``spec_quanta_zero``
     - ``QUANTA_STEP`` writes of 0 and 3 return ``PSLVERR`` and leave 500,
       and a 100-quanta pause of priority 1 then falls between 96 and 103
       quanta after its ``tlast``. A write of 4 is taken
     - ``quanta_step`` floor
   * - ``spec_pause_time_change``
     - Class 2 held XOFF with ``LOCAL_PAUSE_TIME`` 4,096, then 1,024 written
       1,000 cycles after the XOFF frame. The next refresh comes the old half
       time (2,048 quanta) after the XOFF frame, the one after it the new half
       time (512 quanta), each within 6 cycles, both with time 1,024
     - ``pause_time`` written during XOFF
   * - ``spec_apb_strobe``
     - Writes with no byte strobe: an RW register and ``IRQ_ENABLE`` keep
       their value with no error, ``ID`` and an unmapped address return
       ``PSLVERR``, a counter write clears without error. ``PRDATA`` is zero
       on every write and error. ``LOCAL_RATE`` 0xFFFFFFF5 is taken as 1,
       0x107 is refused. Reads and writes of six addresses in or past the
       counter block's gaps return ``PSLVERR`` with one wait state, counter
       words take four
     - APB corners of the register map
   * - ``spec_spill_cells_exokay``
     - Class 0 paused locally holds 960 cells of pool B under a
       ``SPILL_CELLS[0]`` of 2,000 and does not spill. ``SPILL_CELLS[0]`` is
       lowered to 600: ``SPILL_MODE`` bit 0 stays clear for 500 cycles and is
       set after the next class 0 frame. After 60 more frames go to HBM, the
       first four refill reads return ``EXOKAY``. No frame leaves flagged,
       ``HBM_RD_RESP_ERR`` and ``IRQ_STATUS`` stay zero, and every spilled
       frame is refilled once
     - ``SPILL_CELLS`` written under a class, ``EXOKAY``
   * - ``spec_xoff_map_move``
     - Class 2 held XOFF by a far-end pause. ``LOCAL_PCP_MAP`` then maps
       priority 2 to class 3 and priority 6 to class 2: the one PFC frame in
       the next 200 cycles names priority 6 with the pause time and priority
       2 with zero, and the XON after the far end releases names priority 6
       alone
     - A map write during XOFF
   * - ``spec_reset_apb_setup``
     - Traffic both ways, then a reset of 17 cycles with an ``ID`` read whose
       setup phase is the last reset cycle: one wait state, the ID value and
       no ``PSLVERR``. Traffic again from the reset values, counters against
       the model
     - APB transfer across the end of reset
   * - ``spec_counter_delay``
     - 600 one-beat data frames of class 3 and 30 XON frames of priority 1
       on local RX, with back-to-back reads of ``LOCAL_RX_FRAMES[3]`` and
       ``LOCAL_PFC_RX[1]``. Each read must hold exactly the frames whose
       ``tlast`` came 3 (``RX_FRAMES``) or 4 (``PFC_RX``) cycles or more
       before its first access cycle, the presentation delays of 2 and 3 of
       the register map. Both counters must meet a frame at that boundary
     - Counter event delays
   * - ``spec_ring_base_write``
     - With ``SPILL_CTRL.enable`` set and ``SPILL_MODE`` zero,
       ``HBM_BASE_HI`` 0x12, ``HBM_BASE_LO`` 0x34500000 and ``SEG_COUNT`` 64
       are taken without ``PSLVERR``. Class 0 then spills 60 frames of 1,500
       bytes under a local pause and drains: every AXI write and read address
       lies in the 4 MiB area from 0x12_3450_0000, and every spilled frame is
       refilled once
     - Ring area written while spilling is enabled and idle
   * - ``spec_spill_enable_again``
     - ``SPILL_CTRL.enable`` clear, class 0 paused locally holds 720 cells of
       pool B (``SPILL_CELLS`` 512) and does not spill. Enable is set:
       ``SPILL_MODE`` bit 0 stays clear for 500 cycles and is set after the
       next class 0 frame, and every spilled frame is refilled once
     - Spilling enabled again
   * - ``spec_flush_cycles``
     - Class 0 spills under a local pause, then single 200-byte frames every
       3,000 cycles. A record mostly completes the block left partial by the
       one before, which is written at once, so the flush is the last HBM
       write after each frame. With ``FLUSH_CYCLES`` 1,000 it comes 1,000 to
       1,300 cycles after the frame's ``tlast``, with 0 within 300
     - ``flush_cycles``

Every ``spec_`` test also checks the transmit ports in every cycle: ``tdata``,
``tkeep``, ``tlast`` and ``tuser`` are zero while ``tvalid`` is low (except in
the first cycle of a reset), ``tuser`` is low on every beat but the last, and
no transmit or HBM valid output is high in the first cycle after reset.

Spill hand-over tests
---------------------

``handover_60``, ``_65``, ``_300``, ``_1500``, ``_9212`` and ``_mix`` hold
class 3 under one local pause of at least 20,000 cycles, until four HBM bursts
are written, with 60% load of one frame size (or the random mix) from the far
end, 500 ns reads and 20% write backpressure. After the XON the spill bit must
fall within 150,000 cycles and the join follow within 100,000, with no entry
between them. In the 200,000 cycles after the join no byte may reach HBM, the
spill clock enable may be high in under 1% of cycles and the class may not
spill again. From the spill-bit fall on, every frame decoded from the HBM
write data must have been admitted before the hand-over. The model checks
order and exactly-once on every frame. Both times from the end of the pause,
to the spill-bit fall and to the join, are printed.

Every hand-over test also fails on a join of a class while a writer-1 frame
of that class has had its EOF beat and not yet its append (ordering finding
6), and on an entry below the raised entry level of a class just handed over.
``handover_churn`` sends random sizes at 70% load on classes 0 to 3, with
random local pauses of 500 to 5,000 quanta on them every 2,000 to 8,000
cycles and spill and refill targets of 520 and 448 cells. The pauses are kept
this short so that a class's ring can fall back within the near distance
between them and the class can leave spill mode by a hand-over while its
traffic continues. The test needs at least 16 exits, every entry matched by
an exit and every hand-over by a join at the end. Entries, exits, hand-overs
and joins are printed per class.

``handover_after_entry`` and ``handover_join_before_append`` are the top-level
forms of ordering findings 5 and 6. Class 2 alone carries frames of 60 to 64
bytes (60 to 130 for the second) with the spill and refill targets at their
reset values, so the class may keep enough reads in flight for the hand-over
bound. The tests run in rounds:

- fill: local TX drops ``tready`` in ``FILL_STALL`` percent of cycles (85)
  under a load of ``FILL_LOAD`` (90%) until the class is 40 cells below its
  spill threshold;
- hover: ``HOVER_STALL`` (70%) brings local TX close to the arrival rate
  until the class spills, and for a random time of up to ``HOLD_MAX``
  cycles after;
- drain: local TX at line rate under ``DRAIN_LOAD`` (50%) until the class
  has left spill mode, every hand-over has joined and the class holds at
  most 64 cells of pool B.

Every round therefore starts from an empty ring and crosses the spill
threshold a cell at a time, with entries, hand-overs, joins and re-entries
under traffic. Finding 5 needs the hand-over SOF in the cycle after the entry
SOF. The far end hands ``PAIR_PERCENT`` of its picks (50% in
``handover_after_entry``) to its MAC as two frames at once, so two one-beat
frames start in consecutive cycles, which the limit of two beats in any three
cycles allows.

The bench counts each finding's case at the unit boundaries inside the top
level:

- finding 5: a SOF beat on the spill unit's staging input whose epoch
  differs from admission's epoch of its class in that cycle, that is, an
  older frame still on its way to staging after its class was handed over;
- finding 6: a join (pool B's epoch of the class toggles) while a writer-1
  frame of the class has had its EOF beat but not its append. Pool B holds
  such a join back, so this case is an error.

``handover_after_entry`` needs at least 10 exits, a spill episode of at most
8 cycles and one case of finding 5. ``handover_join_before_append`` needs at
least 40 joins, one of them within 32 cycles of a writer-1 EOF of its class,
and no case of finding 6. Both need every hand-over joined at the end, end
with the 200,000-cycle window of the size tests and print the counts.

Headroom at distance
--------------------

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and expectation
     - Covers
   * - ``span_km_sweep``
     - ``S2L_HEADROOM`` at 0, 10, 100 and 120 km and with ``HDRM_EXTRA``
       changed. With ``S2L_POOL_LIMIT`` at 15,000,000 and class 1 filling
       under a local pause, XOFF comes at half the shared pool of 120 km,
       changing to 100 km sends XON and the class fills to half the new
       shared pool, and going back to 120 km holds XOFF. Every XON must find
       the class below its XON level
     - Headroom formula, thresholds following ``SPAN_KM``
   * - ``alpha_shares``
     - Shared pool of 200,000 bytes, class 2 at alpha 1/4 fills alone, then
       class 5 at alpha 1. They must stop at S/5 and at half of what class 2
       left, within one frame below and eight above, and send no PFC change for
       20,000 cycles while held. The XON of class 2 must come within 400
       cycles of a cycle in which its status use passed the XON test
     - Dynamic thresholds, R2
   * - ``lossless_100km``, ``lossless_mix_100km`` (long)
     - 100 km of fiber with ``S2L_POOL_LIMIT`` cut to the headroom plus 1 MB.
       A local pause of every class for 900,000 cycles while the far end
       sends 8,000 frames of 60 to 9,212 bytes at line rate and the local
       switch 4,000, random pauses of 1,000 to 65,535 quanta from the far
       end, then random local pauses during the drain. No drop,
       order and exactly-once, use within ``P`` every cycle in both
       directions, and the headroom actually used is printed. The mix variant
       has classes 6 and 7 lossy (R14)
     - Lossless target, R1, R14

Every test prints the longest continuous XOFF that each partner received.
The R11 refresh cases at 10 ms are the ``r11_refresh_*`` runs of the long
list.

- No top-level test drops a frame for want of a segment (``cp_seg_drop``).
  The spill bench drops frames in ``seg_exhaust``.
- ``deep_reads_max`` runs its HBM slave at 1.3 us, the latency that the
  requirements give for 64 reads, beyond the 100 to 500 ns of the other
  tests. At 500 ns a class at line rate needs about 25 reads in flight.

Counter wrap and latched reads
------------------------------

APB can only clear a counter, so these tests preset counters through the
simulation model of the counter register file. A preset first writes the
counter over APB, which sets its live bit with a zero word, and then replaces
the word of slot ``8k + c`` once the write has left the fold pipeline. The
kind index ``k`` follows the counter implementation table of the register
map, and the register file's storage array is the bench's only reference into
the counter store.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and expectation
     - Covers
   * - ``counter_wrap``
     - Twelve counters of class 1 (local to span) and class 2 (span to local)
       are preset 1 to 5,000 events below 2^32, 2^64 or a carry into the high
       word: receive and transmit frames and bytes, and the accepted frames
       and bytes of both admission units. Twelve frames of 1,000 bytes then
       go each way. Each counter must equal its preset plus the model's count
       modulo 2^64, and the test fails if a count does not reach its wrap
     - Counter wrap at 2^32 and 2^64
   * - ``counter_tear``
     - ``LOCAL_RX_BYTES[3]`` is preset to 0x1_FFFF_F000. After a low-word
       read, 4,000 more bytes wrap the low word and another counter is
       cleared, and two high-word reads must still return 1. Then twelve
       rounds preset ``LOCAL_RX_BYTES[5]`` 15,300 bytes below n x 2^32 while
       32 frames of 1,000 bytes arrive at line rate, with 20 to 80 cycles
       between the low and the high read of each pair. Every pair must hold
       the bytes of every frame whose ``tlast`` came at least 12 cycles
       before the low read's first access cycle and none after it, and at
       least one pair must see the low word wrap between its two reads
     - Tear-free 64-bit reads
   * - ``counter_clear_cases``
     - A high-word read returns the current high word with no low-word read
       since reset, after a low-word read of another counter, and after the
       counter was cleared through its high word, through its low word with
       no strobe or by ``CNT_CLEAR.all``. A clear of another counter keeps
       the latched bits even with the word changed under them. A write of all
       ones with one strobe clears, ``CNT_CLEAR.all`` clears three preset
       counters, and counting starts from zero after it
     - Reading and clearing counters
