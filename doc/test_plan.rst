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
   * - Pause reaction
     - No frame of a class paused by a received PFC starts later than 32
       cycles after that PFC frame's ``tlast`` and before its time has run out
     - Pause reaction target
   * - PFC content
     - Destination, opcode, source address, padding, length, the pause time,
       every priority of a class named alike, XON only after XOFF, every XOFF
       class named in every frame, a refresh offered no earlier than half the
       pause time less two quanta after the previous frame was offered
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
     - ``SPILL_CELLS`` 200 and ``REFILL_CELLS`` 160 on every class, a short
       pause of every class, then 1,200 frames of every size at line rate:
       local TX at 97 Gb/s or more while the classes run through HBM
     - Line rate through the HBM path
   * - ``deep_load60``
     - 2,000 frames each way at 60% load without pauses: no byte written to
       HBM and the spill clock enable high in under 1% of cycles
     - Power target
   * - ``handover_exit_60``, ``handover_exit_65``, ``handover_exit_300``,
       ``handover_exit_1500``, ``handover_exit_9212``
     - A local pause of class 0 for 20,000 cycles under a steady 60% load of
       frames of one size from span RX, then XON. The class must leave spill
       mode within 300,000 cycles, and over the next 200,000 cycles no byte
       may be written to HBM and the spill clock enable may be high in under
       1% of cycles. The time from the XON to the exit is printed
     - Spill exit by hand-over, power target after a pause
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
   * - ``deep_r1_eight``
     - ``SPAN_KM`` 10, every class lossless. A long local pause of every
       class (refreshed every 60,000 cycles) while 700 frames of every size
       arrive, so every ``S2L_SPILL_FRAMES[c]`` is nonzero. Then 300 more frames with random
       local pauses. No drop, no overrun, no segment drop
     - R1
   * - ``deep_r5_reserve``
     - ``SPILL_CELLS`` 1,200 and ``REFILL_CELLS`` 1,100 on classes 0 to 3,
       which are paused, so pool B and not the class limits stops their
       refill. 40 frames of 9,212 bytes of class 5 arrive among theirs. At
       least one class 5 frame must start with refill reads outstanding and
       one with under 300 pool B cells free, and no frame is dropped. The
       least pool B free count is printed
     - R5
   * - ``deep_line_rate_small``
     - ``SPILL_CELLS`` 200 and ``REFILL_CELLS`` 160 on every class, a pause of
       every class, then 10,000 frames of 65 bytes on all eight priorities.
       Local TX at 97 Gb/s or more, every class spilled, and the record bytes
       of the spilled frames (80 bytes each) fill at least 95% of the write
       bursts' 248 record bytes
     - Line rate through HBM with small frames, burst fill

Long runs
---------

``dv/tests/long_tests.txt`` holds the R11 tests with a pause time of
``0xFFFF`` held for 4,000,000 cycles (10 ms) at each local rate, ``line_rate``
with 5,000 frames each way, and ``line_rate_100km``, which keeps the reset
configuration (100 km of fiber, 196,000 cycles each way, and the HBM path with
500 ns reads and 20% backpressure) for 3,000 frames each way.
``deep_r1_eight_100km`` is ``deep_r1_eight`` at ``SPAN_KM`` 100.

Not covered yet
---------------

- The fill of a write burst is measured as record bytes over bursts, not per
  burst, because the HBM slave sees every strobe set.
- The hand-over's corner cases (an errored side frame open at the join, a
  side frame still in the append FIFO, joins of two classes in one cycle, a
  bad block at the epoch boundary, the cases of the ordering models' findings
  5 to 7) have no directed top-level test yet.
- In ``deep_slverr_intact`` the flagged frames are counted and bounded, but
  which frames were flagged is not predicted from the errored burst.
- Apart from the ``deep_`` tests, the tests above run with
  ``SPILL_CTRL.enable`` clear, ``SPAN_KM`` of 0 and ``S2L_POOL_LIMIT`` of
  150,000 bytes, so pool B alone holds the span-to-local backlog.
- A 100 km span with the default deep configuration.
- Per-class counter values (only the sums over classes are compared, except
  the PFC counters).
- DRR weights and strict priority are exercised but their shares are not
  measured.
- Functional cover points are not collected yet.
