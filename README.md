# Garlic-TM

Garlic-TM is the traffic manager of a lossless long-haul Ethernet extender. One
instance joins a local 25/50/100 Gb/s port to a 100 Gb/s span port, terminates
priority flow control (IEEE 802.1Qbb) for eight classes on both sides, and
buffers the span-to-local direction deeply enough for a 120 km span by spilling
classes from on-chip SRAM to rings in HBM.

```
 local RX --> pfc rx --> adm_l2s --> pool A (4,096 cells) --> sched --> pfc tx --> span TX
                |  pause              | XOFF -----------------------------> pfc tx --> local TX
 span RX  --> pfc rx --> adm_s2l --+-> pool B (4,096 cells) --> sched --> pfc tx --> local TX
                |  pause           |        ^ refill            | XOFF ---> pfc tx --> span TX
                |                  +-> staging -> packer -> AXI4 -> HBM rings -> tracker -> unpacker
 APB --> regs (configuration, status, counters, interrupt)
```

## Features

- Four 512-bit AXI4-Stream MAC-client ports with a per-frame error flag, one
  512-bit AXI4 master toward HBM with 64 read tags, APB4 registers and a level
  interrupt. One 400 MHz clock and one synchronous reset.
- Priority flow control on both ports: PFC parsing with PCP-to-class maps,
  eight 18-bit timers per port in that port's own quanta from an exact phase
  accumulator, rescaling of running local timers when the local rate changes
  between 25, 50 and 100 Gb/s, PFC insertion between frames with refresh every
  half pause time. Vectors are translated between wire priorities and classes.
- Admission per direction: per-class and total use over all classes, dynamic
  thresholds by alpha shift, a shared pool with XOFF when it is full, XON
  hysteresis, tail drop on lossy classes only, overrun counting. The
  span-to-local headroom is computed from the span-length register (122,500
  bytes a kilometre of round trip plus two maximum frames plus a margin).
- Two cell pools of 4,096 64-byte cells in banked single-port RAM, with
  per-class linked lists, pre-allocated tails, per-bank free bitmaps with a
  pipelined search, posted per-bank write queues, reads winning collisions,
  two writers on pool B with class interleaving, and a reservation count shared
  by ingress and refill.
- The deep path: store-and-forward staging, a packer that fills 256-byte HBM
  bursts end to end with per-class partial blocks, a shared pool of 64 KiB
  segments chained per class, commit on write response, round-robin refill
  with per-class targets and guarantees, a 64-tag tracker with in-order
  release per class, an unpacker into pool B, error handling that delivers
  damaged frames flagged, and a gated clock.
- Exit from spill mode by hand-over: a class whose ring is (nearly) caught up
  goes back to pool B at its next SOF with no gap in its traffic. Frames written
  after the switch wait on a per-class side run in pool B that joins the class
  list in one step once the older frames are in and appended, and per-class
  epoch bits keep a re-entry during the hand-over in order. One hand-over is
  open at a time, and a class just handed over spills again only 512 cells
  above its spill threshold until it has joined and drained.
- Register floors that keep the block live, refused below with PSLVERR:
  `QUANTA_STEP` of at least 4 (the 25 Gb/s port shifts the step right by two),
  every `DRR_QUANTUM` of at least 1, `SEG_COUNT` of at least 9, `REFILL_CELLS`
  of at least 448 (line rate with one class refilling alone at 500 ns) and
  `RESERVE_CELLS` of at least 317. Pool B's free cells less every reservation
  never fall below zero, which an assertion checks every cycle.
- Two egress schedulers, strict priority over deficit round robin, pause-aware
  and frame-granular, committing by queued wire time.
- Per-class 64-bit counters in one register-file macro with per-counter deltas
  and a fold pipeline, tear-free 64-bit reads with a fixed four wait states,
  sticky interrupt causes, and a C register header checked in the testbench.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, with `rtl/gtm.f` listing the whole block |
| `dv/` | testbench, bus-functional models, reference model, unit benches, formal harnesses, Murphi models, coverage exclusions, planted-fault table, test inputs |
| `doc/` | interface specification (`interface.rst`), design notes, review record, test plan, formal and implementation notes |
| `syn/` | synthesis, timing and layout configuration and report checks for the ASAP7 flow |
| `sw/` | C register header |

## Build and test

The test command, run by CI from a clean clone:

```
make lint elab formal && make -j 8 test && make coverage
```

`.ci/run` installs ccache and time with apt and scapy from PyPI, runs lint and
elab, then builds every bench (`make benches`) while `make formal` runs beside
it in its own folder. It then runs `make test` and `make coverage`, and beside
them, at a lower priority, the planted faults of every unit whose own tests all
pass (`make mutants MUTANT_UNITS="cell regs adm sched pfc spill"`, three copies
at a time for every four cores). Bench C++ goes through ccache with the cache in the
build folder, so a fault's copy recompiles only the files its fault changes.
The benches compile the code that runs once (construction, reset) without
optimization. The run prints the wall and CPU time of each step and of the
whole run.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole block, the C header against the register tables, and the RTL against `verible-verilog-format` |
| `make elab` | Yosys reads the block and fails on any latch, combinational loop, undriven or multiply driven net |
| `make benches` | builds every bench without running a test |
| `make test` | unit benches (`gtm_cell`, `gtm_adm`, `gtm_spill`, `gtm_regs`, the ASAP7 RAM mapping, and `gtm_sched_arb` in Icarus, four-state and without coverage) and the top-level tests, self-checking, fixed seeds, `TEST_JOBS` (4) tests at a time, each stopped and failed after `TEST_TIMEOUT` (1,200 s). Every Verilator bench counts coverage. Tests listed in `dv/tests/known_failures.txt` run and report their failure without failing the target |
| `make formal` | SymbiYosys proofs (spill ordering rule, FIFOs, cell allocator with its own checks, one writer per class and append progress with joins in the cell pool, one writer per tail and the join after the last writer-1 append across a pool B hand-over) and bounded checks (cell conservation with and without hand-overs, read order and list position across a hand-over); any result other than a pass, including a time-out of 1,800 s, fails |
| `make coverage` | line and branch coverage of `rtl/` from the data of the last `make test`, with the exclusions in `dv/coverage/exclusions` and the test plan's cover points; fails below 90% or when a test that is not a known failure left no data |
| `make mutants` | planted one-line faults (deliberate test bugs) from `dv/mutants.tsv`, each applied to a copy of the tree and run against its test, which must first pass on the unchanged tree; a row whose line is missing or ambiguous fails the target. Outcomes go to `build/mutants/results.tsv`, and `scripts/mutants.py record` copies them into the table with their commit |
| `make test-top-long` | long top-level runs (100 km span, full-length refresh, 200,000-cycle hand-over windows), not in CI |
| `make model` | Murphi models of the spill ordering protocol (not in CI) |
| `make synth` | ASAP7 synthesis and timing at 400 MHz with the OpenROAD flow (not in CI); `SYN_TOP` picks a unit |
| `make pnr` | layout of one unit (`PNR_TOP`, `PNR_PARAMS`) and the report check `syn/pnr_check.py` (not in CI) |
| `make gate` | the synthesized netlist in Icarus from unknown state (not in CI) |
| `make gate-top` | one test of the top-level list (`GATE_TOP_TEST`, `smoke` by default) on the synthesized netlist in Verilator, with the test's own stimulus and checks (not in CI; about 8 GB in Verilator, so never beside a layout) |

The EDA tools (Verilator 5.052, slang, Yosys, SymbiYosys, Icarus, the OpenROAD
flow) come with the build machine.

## Measured results

Each figure names the make target and test that measured it, on the revision
of this README unless the row says otherwise. `make test` and `make coverage`
ran on 0f76d8a, from which this revision differs only in this README and the
planted-fault table. The
requirements' targets are quoted as written.

| Target | Measured | Source |
|---|---|---|
| Line rate each way, 65-byte client frames | 99.96 Gb/s on local TX and on span TX, 100.00 Gb/s offered | `make test`, top `r13_small` |
| Line rate through the HBM path, frames of 60 to 9,212 bytes | 100.00 Gb/s on local TX with every frame through HBM | `make test`, top `deep_line_rate` |
| Line rate through the HBM path, 500 ns read latency, 20% backpressure | 99.8 Gb/s into staging with no stall, 131.7 Gb/s refill | `make test`, spill `line_rate` |
| 60% load without pauses: no bytes to HBM, spill unit enabled under 1% of cycles | 0 bytes, enabled in 0 of 231,431 cycles | `make test`, top `deep_load60` |
| While spilling, at least 95% of bursts full | 98.61% | `make test`, spill `full_bursts` |
| Exit from spill mode under steady 60% load after one pause (60, 65, 300, 1,500, 9,212-byte frames and the mix) | spill bit falls 25,795, 26,848, 26,556, 26,681, 27,396 and 26,716 cycles after the pause ends, the join follows at 26,613, 27,807, 27,303, 27,406, 28,307 and 27,640; in the 200,000 cycles after the join 0 bytes go to HBM, the spill clock is enabled in 0 cycles and the class does not spill again; the 4, 3, 1, 0, 0 and 0 frames written to HBM after the spill-bit fall were all admitted before the hand-over | `make test`, top `handover_60`, `_65`, `_300`, `_1500`, `_9212`, `_mix` |
| Refill target floor (review N8, L2): one class refilling alone at `REFILL_CELLS` 448, 500 ns reads, 20% backpressure | 100.00 Gb/s on local TX over 100,000 cycles with the class spilling throughout, 28 reads in flight at most; `REFILL_CELLS` 447 refused | `make test`, top `deep_refill_least`; spill `refill_alone_9212` (refill 101.3 Gb/s against 99.5 Gb/s in), `refill_alone_mix` |
| Smallest ring area, every class spilling (review L1) | at `SEG_COUNT` 9 no hang: 648 frames spilled, 96 dropped for want of a segment and counted, the rest delivered once and in order, the rings drained; 8 refused; with 8 segments the spill bench's second round delivers nothing | `make test`, top `deep_seg_least`, spill `seg_min_eight` |
| No frame of a paused class starts later than 32 cycles after the PFC's `tlast` | no late start at 25, 50 and 100 Gb/s, with our own PFC frames inserted | `make test`, top `pause_react_*`, `r12_react_*` |
| The same, with local TX taking a beat in about 10% of cycles (32 cycles counted at line rate, `doc/interface.rst`) | one frame per run, committed before its pause, started 61, 81 and 46 cycles after the PFC's `tlast`, 13.2, 25.2 and 11.1 cycles at line rate; none late at line rate | `make test`, top `deep_s2_guarantee_seed3`, `_seed11`, `_seed31` |
| Timers within one quantum at every local rate | release within 3 cycles of the timer's end (pipeline included) at 25, 50 and 100 Gb/s; 40,963 cycles against 40,960 after a 100 to 25 Gb/s change | `make test`, top `pause_react_*`, `rate_drop` |
| Lossless at 100 km, 100 Gb/s each way, random remote and local pauses | zero lossless drops (8,000 frames span to local, 4,000 local to span, once and in order); deep buffer peak 13,108,272 bytes against threshold plus headroom of 13,284,816 (all lossless) and 9,739,248 (lossless and lossy mix, 1,844 lossy frames tail-dropped); longest XOFF received by the local switch 21,014 and 115,325 cycles, behind one 20,000- and one 65,535-quanta far-end pause | `make test-top-long`, `lossless_100km`, `lossless_mix_100km` |
| Lossless at 100 km with local pauses driving the deep buffer past XOFF, line rate each way, 500 ns reads, 20% backpressure | 3,000 frames each way once and in order, no drop; 8 XOFF rises on span TX; deep buffer peak 4,178,240 bytes against a shared pool of 1,000,000; 6,453,504 bytes to HBM in 25,209 bursts, all full | `make test-top-long`, `line_rate_100km` |
| Every class lossless and spilled at 100 km (R1) | all eight classes in spill mode under a refreshed local pause, then released; 1,000 frames span to local and 300 local to span once and in order; 1,398,784 bytes to HBM, every burst full | `make test-top-long`, `deep_r1_eight_100km` |
| Refresh during a 10 ms pause with jumbo frames in flight (R11) | no lapse of either partner's timer at 25, 50 and 100 Gb/s over a 4,000,000-cycle hold; longest XOFF received by the local switch 4,000,181, 4,000,357 and 4,000,481 cycles, behind 201 refreshed 65,535-quanta pauses; 16, 31 and 61 PFC frames sent on local TX | `make test-top-long`, `r11_refresh_25`, `_50`, `_100` |
| Threshold against the span-length register | XOFF at 92,232 bytes at 120 km (90,784 from the formula) and 1,316,952 bytes at 100 km (1,315,784) | `make test`, top `span_km_sweep` |
| Dynamic thresholds, alpha 1/4 and 1 sharing the pool | 42,336 and 81,648 bytes held, 40,000 and 78,832 predicted | `make test`, top `alpha_shares` |
| Pool B reservations (R5, S2) at `RESERVE_CELLS` 317 | class-5 starts with refill reads outstanding and class 5 entering spill mode with pool B held by four spilling classes, never below zero; 150 of 150 frames of the released class in 10,000 cycles (the race tests fall short of their case, see the known issues) | `make test`, top `deep_r5_reserve`, `deep_r5_full`, `deep_s2_guarantee` |
| Pool B claims in one window near the floor (review M4) | a ring's first data (guarantee claim), a drain-through frame of about 75 cells and an admission start within 8 cycles, with `o_avail_cells` under 461 before them: reached 26 times in 80 attempts, in 17 of them a 152-cell guarantee would have gone below zero by arithmetic; least `o_avail_cells` 111, never below zero | `make test`, top `deep_m4_window` |
| Review SP1: one-beat frames and a maximum frame from admission in the same window | reached 9 times with one or two one-beat frames (not hand-overs, which need 830 cells in admission's view); least `o_avail_cells` 112 | `make test`, top `deep_sp1_window` |
| Review SP2 at the reset values: local TX pauses classes 0 to 6, classes 6 and 7 spill by the pool-low rule | class 7 delivered 150 of 150 frames within 19,000 cycles while the others were paused; paused class 6 (spilled at 189 cells) never above 189 cells, no class 6 frame on writer 1 | `make test`, top `deep_sp2_paused` |
| Register floors that would stop a class or a timer | `QUANTA_STEP` 0, 3, bit 11 alone and strobed writes that merge to 0 or 3 refused with PSLVERR and the register kept, 4 taken; `DRR_QUANTUM` 0, bit 16 alone and strobed writes that merge to 0 refused on both ports, 1 taken | `make test`, regs `map_limits`, `map_access`; top `reg_map`, `reg_walk`, `reg_header`, `spec_quanta_zero` |
| Strict priority and deficit round robin on span TX | five class 7 frames, then five class 6, then 13, 31 and 46 of the first 90 round-robin frames of classes 0 to 2 against 15, 30 and 45 from quanta of 1,500, 3,000 and 4,500 bytes | `make test`, top `spec_strict_drr` |
| Refresh period across a `PAUSE_TIME` write during XOFF | next refresh 4,196 cycles after the XOFF frame (old half time 4,194.3), the one after 1,048 cycles (new half time 1,048.6), both carrying the new time | `make test`, top `spec_pause_time_change` |
| Counter event delays of the register map (`RX_FRAMES` 2 cycles, `PFC_RX` 3) | 400 back-to-back reads exact, 88 and 4 of them with a frame at the boundary | `make test`, top `spec_counter_delay` |
| Reserve kept with spilling disabled (review M3) | at 300 free cells with class 2 spilling and `SPILL_CTRL.enable` clear, a class 3 jumbo frame is dropped as an overrun and no hand-over is taken below the reserve | `make test`, adm `s2l_reserve_off` |
| Segment links when a record ends on the last lane of a segment | 11 of 11 frames delivered, none flagged or lost; `deep_r5_reserve_seed101` passes | `make test`, spill `seg_exact_fit`, top `deep_r5_reserve_seed101` |
| Counter wrap and tear-free 64-bit reads | 12 counters preset below 2^32, 2^64 or a high-word carry wrap to the model's count; 237 pair reads under line-rate traffic, 7 with the low word wrapping between the two reads, none torn | `make test`, top `counter_wrap`, `counter_tear`, `counter_clear_cases` |
| Ring area locked until the join (review N3) | `HBM_BASE_LO` refused with PSLVERR while the spill bits read 0 and `SPILL_MODE.clk_en` 1, taken once the unit is idle | `make test`, top `reg_hbm_clk_en` |
| `SEG_COUNT` below the segments taken since reset refused (review N3) | with segments 0 to 11 written, writes of 11 and 12 refused with PSLVERR and the register left at 1,024, a write of 13 taken | `make test`, top `reg_seg_held` |
| Read error on the block holding an epoch boundary (review H2, N4) | frames delivered flagged, none lost, the class leaves spill mode, with the boundary mid-block and at lane 1 | `make test`, spill `rd_err_boundary`, `rd_err_boundary_lane1` |
| Many entries and exits, re-entry during a hand-over, join after the last older append | 25 entries and exits, 21 hand-overs and joins on four classes with order and exactly-once on every frame; 26 hand-overs, 24 within 8 cycles of an entry; 46 joins, each within 32 cycles of a writer-1 EOF of its class and none ahead of that frame's append; re-entry before the join in 4 of 4 rounds; nothing to HBM and the spill clock off in the 200,000 cycles after the last join | `make test`, top `handover_churn`, `handover_after_entry`, `handover_join_before_append`, spill `handover_reentry` |
| Damaged HBM data: a record header that fails at a good block's `first` lane, a header in lane 31 of a block read with `SLVERR`, failed writes over a ring left in HBM by a run before a reset (review FW1 to FW7), record padding | the damaged record skipped in one run (`HBM_LOST_FRAMES` 1) and every other frame delivered once and in order, for a flipped check bit, a header of another class and lane 31; the lane 31 frame flagged and counted; with 471 and 513 failed writes, no frame over 9,212 bytes or 144 beats, and every flagged frame within its own record and every missing frame's header in a bad block by the lane watch, the block idle after; every padding byte zero | `make test`, top `deep_first_hdr_bad`, `_other`, `_lane31`, `deep_err_hdr_lane31`, `deep_wr_err_stale`, `_seed2`, `deep_pad_zero`; spill `first_hdr_*`, `hdr_lane31_slverr`, `stale_successor`, `cut_at_unknown`, `blind_max_record`, `wr_err_split_read`, `_range`, `null_padding` |
| A stale record header left by a run before a reset in a failed-write block, whose record runs into later blocks, and a header in a block read with `SLVERR` (review SH1 to SH3) | the record at block 0 lane 1 leaves flagged with its new length rounded up to 8 (2,696, 2,568, 7,240 and 5,744 bytes, under stale headers of 7,603, 5,038, 319 and 1,695 bytes), every other frame once, in order and clean, `HBM_ERR_FRAMES` 1, `HBM_LOST_FRAMES` 0; the header read with `SLVERR` ends at a later good block's first field and its frame keeps its 5,885 bytes; in the spill bench the same for a record ending at a burst end, at the committed pointer, at the epoch boundary and at a later bad block's map, cut at a bad block of unknown starts, and of 9,210 and 9,212 bytes | `make test`, top `deep_stale_hdr_longer`, `_seed2`, `deep_stale_hdr_shorter`, `_seed2`, `deep_slverr_hdr_exact`; spill `stale_hdr_*`, `slverr_hdr_*`, `cand_*` |
| Stale record headers under refill that chases the writes, 4% of writes failing after a reset over an old ring (records of 1 to 4 whole blocks, so that new and old records start at the same lanes) | 17 and 14 flagged frames whose header lies in a failed-write block over a well-formed stale header of the class running past the block (15 and 11 with a stale length of other lanes); of 6,000 frames, 137 and 129 flagged, each within its own record with a length the rule allows, and every missing frame's header in a bad block by the lane watch; 180 and 187 failed writes, `HBM_LOST_FRAMES` 16 and 16 | `make test`, top `deep_wr_err_stale_chase`, `_seed2` |
| Round robin in four-state simulation (Icarus) | with every class eligible, 222 to 225 picks of each class in 2,000 cycles; with only classes 4 to 7 eligible, each of them picked and no other | `make test`, `unit-sched` `drr_rotation`, `drr_upper_paused`, `strict_priority` |
| 64 refill reads in flight (cover point `cp_reads_max`) | 64 reads outstanding at 1.3 us HBM latency, no frame dropped | `make test`, top `deep_reads_max` |
| Cell pool read rate (0.702 cells a cycle needed) | 1.000 cells a cycle | `make test`, cell `drain_rate_*`, `b2b_a`, `one_class_*` |
| XOFF evaluation after a change | 6 cycles | `make test`, adm `l2s_latency`, `s2l_latency` |
| Spill ordering rule, FIFOs, cell allocator with its own checks, one writer per class in the cell pool | proved (k-induction, PDR) | `make formal` |
| Append within 24 cycles of EOF or join, and room in the append FIFO | proved (k-induction, k = 1), with joins and ingress epochs free | `make formal`, `cell_cell_progress` |
| One writer per tail with the join across a pool B hand-over, and no join of a class while a writer-1 frame of it waits for its append | proved (k-induction, k = 2); with the join's wait removed the proof fails at step 4 | `make formal`, `cell_handover_writer` |
| Read order, list position, read at most once and hidden side run across a pool B hand-over | bounded, depth 10 (the first complete side-run read after its join is at step 9, shown by a cover) | `make formal`, `cell_handover_order`, `cell_handover_cover` |
| Cell conservation at four cells per class | bounded, depth 7 with the RTL's own checks (counts alone depth 8, with hand-overs depth 8); reachable diameter at least 256 cycles, so not proved. k-induction over the per-cell list invariants (run by hand from `dv/formal/cell/induction/`) passes its base case at k = 2 and fails its step | `make formal`, `cell_cell_conserve`, `cell_cell_count`, `cell_handover_conserve` |
| Spill ordering models | message model with the failed-write range and pipeline model with the hand-over pass | `make model` |
| Line and branch coverage of `rtl/`, 90% each | 99.5% lines (2,919 of 2,935), 98.8% branches (1,186 of 1,201), 32 of 32 cover points hit, over 300 test runs of the Verilator benches, on 0f76d8a (the arbiter's Icarus bench counts none) | `make test` then `make coverage` |
| Planted faults | 32 of 32 rows run caught (15 by RTL assertions, 15 by test checks, 1 by the watchdog, 1 by the HBM slave's assertion), M07 waived, every row on 0f76d8a | `make mutants` (in CI) |
| Synthesized netlist of the whole `gtm_top` from unknown state | every control output known from the second reset cycle on; 4 frames each way (64, 129, 1,500 and 193 bytes on classes 0, 3, 5 and 7) delivered byte-exact by cycle 182, with the gate bench's own directed test, in Icarus | `make gate` after `make synth` |
| Synthesized netlist of the whole `gtm_top` in a top-level suite test | `smoke` passes (24 frames each way, 60 to 1,500 bytes on every class, checked against the reference model, counters and idle registers read over APB), in Verilator on the netlist flattened into plain logic by Yosys, flops at random initial values, without the checks that read internal nets (listed in the test plan); `registers`, `first_cycle`, `line_rate`, `span_pause_xoff`, `lossy_flood`, `bad_frames`, `reset_mid` and `r13_small` also pass on it | `make gate-top` after `make synth` (22 min for the Verilator build and `smoke`, 8.2 GB) |
| 400 MHz at the slow corner | met by the whole block in synthesis, worst setup slack +286.0 ps; in layout by `gtm_adm` (`DEEP 0`, a98dcad), and by `gtm_pfc` (c1e0f4f) without its final-layout check | `make synth`, `make pnr` (tables below) |

The rows measured by `make test-top-long` ran on the RTL and testbench of
431693e, whose RTL this revision keeps: all 15 long runs pass, in 13 minutes
at five at a time on 8 cores. `make gate` and `make gate-top` ran on the
netlist of the synthesis below.

Synthesis of the whole `gtm_top` with `SYNTH_HIERARCHICAL=1` (`make synth`)
on the RTL of 431693e, which this revision keeps, timed at the slow corner at
400 MHz on data pins with input and output delays on every port, meets 400 MHz
with +286.0 ps of worst setup slack, in `gtm_spill` (the refill engine's
reservation count to the segment manager's free-list read, 49 levels). The
top-level row holds the two quanta generators of `gtm_pfc`, which synthesis
flattened into `gtm_top`. The block has 284 clock gates, 283 of them in the
counter store, and no latch.

| Unit | Cells | Flops | Macros | Area (um2) | Worst setup slack (ps) | Levels |
|---|---|---|---|---|---|---|
| `u_adm_l2s` | 21,542 | 2,979 | 0 | 2,999.1 | +1,356.9 | 23 |
| `u_adm_s2l` | 28,199 | 3,480 | 0 | 3,817.7 | +982.8 | 30 |
| `u_pfc` | 35,652 | 5,918 | 0 | 4,883.1 | +1,341.9 | 23 |
| `u_pool_a` | 141,154 | 20,386 | 66 | 121,975.0 | +792.8 | 31 |
| `u_pool_b` | 150,356 | 21,676 | 66 | 123,404.6 | +497.3 | 41 |
| `u_regs` | 28,950 | 4,806 | 3 | 5,014.5 | +727.1 | 28 |
| `u_sched_local` | 48,740 | 8,650 | 0 | 6,754.3 | +1,338.6 | 25 |
| `u_sched_span` | 48,740 | 8,650 | 0 | 6,754.3 | +1,338.6 | 25 |
| `u_spill` | 276,930 | 43,028 | 28 | 63,607.0 | +286.0 | 49 |
| top level | 255 | 30 | 0 | 36.0 | | |
| whole `gtm_top` | 780,518 | 119,603 | 163 | 339,245.5 | +286.0 | 49 |

The spill unit by submodule, from the same run. Each row counts the submodule
with the FIFOs and RAM wrappers under it. The tracker, unpacker, write engine,
packer and staging buffer hold 41,255 of the 43,028 flops. Inside the whole
block the spill ports carry no port budget.

| Instance | Cells | Flops | Macros | Area (um2) | Worst setup slack (ps) | Levels |
|---|---|---|---|---|---|---|
| `u_unpack` | 71,936 | 9,425 | 0 | 9,226.0 | +625.0 | 39 |
| `u_trk` | 63,807 | 11,876 | 8 | 21,277.8 | +380.1 | 44 |
| `u_pack` | 48,371 | 6,709 | 8 | 8,088.0 | +595.1 | 41 |
| `u_wr` | 36,721 | 6,891 | 0 | 5,115.9 | +458.9 | 44 |
| `u_stage` | 33,807 | 6,354 | 4 | 15,741.7 | +337.6 | 47 |
| `u_rd` | 14,005 | 1,239 | 0 | 1,814.7 | +387.7 | 50 |
| `u_hand` | 4,073 | 40 | 0 | 455.3 | +1,700.8 | 12 |
| `u_seg` | 1,902 | 279 | 8 | 1,626.2 | +286.0 | 49 |
| top level | 2,308 | 215 | 0 | 261.3 | +532.7 | 43 |
| whole `u_spill` | 276,930 | 43,028 | 28 | 63,607.0 | +286.0 | 49 |

`gtm_spill` synthesized alone (`make synth SYN_TOP=gtm_spill
SYNTH_HIERARCHICAL=1`, RTL of c13bb57, which this revision keeps) with input
and output delays on its own ports has 279,685 cells, 43,028 flops and 28
macros, and meets 400 MHz at the slow corner with +27.6 ps. Its worst paths
start at the port `i_pb_main_cells`, which carries a port delay here and none
inside the whole block, and end in the refill engine. On paths inside the
unit the unpacker has +622.4 ps (`u_unpack`), the tracker +525.2 ps
(`u_trk`) and the write engine +143.4 ps (`u_wr`, from the unpacker's done
class through the failed-write range retirement).

Layout with `make pnr` (stock OpenROAD flow for ASAP7, corners WC and BC,
400 MHz, port delays counted from the clock pin of a unit flop), on the RTL
each row names. After a98dcad `gtm_adm` changed in its hand-over and raised
entry level terms, which `DEEP 0` ties off, in the naming of its dequeue
charge and in assertions. The pass criterion is every net routed, no router
violation and no negative slack. The final-layout check's markers are
reported and do not fail it.

| Unit (`PNR_TOP`, `PNR_PARAMS`) | Cells | Macros | Area (um2) | Utilization | Setup WC / BC (ps) | Hold WC / BC (ps) | Router violations | Final-check markers | Unrouted nets | `pnr_check.py` |
|---|---|---|---|---|---|---|---|---|---|---|
| `gtm_adm`, `DEEP 0` (RTL of a98dcad) | 18,072 | 0 | 2,584.7 | 42.4% | +644.8 / +1,383.2 | +32.2 / +27.0 | 0 | 170 | 0 | pass |
| `gtm_pfc` (RTL of c1e0f4f) | 33,282 | 0 | 4,694.5 | 43.0% | +960.7 / +1,362.6 | +69.6 / +42.9 | 0 | not counted | 0 | fails: the final-layout check ran out of memory |
| `gtm_cell`, `NUM_WRITERS 2 NUM_CELLS 64 FRAME_CELLS 6` | not laid out: 92,065 cells in synthesis (98,577 at `NUM_CELLS 512`, RTL of 0d43974), over the 50,000-cell limit | | | | | | | | | |
| `gtm_spill_trk`, `gtm_spill_unpack` | not laid out: 58,255 and 71,954 cells in synthesis (RTL of 77571de), over the limit, no size parameter | | | | | | | | | |

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by probing or reasoning.

- The hand-over keeps a weaker property than "nothing to HBM after the exit":
  frames admitted before the hand-over that are still in staging go through
  the ring after the spill bit falls (4, 3 and 1 frames in `handover_60`,
  `_65` and `_300`), and no frame admitted after it does. Counted from the
  join, nothing goes to HBM.
- One hand-over is open at a time, so a second class that has caught up stays
  in spill mode until the first joins (review row HR1). The raised entry level
  of 512 cells is a design margin, not a bound (row HR2).
- The review's M4 case itself (a 144-cell drain-through frame beside a
  guarantee claim, -133 cells) is not reached by a top test. `deep_m4_window`
  reaches the window (a ring's first data, a drain-through frame and an
  admission start within 8 cycles near the floor) 26 times in 80 attempts, but
  staging decides the next frame only after a drain-through frame has left for
  writer 1, so the frame beside the claim is about 75 cells. `deep_sp1_window`
  cannot place hand-over frames in its window, because near the floor a
  hand-over is refused (row HR1), so the 10-cell margin of rule SP1 is tested
  only in the spill bench (`guarantee_reserve_part`, planted fault M37).
- `deep_r5_race` and `deep_r5_race_seed201` fail (known failures): they must
  reach their race case (a class 5 start within 16 cells of the floor with
  refill reads outstanding) at least 5 times and reach it 2 and 1 times,
  because pool B seldom sits in the 322 to 331 cell band with reads
  outstanding. `o_avail_cells` never falls below zero in them.
- The 32-cycle pause reaction is counted at the port's line rate
  (`doc/interface.rst`), so cycles in which the MAC holds `tready` low are not
  the block's delay. With such a MAC the specification adds 84 wire bytes
  (2.7 cycles at 100 Gb/s, 10.75 at 25 Gb/s) for each of our own PFC frames
  beyond the first placed ahead of a waiting frame (one per 48 cycles), which
  goes past the requirements' bound of one maximum frame plus 32 cycles. No
  test places more than one PFC frame ahead of a frame.
- A span MAC at line rate breaks the receive rule of two beats in any three
  cycles with back-to-back frames of which one ends in a beat of 1 to 9 bytes
  (`doc/interface.rst`). Every beat is still taken, but the 48-cycle bound on
  a join in pool B then does not hold. No test measures a join under such
  traffic.
- A full block whose write fails while refill chases the commit pointer is
  read in two bursts, and both are bad. The first waits for its successor's
  record starts, the next burst is the same block again, so the records whose
  headers lie in the first burst are skipped and counted in
  `HBM_LOST_FRAMES` (review row FW2). A per-class register holding the
  successor block's header would keep them and is not built.
- Once the failed-write list is full, every block of a class's range gives no
  record starts, so the records with headers in it are skipped, and a skip
  run's bytes saturate at 16,383 (review row FW4). With about 15% of writes
  failing after a reset, `deep_wr_err_stale` and `_seed2` refill 12 of 345
  and 13 of 342 spilled frames of their class and skip the rest in two runs
  each (`HBM_LOST_FRAMES` 2). In those runs the lane watch finds no frame
  merged, none longer than its own record and none clean with wrong data. They
  never reach a stale header whose record runs into later blocks, because the
  range soon covers most of the ring, so that case is tested only by the
  directed tests `deep_stale_hdr_*`, `deep_wr_err_stale_chase` and `_seed2`
  (whose records fill whole blocks, so a stale header at a lane other than 1
  is not reached) and the spill bench.
- A record delimited by the starts that is cut at 1,153 lanes in a good
  block is followed by a lane that the unpacker checks as a record header,
  where the deep path section says the lanes up to the next known start are
  skipped. A payload lane that passes the header check would then be taken as
  a record. Such a cut needs a record start missed in a good block, which the
  block and record checks do not let happen, so no test builds it (found by
  reasoning).
- The spill bench sees a lost frame only when the next frame of its class
  arrives clean, so its tests place a clean frame after every expected lost
  run. The top bench's lane watch accepts a missing frame whose header lies
  between two failed writes even where the failed-write range would not cover
  its block.
- No top-level test reaches a ring that ends exactly at a segment's end
  before its drops, the case in which the segment manager must free the spill
  clock while the segment waits for its successor lookup. `deep_seg_drop_idle`
  does not reach it (see the test plan), and the spill bench's
  `seg_release_idle` builds it.
- A class that spills because pool B runs low, rather than on its own count,
  gets a guarantee only from free cells beyond `RESERVE_CELLS` plus 10, which
  can be zero. While local TX pauses a class it reads only inside its
  guarantee and drains nothing through (row SP2, top `deep_sp2_paused`).
- `SEG_COUNT` may be set as low as 9, which never hangs but drops spilled
  frames (counted in `SEG_DROP_FRAMES`) whenever the rings hold more than the
  area. Lossless operation needs the sizing rule of the register map (994
  segments at the reset pool limit), which the block does not check against
  `S2L_POOL_LIMIT`.
- Formal: cell conservation is only bounded (depth 7, counts depth 8, with
  hand-overs depth 8), below the requirement of a proof at four cells per
  class. k-induction (k = 2) of the per-cell list invariants passes its base
  case and fails the step on `a_alloc_ready`, which needs an allocator timing
  invariant that is not written, and with that check assumed, on the reader's
  table fetch in flight. Those harnesses (`dv/formal/cell/induction/`) run by
  hand, not in `make formal`. At `FRAME_CELLS` 4 a write can find no ready cell,
  because a released cell counts as available about three cycles before it
  reaches a ready queue. At the shipped size admission needs 144 cells against
  at most about 6 on their way, so by reasoning the block is safe, but
  `gtm_cell` accepts a `FRAME_CELLS` as low as 2. `cell_handover_order` takes
  up to 1,460 s of its 1,800 s time-out on a loaded machine.
- Layout: only `gtm_adm` (`DEEP 0`) passes `make pnr` (every net routed, no
  router violation, setup and hold met at WC and BC), with 170 final-check
  markers (123 end-of-line keep-out, mostly on M2 and M3 at cell pins), which
  do not fail the check. Pin-access settings halve the markers of a 189-cell
  trial but do not remove them (`doc/implementation.rst`). `gtm_pfc` is
  routed with no router violation, no antenna violation and no unrouted net,
  and meets setup and hold at both corners on extracted parasitics, but the
  report step of `make pnr` runs out of memory in the final-layout check
  (`drt::check_drc`, 19.6 GB with nothing else running), so `pnr_check.py`
  has no final-check count and fails. Its table row comes from the same
  report step run by hand without that check. `gtm_adm` (`DEEP 1`), `gtm_sched` (`FIFO_DEPTH 8`),
  `gtm_regs` and the spill packer, write engine, staging buffer, refill
  engine and hand-over block were not laid out. `gtm_cell` as pool B does not
  come under the 50,000-cell limit by `NUM_CELLS`, and the spill tracker and
  unpacker exceed it with no size parameter (table above,
  `doc/implementation.rst`). The segment manager has not been laid out with
  the 15% utilization and the macro straps of `syn/pdn.tcl`. Without them it
  stops before placement (no macro tiling at 40% utilization, power grid open
  on two narrow macros at 15%).
- Area: the whole block is 780,518 cells beside 163 macros (`make synth`).
  The free-cell allocators (about 15,000 cells each, four of them) stay in
  flops, because each bank takes one allocation and two releases a cycle, and
  the scheduler transmit FIFOs (about 46,000 cells each) stay in flops because
  they are read in the cycle they are addressed.
- The path from the unpacker's done class through the failed-write
  retirement into the write engine's range registers has 44 to 53 levels. It
  keeps +458.9 ps in the synthesis above, but had +49.1 ps in a synthesis of
  fc74d32 (the unpacker before its candidate headers) and +143.4 ps in the
  spill unit alone, so its margin depends on the synthesis run. It has not
  been laid out.
- Planted faults: M07 is waived with a reason and no equivalence proof. Of
  the 32 caught rows, 15 are caught by assertions inside the RTL and one by
  the HBM slave's assertion rather than by a test's own check. Five more faults were written and their run did not end
  in time, so they are not in the table: the scheduler committing without the
  queued wire-time limit and the local scheduler's pause input tied low
  (against `deep_s2_guarantee_seed3` and `_seed11`), the guarantee taken from
  every free cell (against `deep_m4_window`; the spill bench catches the same
  fault as M36), and a paused class refilling outside its guarantee or
  draining through (against `deep_sp2_paused`). No top test is therefore
  shown to fail with the claim rule of row M4 or the paused-class rule of row
  SP2 undone.
- CI: `.ci/run` on a clean clone of 0f76d8a with an empty HOME passed in
  16.9 min of wall time and 104.4 min of CPU time on an 8-core machine (bench
  builds 37 min of CPU, formal 11, tests 18, planted faults 38), with 301
  tests passing and the 2 known failures. A 2-core machine has not been
  tried; by the CPU total it would need about 52 min.
- The rates the link partners print in the long runs (`make test-top-long`)
  are averaged from first to last frame, including pauses, so they are not
  data rates.
- Some rules of the interface specification have no top-level test yet
  (listed in the test plan under "Not covered yet"), among them two XOFF
  changes merged into one PFC frame, `STRICT` or `DRR_QUANTUM` written in
  mid-round, malformed `tkeep`, and W beats ahead of their AW or interleaved
  read beats, which the HBM slave model never produces.
- A lossless frame that arrives with its error flag, or a giant, and finds no
  room at admission is counted as an overrun drop and raises the overrun
  interrupt cause, although it would have been discarded anyway
  (`doc/registers.rst`); no test checks it.
- The counter tests at the top and in the `gtm_regs` bench preset counters
  through the counter register file's simulation model, and the `gtm_regs`
  bench places some cases by reading the store's sweep position and fold
  stages. The top-level checkers read a few internal nets of `gtm_top`
  (status, events, spill clock enable, pool B ports) for per-cycle checks. The
  `gtm_regs` bench never drives `PENABLE` high with `PSEL` low. Its nine
  random-mode tests share one process, because their stimulus depends
  on the order of two processes in one time step.
- The cell-place checks (`a_cell_places`) run over every cell each cycle in
  simulation and double the run time of the `gtm_cell` bench.
- Verilator reports a bit-level combinational loop (UNOPTFLAT) through the
  record-start search of `gtm_spill_unpack_check`, which only slows
  simulation; `make elab` finds no loop.
- In hierarchical synthesis the pool's `gtm_cell_write` and `gtm_cell_join`
  stay modules of their own. Pool B alone gives 148,763 cells and +545.4 ps
  worst slack on the RTL of 1f4bfb2, which made them modules, against
  146,630 cells and +593.0 ps on its parent 51b5b95 (`make synth
  SYN_TOP=gtm_cell SYN_PARAMS="NUM_WRITERS 2" SYNTH_HIERARCHICAL=1`).
- `HBM_LOST_FRAMES` counts runs of lost records, not frames, because the
  number of frames in a run whose headers are lost cannot be known.
- A frame delivered with the HBM error flag whose record header lay in a bad
  block has its length rounded up to 8 bytes (the deep path section states it).
