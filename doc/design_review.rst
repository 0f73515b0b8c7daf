Design review record
====================

The architecture was reviewed before design work by reviewers who had no part
in it, working concrete cases through it step by step. A second review of the
plan added cases S1 to S6. Each row gives the failing case, its severity, the
fix or the reason for none, and the test or run that covers it. A test named
here is in ``dv/tests/top_tests.txt``, ``dv/tests/long_tests.txt`` or a unit
bench's ``tests.txt``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Fixed per-class HBM rings each need a full headroom, so at 100 km only
       five lossless classes fit and most of the buffer is idle headroom
     - high
     - HBM is one pool of 64 KiB segments with a free list, and each class's
       ring is a chain of segments, so one shared headroom covers every class
     - TBD
   * - R2
     - XON hysteresis on the ring condition sat inside the XOFF band, so a
       class toggled on every evaluation and flooded span TX with PFC
     - high
     - The ring condition is gone. XON needs use below limit less
       ``XON_DELTA`` and XOFF wins a tie
     - TBD
   * - R3
     - Global bank alternation put all of one class's one-cell frames in one
       bank, which ran dry with half the pool free
     - high
     - A class's next cell comes from the bank opposite the cell it links
       from, with fallback to the other bank
     - TBD
   * - R4
     - Writes winning bank collisions held span TX near 75 Gb/s while jumbo
       frames arrived
     - medium
     - Reads win, writes are posted through per-bank queues, and a frame is
       appended only after its last cell has left the queue
     - TBD
   * - R5
     - Refill reservations ignored pool B's reserve and a lossless frame lost
       its tail
     - high
     - One reservation count in pool B. Ingress frames reserve a maximum frame
       at SOF and refill reads are issued only while free cells less all
       reservations cover the block
     - TBD
   * - R6
     - A write error left stale data that was read back as a good block
     - high
     - Block header with class, per-class sequence and a check. S3 adds an
       on-chip list of failed writes
     - TBD
   * - R7
     - SLVERR on a block holding a record header flushed the whole ring
     - high
     - The block header names the first record that starts in the block, and
       no error stops the ring. S6 extends this so no frame is lost
     - TBD
   * - R8
     - The reset state contradicted the pre-allocated tails, so a frame in the
       first cycle after reset had no cell
     - medium
     - Tails reset to fixed cells marked used, ready queues reset to constant
       cells
     - TBD
   * - R9
     - A spilling class under steady traffic never leaves spill mode
     - medium
     - Replaced by S4
     - TBD
   * - R10
     - A whole-block flush could overwrite unread data of the previous lap
     - medium
     - With segments a writer only writes blocks of its own tail segment
     - TBD
   * - R11
     - A refresh just below the pause time let the far end's timer lapse
       behind a jumbo frame
     - high
     - Refresh every half pause time, and no pause time below 512 quanta
     - TBD
   * - R12
     - The pause-reaction budget left out our own PFC frame and wire overhead
       and came to 41 cycles at 25 Gb/s
     - high
     - The scheduler commits by queued wire time with room for one PFC frame
     - TBD
   * - R13
     - The bandwidth budget used a 61-byte frame, while the worst is 65 bytes
       in two cells
     - low
     - Budget corrected to 0.702 cells a cycle
     - TBD
   * - R14
     - Lossy classes were left out of the shared total, so lossy traffic
       starved lossless classes
     - high
     - The total counts every class, and lossy classes tail-drop against their
       threshold and the shared pool
     - TBD
   * - S1
     - PFC vectors were sent and applied in class numbers, so a PCP map other
       than the identity paused the wrong priorities and overran the headroom
     - high
     - Timers are per wire priority. Received vectors and sent XOFF vectors are
       translated through the receive map of the direction concerned
     - TBD
   * - S2
     - Paused spilling classes took every pool B cell and stalled the refill of
       a class that was not paused, and a refill target under one maximum
       frame could hang a class
     - high
     - Each class is guaranteed cells for one maximum frame and one block of
       its own refill, and smaller refill targets are rejected
     - TBD
   * - S3
     - A failed HBM write, after a reset or on the rewrite of a flushed block,
       let old data pass every header test
     - high
     - Failed writes are kept on chip until the unpacker passes the block,
       which is then treated as bad
     - TBD
   * - S4
     - After one pause, a class under steady 60% load never left HBM
     - medium
     - When a class's ring is caught up its staged frames go straight to pool
       B, and its partial block is flushed at once
     - TBD
   * - S5
     - The gated spill clock could stay off through reset, so its synchronous
       reset never took effect
     - high
     - The clock-gate enable is forced high during reset
     - TBD
   * - S6
     - SLVERR on a refill read dropped frames that must be delivered flagged,
       and the drop count was ambiguous
     - medium
     - Each block header repeats the previous block's record-start map, and
       the newest block's map is kept on chip
     - TBD
