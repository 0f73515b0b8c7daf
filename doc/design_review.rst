Design review record
====================

The architecture was reviewed before design work by reviewers who had no part
in it, working concrete cases through it step by step. A second review of the
plan added cases S1 to S6, the review of the spill exit by hand-over added H1
to H10, and a review of the counter store (one register file with per-counter
deltas and a fold pipeline) added C1 to C7. A review of the near rule (M1),
the epoch boundary and the staged frames at the switch added N1 to N8, and
the review of the raised spill entry level and the join after the last
writer-1 append added HR1 to HR3. The review of the pool B claims and the
register limits added SP1 to SP4 next to L1 to L3, which were found by
reasoning. The review of the rule that a block recorded as a failed write
gives no record starts added FW1 to FW7, and the review of the rule that a
bad block's header whose record runs past the block is checked against the
next known start in a later burst added SH1 to SH3. Each row gives the
failing case, its severity, the fix or the reason for none, and the test or
run that covers it. A test named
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
     - Spill bench ``jumbo_segment``; top ``deep_r1_eight`` (all classes lossless and spilled; 100 km in the long list)
   * - R2
     - XON hysteresis on the ring condition sat inside the XOFF band, so a
       class toggled on every evaluation and flooded span TX with PFC
     - high
     - The ring condition is gone. XON needs use below limit less
       ``XON_DELTA`` and XOFF wins a tie
     - Top ``r2_hold``; adm bench ``l2s_hysteresis``, ``s2l_hysteresis``
   * - R3
     - Global bank alternation put all of one class's one-cell frames in one
       bank, which ran dry with half the pool free
     - high
     - A class's next cell comes from the bank opposite the cell it links
       from, with fallback to the other bank
     - Top ``r3_alternate``; cell bench ``alternate_a``, ``alternate_s``
   * - R4
     - Writes winning bank collisions held span TX near 75 Gb/s while jumbo
       frames arrived
     - medium
     - Reads win, writes are posted through per-bank queues, and a frame is
       appended only after its last cell has left the queue
     - Top ``r4_drain``; cell bench ``drain_rate_a``, ``drain_rate_b``, ``pressure_*`` and the read-after-write assertion
   * - R5
     - Refill reservations ignored pool B's reserve and a lossless frame lost
       its tail
     - high
     - One reservation count in pool B. Ingress frames reserve a maximum frame
       at SOF and refill reads are issued only while free cells less all
       reservations cover the block
     - Spill bench ``refill_pool_rule``; cell bench ``resv_a``, ``resv_s``; adm bench ``s2l_reserve_off`` (reserve kept with ``enable`` clear while a class spills); top ``deep_r5_reserve``
   * - R6
     - A write error left stale data that was read back as a good block
     - high
     - Block header with class, per-class sequence and a check. S3 adds an
       on-chip list of failed writes
     - Spill bench ``wr_err_stale``; top ``deep_wr_err``
   * - R7
     - SLVERR on a block holding a record header flushed the whole ring
     - high
     - The block header names the first record that starts in the block, and
       no error stops the ring. S6 extends this so no frame is lost
     - Spill bench ``rd_slverr_intact``, ``rd_slverr_garbage``; top ``deep_slverr_intact``, ``deep_slverr_garbage``
   * - R8
     - The reset state contradicted the pre-allocated tails, so a frame in the
       first cycle after reset had no cell
     - medium
     - Tails reset to fixed cells marked used, ready queues reset to constant
       cells
     - Top ``first_cycle``; cell bench ``reset_a``, ``reset_b``, ``reset_s`` with the conservation assertion
   * - R9
     - A spilling class under steady traffic never leaves spill mode
     - medium
     - Superseded by the hand-over. Once the ring is caught up, admission
       sends the class's next frame and every later one to pool B, pool B
       keeps them in a side run until the older frames are written, and the
       run joins the class list in one step
     - Spill bench ``handover``, ``handover_60``, ``handover_9212``,
       ``handover_reentry``; adm bench ``s2l_handover``; top
       ``handover_exit_60`` to ``handover_exit_9212``
   * - R10
     - A whole-block flush could overwrite unread data of the previous lap
     - medium
     - With segments a writer only writes blocks of its own tail segment
     - Spill bench ``flush_rewrite`` and the header read-back of ``jumbo_segment``
   * - R11
     - A refresh just below the pause time let the far end's timer lapse
       behind a jumbo frame
     - high
     - Refresh every half pause time, and no pause time below 512 quanta
     - Top ``r11_refresh_25``, ``r11_refresh_50``, ``r11_refresh_100`` (shortened); full length in the long list
   * - R12
     - The pause-reaction budget left out our own PFC frame and wire overhead
       and came to 41 cycles at 25 Gb/s
     - high
     - The scheduler commits by queued wire time with room for one PFC frame
     - Top ``r12_react_25``, ``r12_react_50``, ``r12_react_100``, ``pause_react_*``
   * - R13
     - The bandwidth budget used a 61-byte frame, while the worst is 65 bytes
       in two cells
     - low
     - Budget corrected to 0.702 cells a cycle
     - Top ``r13_small``; cell bench ``b2b_a``
   * - R14
     - Lossy classes were left out of the shared total, so lossy traffic
       starved lossless classes
     - high
     - The total counts every class, and lossy classes tail-drop against their
       threshold and the shared pool
     - Top ``lossy_flood``; adm bench ``l2s_lossy``, ``s2l_lossy``
   * - S1
     - PFC vectors were sent and applied in class numbers, so a PCP map other
       than the identity paused the wrong priorities and overran the headroom
     - high
     - Timers are per wire priority. Received vectors and sent XOFF vectors are
       translated through the receive map of the direction concerned
     - Top ``pcp_map``
   * - S2
     - Paused spilling classes took every pool B cell and stalled the refill of
       a class that was not paused, and a refill target under one maximum
       frame could hang a class
     - high
     - Each class is guaranteed cells for one maximum frame and one block of
       its own refill, and smaller refill targets are rejected
     - Spill bench ``refill_limit``, ``refill_pool_rule`` cover the limits; top ``deep_s2_guarantee`` (seven paused classes hold pool B while class 7 refills)
   * - S3
     - A failed HBM write, after a reset or on the rewrite of a flushed block,
       let old data pass every header test
     - high
     - Failed writes are kept on chip until the unpacker passes the block,
       which is then treated as bad
     - Spill bench ``wr_err_stale``, ``wr_err_list_full``; Murphi finding 3 in the ordering models
   * - S4
     - After one pause, a class under steady 60% load never left HBM
     - medium
     - When a class's ring is caught up its staged frames go straight to pool
       B, and its partial block is flushed at once
     - Superseded by the hand-over (R9). Top ``deep_load60`` from reset
   * - S5
     - The gated spill clock could stay off through reset, so its synchronous
       reset never took effect
     - high
     - The clock-gate enable is forced high during reset
     - Spill bench ``reset_mid`` and the reset checks of every spill test (enable high in reset)
   * - S6
     - SLVERR on a refill read dropped frames that must be delivered flagged,
       and the drop count was ambiguous
     - medium
     - Each block header repeats the previous block's record-start map, and
       the newest block's map is kept on chip
     - Spill bench ``rd_slverr_garbage``, ``rd_slverr_newest``, ``skip_at_ring_end``
   * - C1
     - A counter clear at F0 in c2 writes in c5. A read at F0 in c5, or a
       sweep fold of that slot at F0 in c4, reaches F2 after the clear has
       left F3, so forwarding from F3 alone returns and writes back the old
       word
     - low
     - No RTL fault, because the store already keeps the last two written
       sums with slot and valid bit and matches F3 first, then the older two.
       The specification states this history and its order
     - Regs bench ``c1_clear_read``, ``c1_clear_sweep``
   * - C2
     - The sweep takes a slot (word 1000, delta 7) in the cycle before a
       clear of every counter, and a literal reading zeroes only its copied
       delta, so 1000 is written back with the live bit set
     - low
     - No RTL fault. The specification says the operations in F1 and F2
       become zero writes with the live bit set, and that the live bit is
       sampled in F0
     - Regs bench ``c2_clear_all_fold`` (folds in F1 and in F2 at the clear)
   * - C3
     - An event in the first access cycle of a write to ``CNT_CLEAR`` is lost
       if the clear zeroes every delta
     - low
     - No RTL fault. The specification says every delta restarts from the
       events of that cycle, and the meeting table names ``CNT_CLEAR.all``
     - Regs bench ``c3_clear_event``
   * - C4
     - Five frames folded into word 5, then a reset with no access. The live
       bits' gated clock was not enabled in reset, so the count would survive
     - high
     - No RTL fault. The clock-gate enable of the live bits includes reset,
       and the stage and history valid bits reset. The specification says
       so
     - Regs bench ``c4_reset_live`` (read in the first cycle after reset)
   * - C5
     - The meeting table promised every read the events before its first
       access cycle, while a high-word read of the latched counter returns
       bits latched by the earlier low-word read
     - low
     - No RTL fault. The table row is limited to low-word reads and to
       high-word reads that return the current high word, and a row gives
       the latched case
     - Regs bench ``c5_high_latch``
   * - C6
     - A low read of ``LOCAL_RX_BYTES[0]`` returns ``0xFFFFFFF0``, 100 bytes
       arrive and ``SPAN_RX_ERR[3]`` is cleared. The RTL released the latch
       on any counter clear, so the high read returned 1 and the pair tore
     - low
     - RTL fixed: only a clear of the latched counter (either word) or
       ``CNT_CLEAR.all`` releases the latch, which reset invalidates. The
       specification names the clears and the state after reset
     - Regs bench ``c6_other_clear``
   * - C7
     - ``HBM_LOST_FRAMES`` was defined per frame while its source pulses once
       per run of skipped lanes, and ``REFILL_FRAMES`` excluded drain-through
       frames that its source counts
     - low
     - The counter table follows the spill unit's events: runs of lost
       records, and every frame appended through the refill writer. The spill
       unit is unchanged
     - Regs bench ``c7_deep_events`` (the store's side only)
   * - H1
     - Side-run cells counted against the refill limit. A class whose ring
       caught up near its limit filled it with its side run, refill of its
       older frames stopped, and the join waited on them for good
     - high
     - Pool B exports the class list's cells alone (``o_main_cells``), and
       the refill limit, the guarantee and drain-through use it. The entry
       rule still counts the side run (reviewer's fix)
     - Spill bench ``handover``, ``handover_reentry`` (refill against the pool
       model's main-list cells); the case itself has no test yet
   * - H2
     - A bad block holding the epoch boundary waited for the next block's
       start map, which cannot be read before the join
     - high
     - The packer keeps the start map of the last block read before the
       join (the boundary block, or the block before it when the boundary is
       lane 1), the boundary counts as a known record start, and a bad block
       waits only for a block that can be read before the join (reviewer's
       fix)
     - Spill bench ``rd_err_boundary`` (boundary inside a block, garbage on
       the reads before and after the join) and ``rd_err_boundary_lane1``
       (boundary at lane 1); assertion ``a_wait_before_bnd`` of the unpacker
   * - H3
     - An errored side frame open at the join left the hop cell with no frame
       table entry, so the reader took a stale length
     - high
     - The hop cell's entry is written at the append of the first good frame
       after it, from the side run or from the next good append of the class
       (reviewer's first fix, merged with H4)
     - Assertion ``a_read_length`` of pool B on every test; no directed test
       yet
   * - H4
     - A side frame that had ended but was still in the append FIFO at the
       join made the run look empty, so the frame was never linked
     - high
     - The run head is kept per class, the run holds a frame while the side
       tail differs from it or a side frame is open, and the hop cell's entry
       is written at an append (reviewer's fix)
     - Assertions ``a_side_hidden``, ``a_run_empty`` and the conservation
       check of pool B on every test; no directed test yet
   * - H5
     - A refill read and a drain-through a cycle apart both passed the same
       lagging ``i_pb_avail`` and took cells of the ingress reservation
     - high
     - Every pool B test of the spill unit subtracts the unit's own
       reservations of the last ``AVAIL_LAT`` + 2 cycles (reviewer's first
       fix)
     - No directed test yet
   * - H6
     - The boundary was set at a change of epoch from the previous record, so
       an epoch that left no record went unmarked and a newer frame passed the
       writer-1 gate before the join
     - high
     - The boundary is the first record whose epoch differs from the unit's
       own epoch of the class (reviewer's first fix)
     - Model ``pipe_spec`` and witness ``pipe_boundary_prev``; spill bench
       ``handover_reentry`` and assertion ``a_wr1_epoch``; the directed test
       ``handover_epoch_no_record`` does not exist yet
   * - H7
     - The design notes put ``o_pb_join`` on the gated clock, where it could
       stay high and join the class again and again
     - low
     - The request is on the ungated clock in every document, and an
       assertion checks it is a one-cycle pulse (reviewer's fix)
     - Assertion ``a_join_pulse`` in the spill unit
   * - H8
     - Joins of two classes could fall in one cycle, and nothing bounded the
       wait for a writer-0 idle cycle
     - low
     - One join a cycle in round-robin order. The interface specification
       limits a receive port to two beats in any three cycles (with the
       exceptions it names), so the round robin takes a join within 24
       cycles (row HR3 gives the whole bound). Round robin is used in place of
       a fixed priority so that a class that hands over again quickly cannot
       hold back the others
     - No test of two joins in one cycle yet, and no assertion of the bound
   * - H9
     - A class at its boundary stayed eligible and issued reads of zero lanes
     - low
     - A class is eligible only while its read position is below its
       committed pointer and, before the join, below its boundary
       (reviewer's fix)
     - No directed test yet
   * - H10
     - The join's new side tail was a cell that no reservation covered
     - low
     - Pool B reserves one cell per class from the first side-run SOF to the
       join, and admission counts a hand-over SOF beat twice in its room test
       and needs one more cell for it. This closes the lag that counting
       pending joins alone would leave
     - Adm bench ``s2l_handover`` (no hand-over without the join cell);
       assertion ``a_join_resv`` of pool B
   * - M1
     - Found in simulation after the review, not by it. Under steady load the
       ring is never exactly caught up, because every frame arriving while it
       is not is packed, so admission never hands the class over and the
       class stays in spill mode (R9 again)
     - high
     - ``o_caught_up`` is set while the ring is near (read position less than
       64 blocks behind the last packed record). Drain-through keeps the
       exact condition. Reviewed with N1 to N8: order does not depend on the
       near bit as long as drain-through, the join request and the per-class
       guarantee use exact or epoch-aware conditions, which the RTL does
     - Model ``pipe_near``; spill bench ``handover``, ``handover_60``,
       ``handover_9212``, ``handover_reentry``; top ``handover_exit_60`` to
       ``handover_exit_9212``
   * - M2
     - Found in simulation after the review, not by it. Classes 0 to 3 hold
       pool B and class 5 enters spill mode. Its unused 152-cell guarantee
       is counted in ``o_pb_resv`` with no free cells behind it, so pool B's
       ``o_avail_cells`` reaches −78, and its reads inside the guarantee
       ignore ``i_pb_avail`` and take the last free cells. R5 and S2
       disagree
     - high
     - A class's guarantee is fixed when its ring first takes data, at its
       own cells and reservations plus the free cells then available beyond
       one maximum frame, up to 152. Claims are taken off the unit's view of
       ``i_pb_avail`` like reads. Reads inside the guarantee keep skipping
       the ``avail`` test, because they use cells the class already holds.
       Requiring ``avail ≥ 12`` for them as well was rejected, because the
       class's own unused guarantee is part of ``o_pb_resv`` and would then
       block its own refill once pool B is otherwise full, which is S2's case
     - Spill bench ``guarantee_cap``; top ``deep_r5_full``,
       ``deep_r5_reserve``, ``deep_s2_guarantee``
   * - N1
     - The staged-frame rule of the spill notes named ``o_caught_up`` (the
       near bit) as the drain-through condition. A frame staged while 61
       older records were still in the ring would then be appended ahead of
       them
     - high
     - The RTL drains a staged frame only on the exact caught-up condition.
       The notes name the exact condition for drain-through and keep the
       near bit for admission only
     - Order is checked on every frame in the top ``handover_*`` tests and
       the spill bench ``handover`` tests
   * - N2
     - The design notes built the join request from "the caught-up bits". On
       the near bit the join would expose the side run while older records
       were unread, and on the exact bit a class that re-entered spill mode
       behind its boundary would never join
     - high
     - The join request is raised once the unit holds no frame of its own
       epoch, with the ring counted up to the epoch boundary, which is what
       the RTL does. The design notes say so
     - Models ``pipe_spec`` and ``pipe_near`` (join on the epoch-aware
       condition); top ``handover_churn``
   * - N3
     - After a hand-over ``SPILL_MODE`` reads zero while the ring still holds
       records, so a write to ``HBM_BASE_LO``, ``HBM_BASE_HI`` or
       ``SEG_COUNT`` was accepted and later refill reads went to the new area
     - high
     - The three writes are also refused while ``SPILL_MODE.clk_en`` is set,
       which stays set while any ring holds data or any hand-over has not
       joined. An idle class still holds its newest segment, so a
       ``SEG_COUNT`` write is also refused below the number of segments the
       spill unit has taken since reset, which covers the free list and the
       segment held ready as well
     - Top ``reg_hbm_clk_en``, ``reg_seg_held``; regs bench
       ``c8_seg_held``
   * - N4
     - A read error on the block just before a block-aligned epoch boundary
       finds no kept start map, because only the boundary block's map is
       kept, so the frames of that block are lost or the class waits for a
       join that needs them
     - high
     - The packer keeps the record starts of the block holding the last lane
       before the boundary: the boundary block, or the block before it when
       the boundary is at lane 1. The unpacker uses them while reads stop at
       the boundary (the rest of H2)
     - Spill bench ``rd_err_boundary``, ``rd_err_boundary_lane1``
   * - N5
     - A class whose first spilled frame fails the drain test for lack of
       pool B room gets its 152-cell guarantee counted with no free cells
       behind it, and refill reads inside the guarantee do not test
       ``i_pb_avail``, so promised cells can run out
     - high
     - The guarantee is capped by the free cells when the ring first takes
       data (row M2). Hard room for reads inside the guarantee was rejected
       for the reason given there
     - Spill bench ``guarantee_cap``; top ``deep_r5_full``
   * - N6
     - Under load the ring is still up to 64 blocks behind at the hand-over,
       so frames staged before the switch are packed and written after the
       spill bit falls (at least 512 bytes a hand-over)
     - medium
     - None yet. Keeping those frames on chip needs per-class staging, and
       stating the weaker property would change the requirement
     - Top ``handover_exit_*`` (failing, listed)
   * - N7
     - "Caught up" names both the exact condition and the near bit, and the
       two documents define near differently (unread blocks, or blocks
       behind the last packed record)
     - low
     - The spill notes define the exact condition and the near bit once each,
       and every other use names one of them
     - Not a test matter
   * - N8
     - The hand-over bound omitted two exceptions (the room test with the
       join cell, a dropped SOF) and the refill rate it assumes. With
       ``REFILL_CELLS`` at 152 a class has at most 19 reads in flight, below
       line rate at 500 ns, so the lag can stay above 64 blocks
     - low
     - The hand-over bound lists both exceptions and the ``REFILL_CELLS``
       condition
     - Not a test matter
   * - M3
     - Found after the review. ``SPILL_CTRL.enable`` is cleared while class 2
       still spills, and pool B shows 300 cells free less reservations. With
       ``enable`` clear ``adm_s2l`` tested only one maximum frame, so it
       started a class 3 jumbo frame in pool B while the spill unit, not yet
       seeing it, could claim its 169 cells for drain-through and refill. Pool
       B's free cells fall 13 below its reservations
     - high
     - While a class's spill bit is set or its hand-over has not joined,
       ``adm_s2l`` sends a frame to pool B, or hands a class over, only with
       ``RESERVE_CELLS`` free. With ``enable`` clear such a frame cannot spill
       and is dropped, as an overrun if it is lossless
     - Adm bench ``s2l_reserve_off``
   * - M4
     - Found by reasoning after the review. ``RESERVE_CELLS`` is 314 and
       ``o_avail_cells`` 315. Class 1's ring first takes data and claims a
       152-cell guarantee (the cap of row M2 allowed 167), leaving 163 in the
       spill unit's view. ``adm_s2l``, which sees the claim only some cycles
       later, starts a class 5 jumbo frame in pool B (144 cells), and the
       spill unit, which does not see that frame yet, drains a 144-cell frame
       of a class in hand-over through and issues one refill read. Pool B's
       ``o_avail_cells`` reaches 315 − 152 − 144 − 144 − 8 = −133. The
       ``RESERVE_CELLS`` floor covers the two writers' claims in that window
       but not a guarantee claim
     - high
     - A guarantee takes only free cells beyond ``RESERVE_CELLS`` and 10 more
       in the spill unit's view (SP1), so after a claim the unit's view still
       holds the room admission needs, and the ``RESERVE_CELLS`` floor covers
       the claims that follow in the window. The top level asserts that pool
       B's free cells less every reservation (``o_avail_cells``) stay at zero
       or above, and the testbench binds the same property into pool B
     - Spill bench ``guarantee_reserve_part``, ``guarantee_reserve_none``,
       ``guarantee_reserve_full`` (the claim rule); assertion
       ``a_pool_b_avail_floor`` of ``gtm_top`` and ``p_avail_floor`` bound
       into pool B, in every top test. Top ``deep_m4_window`` reaches the
       window (a ring's first data, a drain-through frame of about 75 cells
       and an admission start within 8 cycles, with ``o_avail_cells`` under
       461 before them). Staging holds the first-data frame while an earlier
       maximum frame leaves it, so the two spill-unit claims are decided
       together. The −133 case itself, with a 144-cell drain-through frame
       decided beside the guarantee claim, is not reached, because its EOF
       would have to arrive while the earlier frame still leaves staging
   * - HR1
     - Six lossless classes of 65-byte frames spill together and sit at their
       480-cell refill limit, leaving pool B 1,200 cells free less
       reservations. Classes 0, 1 and 2 hand over in turn, and each rise of
       about 372 cells stays below its raised level. Pool B falls to 84
       cells, below ``RESERVE_CELLS`` (432), so the pool-low part of the set
       rule sends all three back to spill mode at their next SOF, and the
       cycle repeats while the load lasts
     - medium
     - A hand-over also needs ``RESERVE_CELLS + HANDOVER_CELLS + 1`` free
       cells less reservations, and every earlier hand-over of any class
       joined, so one rise at a time is taken from free cells above the
       reserve. A class that finds no room stays in spill mode
     - Adm bench ``s2l_handover_room``, ``s2l_reserve_off``
   * - HR2
     - The derivation of ``HANDOVER_CELLS`` counted 64 ring blocks at 8
       cells and left out refill reads in flight (up to
       ``REFILL_CELLS + 8 - SPILL_CELLS`` cells) and older frames still in
       staging, so it did not bound the rise. No failing load was found,
       because the densest records (65 to 72 bytes) give at most 399 cells
       for 64 blocks
     - low
     - The admission notes give the three parts of the rise, the margin
       (56 staged 65-byte frames at the reset values, 53 with
       ``REFILL_CELLS = SPILL_CELLS - 1``) and say that the level is a design
       margin. A rise past it re-enters spill mode and hands over later
     - Adm bench ``s2l_raised_level``; top ``handover_65``
   * - HR3
     - The join bound was given as 48 cycles in the ordering notes and as 24
       in the deep path notes and row H8. The ordering notes put the join
       request two cycles after the last older EOF beat, the deep path notes
       one. The notes did not say that the round robin passes over a class
       whose writer-1 frames wait for their append, without which class 7
       could wait for seven other classes' appends
     - low
     - The join is taken at most 48 cycles after ``o_pb_join`` (24 for the
       last append, then 24 for the round robin), in the ordering notes and
       the deep path notes alike, and a class with waiting writer-1 frames is
       passed over. The request is described as following the EOF beat,
       without a count of cycles
     - Formal ``cell_handover_writer`` (``a_join_after_append``) and cover
       ``c_join_held``
   * - L1
     - Found by reasoning. With ``SEG_COUNT`` 1 a ring that fills its only
       segment never releases it, because a release waits for the successor
       lookup. With all eight classes spilling, an area of 8 segments or fewer
       lets every class fill its only segment, and every later spilled frame
       is dropped for good
     - high
     - ``SEG_COUNT`` writes below 9 (one segment per class and one more) are
       refused with ``PSLVERR``. With 9, a segment is free or held ready, or
       some class holds two and frees the older one once its reads pass it
     - Spill bench ``seg_min_eight`` (with 8 segments its second round
       delivers no frame, with 9 every class delivers); regs bench
       ``map_limits``
   * - L2
     - Row N8 restated. With ``REFILL_CELLS`` at 152 one class refilling
       alone keeps at most 19 reads in flight, about 77 Gb/s at 500 ns, so a
       class under sustained line rate never catches up
     - high
     - ``REFILL_CELLS`` below 448 is refused: 36 reads of 8 cells (700 ns at
       one block every 19.84 ns) and 160 cells in pool B. The spill notes give
       the derivation (refill target)
     - Spill bench ``refill_alone_9212`` (local TX modelled at 0.5 cells a
       cycle), ``refill_alone_mix``; regs bench ``map_limits``
   * - L3
     - Found by reasoning. Pool B counts a writer-1 cell as used three cycles
       before ``o_pb_resv`` drops its reservation, so ``o_avail_cells`` can
       show 3 cells fewer than the claims leave
     - low
     - The ``RESERVE_CELLS`` floor counts these 3 cells and is 317, so the
       asserted ``o_avail_cells`` itself stays at zero or above
     - Assertions ``a_pool_b_avail_floor`` and ``p_avail_floor``
   * - L4
     - Found in simulation (top ``deep_s2_hold``). Pool B is nearly full and
       every class holds its guarantee. Two cells of class 0 are dequeued and
       show as free before ``o_pb_resv`` takes them back, so the spill unit
       sees ``avail`` at exactly 12 and issues a read of 8 cells. Writer 1 then
       writes four cells of class 6, which pool B counts as used three cycles
       before ``o_pb_resv`` releases them, and ``o_avail_cells`` reaches −1.
       No cell is short, because the reservations still count cells already
       written
     - low
     - The room tests of refill and drain-through keep 5 cells of slack
       instead of 4 (``AVAIL_SLACK``), the two lags that row L3 added to the
       ``RESERVE_CELLS`` floor
     - Top ``deep_s2_hold`` (assertion ``a_pool_b_avail_floor``)
   * - SP1
     - ``RESERVE_CELLS`` 317 and both views at 328. Admission sends five
       one-beat hand-over frames and a jumbo frame (155 cells) while class 6's
       ring first takes data and claims the 11 cells above ``RESERVE_CELLS``,
       and class 7 drains 151 cells through and issues two reads. Pool B ends
       5 cells below its reservations, 10 with the floor's lag terms
     - medium
     - A guarantee takes only cells beyond ``RESERVE_CELLS`` plus 10, the
       one-beat frames and join cells admission can send ahead of its
       maximum frame in the window (reviewer's first fix). The floor is 317
     - Spill bench ``guarantee_reserve_*`` (claim with the margin);
       assertions ``a_pool_b_avail_floor`` and ``p_avail_floor``; top
       ``deep_sp1_window`` with one or two one-beat frames that are not
       hand-overs, because a hand-over needs ``RESERVE_CELLS`` +
       ``HANDOVER_CELLS`` + 1 cells (row HR1) and cannot start near the floor
   * - SP2
     - Reset values. Local TX pauses classes 0 to 6, which hold pool B, and
       classes 6 and 7 spill by the pool-low rule, so class 7, which is not
       paused, gets no guarantee. Paused class 6 keeps refilling outside its
       guarantee and takes every cell class 7 frees, so class 7 stops until
       the pauses end (S2 again)
     - high
     - A class whose local TX is paused reads only inside its guarantee and
       drains nothing through (``i_tx_paused``, reviewer's fix a). The
       reviewer's fix b, a full guarantee below ``RESERVE_CELLS`` with 152
       cells more in the floor, was not taken, because it would raise the
       floor to 479, above the reset value, and fix a closes the case
     - Every spill bench test with a paused class runs under the rule
       (``guarantee_cap``, ``refill_limit``, the held rings); top
       ``deep_sp2_paused``
   * - SP3
     - The refill target left out the cells of the next frame that writer 1
       adds while the completed frame waits for its dequeue. In the spill
       bench, with local TX at line rate, one class fell just short of line
       rate at 400 cells
     - medium
     - The target counts 16 cells for them and 200 ns beyond the read
       latency, and the floor is 448. The reviewer's count of one read fewer
       under the strict compare was not taken: with 144 cells the 32nd read
       is issued at 392 cells, below 400
     - Spill bench ``refill_alone_9212`` at 448 (probe runs reached line
       rate at 416 and 448 and fell short at 400)
   * - SP4
     - ``SEG_COUNT`` 9 is accepted with the reset pool limit of 62 MB, and a
       lossless class whose ring passes about nine segments loses spilled
       frames
     - low
     - The register map states the lossless rule ``SEG_COUNT`` ≥
       ``ceil(S2L_POOL_LIMIT × 256 / (248 × 65,536)) + 17`` (994 at reset),
       and the interface specification makes the no-drop promise depend on
       it. The block does not check it, because the two registers are written
       separately
     - Not a test matter; ``seg_min_eight`` runs below the rule and counts
       its drops
   * - FW1
     - A full block whose write fails with the commit inside it is read in two
       bursts while refill chases the commit pointer. The first burst retired
       the failed-write entry, and the second took a stale tail as good, so
       the record crossing into the next block left without ``err`` and with
       old bytes
     - high
     - A failed write records the lanes it filled (all 32 for a full block,
       the commit lane for a flush), and its entry or range retires only when
       a read reaches that far
     - Spill bench ``wr_err_split_read``, ``wr_err_split_read_range``;
       assertion ``a_fail_held``
   * - FW2
     - A bad block read in two bursts waits for its successor's map while its
       second burst is the same block again
     - medium
     - No hang: the wait ends when the class's second burst lands, whatever
       block it reads, and the records whose headers lie in the first burst
       are then skipped and counted. With FW1 this is the usual outcome of one
       failed full write under chase (known issues). A per-class register of
       the successor's header would keep those records and is not built
     - Spill bench ``rd_err_chasing``, ``rd_err_chasing_garbage``,
       ``wr_err_split_read``
   * - FW3
     - A record delimited by the starts alone ran on through a block whose
       starts are unknown (its successor a failed write) and took in the
       records after it, 9,280 bytes in the worked case
     - high
     - Such a record ends at the first lane of a later bad block whose starts
       are unknown, or after 1,153 lanes, and the lanes after the cut are
       skipped and counted
     - Spill bench ``cut_at_unknown``; top ``deep_wr_err_stale``,
       ``deep_wr_err_stale_seed2``
   * - FW4
     - With the failed-write list full, a range of many blocks gives no record
       starts, so one skip run passes the 16,383-byte field of ``lost`` and
       good records inside the range are lost
     - medium
     - The byte count saturates and the charge return, made per burst, stays
       exact. The loss inside a range is the cost of the range and is listed
       in the known issues. Runs are not split
     - No test of a range over many blocks
   * - FW5
     - A range retirement and a new failure of the same class in one cycle
       could forget the failure
     - medium
     - No change: the new failure starts a fresh range at its own block, as
       the deep path section states
     - Assertions ``a_fail_held``, ``a_fail_kept``, ``a_range_kept`` in every
       spill-bench and top test; no directed test of the coincidence
   * - FW6
     - A record delimited by the starts alone over 1,153 lanes was delivered
       with 9,216 bytes
     - low
     - Delivered with 9,212 bytes, and its charge is unchanged
     - Spill bench ``blind_max_record``
   * - FW7
     - The rule could be read as dropping the packer's own starts, an empty
       partial successor matched no rule, and "two bad blocks in a row"
       contradicted the use of a bad block's good header
     - low
     - Reworded: the exclusion applies to headers read from HBM, the packer's
       starts are always used, and the two-block sentence names a second
       block with a read error, a failed header or a failed-write record
     - Spill bench ``stale_successor``
   * - SH1
     - A record delimited by the starts whose read stops at the end of its
       block, at the committed pointer or at a hand-over's epoch boundary,
       would wait for a burst that is never read before the join, so the
       class would never join and its charge would stay held
     - high
     - No change to the RTL: the read carries ``at_commit`` when the position
       after it equals the read limit (the committed pointer or the live
       epoch boundary), which for a read to the block's end is lane 1 of the
       next block. The rule now names the epoch boundary and the block's end
     - Spill bench ``cand_commit_end``, ``cand_boundary_end``,
       ``cand_segment_end``, ``stale_hdr_ring_end``
   * - SH2
     - A stale header whose length ends exactly at its block's end would
       still fit, so the record was cut there and the next lane, which holds
       payload, was parsed as a header in a good block
     - medium
     - A length that reaches the end of its block is decided by the next
       burst, like one that runs past it
     - Spill bench ``cand_stale_lane31`` (a well-formed header forged at the
       next block's lane 1), ``stale_hdr_burst_end``
   * - SH3
     - A record cut at a bad block of unknown starts after exactly 1,153
       lanes had two lengths in the rule (9,216 and 9,212 bytes), and a
       candidate of 1,152 payload lanes capped at a burst end could not tell
       a cut from an end at the next known start
     - low
     - The cut gives 9,212 bytes. The capped candidate's full last cell is
       held until the class's next burst, like any cell whose end that burst
       decides
     - Spill bench ``cand_max_9212_cut``, ``cand_max_9210_cut``,
       ``cand_max_9210_held``, ``stale_hdr_max``
