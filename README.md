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
  list in one step once the older frames are in, and per-class epoch bits keep
  a re-entry during the hand-over in order.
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

`.ci/run` installs ccache with apt and scapy from PyPI, runs lint and elab,
then builds every bench (`make -j 8 benches`) while `make formal` runs beside
it in its own folder. It then runs `make -j 8 test` and `make coverage`, and
beside them, at a lower priority, the planted faults of every unit whose own
tests all pass (`make JOBS=2 MUTANT_JOBS=4 mutants MUTANT_UNITS="cell regs adm
sched pfc spill"`). Bench C++ goes through ccache with the cache in the build
folder, so a fault's copy recompiles only the files its fault changes. It
prints the wall time of each step.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole block, the C header against the register tables, and the RTL against `verible-verilog-format` |
| `make elab` | Yosys reads the block and fails on any latch, combinational loop, undriven or multiply driven net |
| `make benches` | builds every bench without running a test |
| `make test` | unit benches (`gtm_cell`, `gtm_adm`, `gtm_spill`, `gtm_regs` and the ASAP7 RAM mapping) and the top-level tests, self-checking, fixed seeds, `TEST_JOBS` (4) tests at a time, each stopped and failed after `TEST_TIMEOUT` (1,200 s). Every bench counts coverage. Tests listed in `dv/tests/known_failures.txt` run and report their failure without failing the target |
| `make formal` | SymbiYosys proofs (spill ordering rule, FIFOs, cell allocator, one writer per class and append progress in the cell pool, one writer per tail across a pool B hand-over) and bounded checks (cell conservation, read order across a hand-over) |
| `make coverage` | line and branch coverage of `rtl/` from the data of the last `make test`, with the exclusions in `dv/coverage/exclusions` and the test plan's cover points; fails below 90% or when a test that is not a known failure left no data |
| `make mutants` | planted one-line faults (deliberate test bugs) from `dv/mutants.tsv`, each applied to a copy of the tree and run against its test, which must first pass on the unchanged tree; a row whose line is missing or ambiguous fails the target. Outcomes go to `build/mutants/results.tsv`, and `scripts/mutants.py record` copies them into the table with their commit |
| `make test-top-long` | long top-level runs (100 km span, full-length refresh, 200,000-cycle hand-over windows), not in CI |
| `make model` | Murphi models of the spill ordering protocol (not in CI) |
| `make synth` | ASAP7 synthesis and timing at 400 MHz with the OpenROAD flow (not in CI); `SYN_TOP` picks a unit |
| `make pnr` | layout of one unit (`PNR_TOP`, `PNR_PARAMS`) and the report check `syn/pnr_check.py` (not in CI) |
| `make gate` | the synthesized netlist in Icarus from unknown state (not in CI) |

The EDA tools (Verilator 5.052, slang, Yosys, SymbiYosys, Icarus, the OpenROAD
flow) come with the build machine.

## Measured results

Each figure names the make target and test that measured it, on the revision
of this README unless the row says otherwise. The requirements' targets are
quoted as written.

| Target | Measured | Source |
|---|---|---|
| Line rate each way, 65-byte client frames | 99.96 Gb/s on local TX and on span TX, 100.00 Gb/s offered | `make test`, top `r13_small` |
| Line rate through the HBM path, frames of 60 to 9,212 bytes | 100.00 Gb/s on local TX with every frame through HBM | `make test`, top `deep_line_rate` |
| Line rate through the HBM path, 500 ns read latency, 20% backpressure | 99.8 Gb/s into staging with no stall, 132.6 Gb/s refill | `make test`, spill `line_rate` |
| 60% load without pauses: no bytes to HBM, spill unit enabled under 1% of cycles | 0 bytes, enabled in 0 of 231,430 cycles | `make test`, top `deep_load60` |
| While spilling, at least 95% of bursts full | 98.61% | `make test`, spill `full_bursts` |
| Exit from spill mode under steady 60% load after one pause (60, 65, 300, 1,500 and 9,212-byte frames) | the class leaves spill mode 26,449, 27,495, 27,196, 27,283 and 27,338 cycles after the pause; in the next 200,000 cycles 512, 3,584, 768, 512 and 1,536 bytes go to HBM (target 0, missed) and the spill clock is enabled in 0.41, 0.80, 0.37, 0.37 and 0.47% of cycles | `make test`, top `handover_exit_*` |
| No frame of a paused class starts later than 32 cycles after the PFC's `tlast` | no late start at 25, 50 and 100 Gb/s, with our own PFC frames inserted | `make test`, top `pause_react_*`, `r12_react_*` |
| Timers within one quantum at every local rate | release within 3 cycles of the timer's end (pipeline included) at 25, 50 and 100 Gb/s; 40,963 cycles against 40,960 after a 100 to 25 Gb/s change | `make test`, top `pause_react_*`, `rate_drop` |
| Lossless at 100 km, 100 Gb/s each way, random remote and local pauses | zero drops; deep buffer peak 13,108,272 bytes against threshold plus headroom of 13,284,816 (all lossless) and 9,746,016 (lossless and lossy mix); longest XOFF received by the local switch 115,334 cycles, behind one 65,535-quanta far-end pause | `make test-top-long`, `lossless_100km`, `lossless_mix_100km` |
| Refresh during a 10 ms pause with jumbo frames in flight (R11) | no lapse of the far end's timer at 25, 50 and 100 Gb/s; longest XOFF received by the local switch 4,000,181, 4,000,357 and 4,000,481 cycles, behind 201 refreshed 65,535-quanta pauses | `make test-top-long`, `r11_refresh_*` (`r11_refresh_100` on this revision, the others on the RTL before the epoch-boundary and guarantee changes) |
| Threshold against the span-length register | XOFF at 92,232 bytes at 120 km (90,784 from the formula) and 1,316,952 bytes at 100 km (1,315,784) | `make test`, top `span_km_sweep` |
| Dynamic thresholds, alpha 1/4 and 1 sharing the pool | 42,336 and 81,648 bytes held, 40,000 and 78,832 predicted | `make test`, top `alpha_shares` |
| Pool B reservations (R5, S2) at `RESERVE_CELLS` 314 | 20 class-5 starts with refill reads outstanding, least `o_avail_cells` 230; class 5 entering spill mode with pool B held by four spilling classes, least `o_avail_cells` 1, never below zero; 150 of 150 frames of the released class in 16,000 cycles with 10 cells free | `make test`, top `deep_r5_reserve`, `deep_r5_full`, `deep_s2_guarantee` |
| Counter wrap and tear-free 64-bit reads | 12 counters preset below 2^32, 2^64 or a high-word carry wrap to the model's count; 237 pair reads under line-rate traffic, 7 with the low word wrapping between the two reads, none torn | `make test`, top `counter_wrap`, `counter_tear`, `counter_clear_cases` |
| Ring area locked until the join (review N3) | `HBM_BASE_LO` refused with PSLVERR while the spill bits read 0 and `SPILL_MODE.clk_en` 1, taken once the unit is idle | `make test`, top `reg_hbm_clk_en` |
| Read error on the block holding an epoch boundary (review H2, N4) | frames delivered flagged, none lost, the class leaves spill mode, with the boundary mid-block and at lane 1 | `make test`, spill `rd_err_boundary`, `rd_err_boundary_lane1` |
| Cell pool read rate (0.702 cells a cycle needed) | 1.000 cells a cycle | `make test`, cell `drain_rate_*`, `b2b_a`, `one_class_*` |
| XOFF evaluation after a change | 6 cycles | `make test`, adm `l2s_latency`, `s2l_latency` |
| Spill ordering rule, FIFOs, cell allocator with its own checks, one writer per class in the cell pool | proved (k-induction, PDR) | `make formal` |
| Append within 24 cycles of EOF or join, and room in the append FIFO | proved (k-induction, k = 1), with joins and ingress epochs free | `make formal`, `cell_cell_progress` |
| One writer per tail with the join across a pool B hand-over | proved (k-induction, k = 2) | `make formal`, `cell_handover_writer` |
| Read order, list position, read at most once and hidden side run across a pool B hand-over | bounded, depth 10 (the first complete side-run read after its join is at step 9, shown by a cover) | `make formal`, `cell_handover_order`, `cell_handover_cover` |
| Cell conservation at four cells per class | bounded, depth 7 with the RTL's own checks (counts alone depth 8, with hand-overs depth 8); reachable diameter at least 256 cycles, so not proved | `make formal`, `cell_cell_conserve`, `cell_cell_count`, `cell_handover_conserve` |
| Spill ordering models | message model with the failed-write range and pipeline model with the hand-over pass | `make model` |
| Line and branch coverage of `rtl/`, 90% each | 99.3% lines (2,788 of 2,809), 98.0% branches (1,128 of 1,151), 31 of 32 cover points hit, over 199 test runs | `make test` then `make coverage` |
| Planted faults | the 19 unit-bench rows caught and M07 waived, on the RTL before the last spill changes and the formatting; the 10 top-level rows of `gtm_pfc` and `gtm_sched` not run on it | `make mutants` |
| Synthesized netlist of the whole `gtm_top` from unknown state | every control output known from reset; 4 frames each way (64, 129, 1,500 and 193 bytes on classes 0, 3, 5 and 7) delivered byte-exact by cycle 182, in Icarus on this revision's netlist, with the gate bench's own directed test rather than a suite test | `make gate` after `make synth` |
| 400 MHz at the slow corner | met by the whole block in synthesis, worst setup slack +357.6 ps (layout not passed) | `make synth` (table below) |

Synthesis of the whole `gtm_top` with `SYNTH_HIERARCHICAL=1` (`make synth`) on
this revision's RTL, timed at the slow corner at 400 MHz on data pins with
input and output delays on every port. The whole block meets 400 MHz with
+357.6 ps of worst setup slack, in `gtm_spill` (refill issue to the unit's own
reservation count, 44 levels). Before the counter and spill rework the same
run gave 971,024 cells and -119.2 ps.

| Unit | Cells | Flops | Macros | Area (um2) | Worst setup slack (ps) | Levels |
|---|---|---|---|---|---|---|
| `u_adm_l2s` | 21,766 | 2,979 | 0 | 3,012.2 | +1,391.2 | 21 |
| `u_adm_s2l` | 27,838 | 3,455 | 0 | 3,780.1 | +998.2 | 30 |
| `u_pfc` | 35,544 | 5,918 | 0 | 4,898.4 | +1,347.4 | 22 |
| `u_pool_a` | 137,157 | 20,252 | 66 | 121,647.7 | +745.6 | 37 |
| `u_pool_b` | 146,994 | 21,516 | 66 | 122,866.5 | +625.0 | 41 |
| `u_regs` | 29,152 | 4,806 | 3 | 5,025.2 | +761.7 | 27 |
| `u_sched_local` | 48,727 | 8,650 | 0 | 6,755.6 | +1,274.1 | 25 |
| `u_sched_span` | 48,727 | 8,650 | 0 | 6,755.6 | +1,274.5 | 25 |
| `u_spill` | 270,158 | 42,781 | 28 | 62,766.0 | +357.6 | 44 |
| whole `gtm_top` | 766,318 | 119,037 | 163 | 337,543.1 | +357.6 | 44 |

Layout with `make pnr` (stock OpenROAD flow for ASAP7, corners WC and BC,
400 MHz). `gtm_adm` was laid out from the RTL before the admission reserve
change, which leaves the `DEEP 0` variant unchanged. No unit passes
`syn/pnr_check.py` yet (see the known issues).

| Unit (`PNR_TOP`, `PNR_PARAMS`) | Cells | Macros | Area (um2) | Utilization | Setup WC / BC (ps) | Hold WC / BC (ps) | DRC (final check / router) | Unrouted nets |
|---|---|---|---|---|---|---|---|---|
| `gtm_adm`, `DEEP 0` | 19,721 | 0 | 2,758.8 | 45.5% | +504.7 / +1,343.0 | +59.8 / +28.6 | 185 / 0 | 0 |

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by probing or reasoning.

- Zero bytes to HBM after a class leaves spill mode is missed. The hand-over
  starts while the ring is near (under 64 blocks behind), so frames staged
  before the switch are packed and written after the spill bit falls: 512 to
  3,584 bytes in the 200,000 cycles after the exit, and the five
  `handover_exit_*` tests fail. The review of the near rule (rows M1, N1 to N8)
  found order safe, and keeping those frames on chip needs per-class staging
  (row N6).
- In the 50,000 cycles after an exit the spill clock is enabled in 1.4 to 3.1%
  of cycles (target under 1%), a fixed tail of about 700 to 1,600 cycles while
  the older frames drain, so `handover_60` to `handover_mix` fail. Over
  200,000 cycles the figure is 0.35 to 0.80%.
- `handover_after_entry`, `handover_join_before_append` and `handover_churn`
  reach fewer hand-overs than they ask for. The admission and pool B side
  refused no hand-over the rules allow. The stimulus keeps the ring far behind
  (`REFILL_CELLS` 160 at 90% load, long local pauses), so the tests need new
  stimulus. The spill bench's `handover_reentry` likewise reaches no entry
  before a join, so a re-entry during a hand-over has no directed test.
- `RESERVE_CELLS` refuses values below 314, because admission and the spill
  unit both claim pool B cells against an `o_avail_cells` up to 8 cycles old.
  The floor covers those claims, not a class's unused refill guarantee.
  `deep_r5_full` passes with a least `o_avail_cells` of 1 and `deep_r5_race`
  reaches its case in 3 starts, each on one seed, so the margins are small.
  Admission does not test `RESERVE_CELLS` while `SPILL_CTRL.enable` is clear
  and a class is still spilling.
- A class's refill guarantee is capped by the free cells beyond one maximum
  frame when its ring first takes data (row M2), so a class that starts to
  spill with fewer than about 300 free cells gets a reduced guarantee.
- A `SEG_COUNT` write below a segment that an idle class still holds is not
  refused (row N3).
- Layout: `make pnr` has not passed on any unit. On `gtm_pfc`, hold repair
  after clock tree synthesis now places 10,914 platform hold buffers (+24% cell
  area) and no setup or hold path fails after global routing, but detailed
  routing was stopped unfinished at 60% of its first iteration for lack of
  memory on the shared machine. `gtm_adm` (`DEEP 0`) detailed routing was
  killed for lack of memory, and `gtm_sched`, `gtm_regs` and `gtm_adm`
  (`DEEP 1`) were not laid out. Port delays count from the clock port, so
  every input loses the clock-tree insertion delay (about 300 ps at WC) to
  hold. The final-layout DRC check finds markers the router does not report (8
  against 0 on a trial of `gtm_pfc_quanta`), and `syn/pnr_check.py` fails on
  them.
- Area: the whole block is 766,318 cells beside 163 macros. The
  free-cell allocators (about 15,000 cells each, four of them) stay in flops,
  because each bank takes one allocation and two releases a cycle, and the
  scheduler transmit FIFOs (about 46,000 cells each) stay in flops because
  they are read in the cycle they are addressed. The counter store uses 283
  clock gates.
- `gtm_cell.sv` (about 900 lines of logic), `gtm_spill.sv` (about 780) and
  `gtm_spill_unpack.sv` (about 610) are past the 600-line split guideline.
- Formal: cell conservation is only bounded (depth 6, counts depth 8).
  Induction stops on the allocator search-timing invariant, the per-cell list
  membership invariant would follow, and the reachable diameter is at least
  256 cycles. Hand-over read order is bounded at depth 9, and exactly-once is
  shown only as at most once with X read before any later Y. The hand-over
  writer proof assumes room in the append FIFO, which is proved only without
  joins. The RTL's own `FORMAL` assertions are never proved, because
  `read_slang` defines `SYNTHESIS`. The progress proof took 881 s of its 900 s
  limit on a loaded machine.
- Planted faults: the ten top-level rows (M01, M04, M06, M10, M14, M15, M19,
  M25, M26, M30) were not run on this revision, because each needs its own
  top-level build, and M10 and M19 have never been run on a plain copy. M07 is
  waived with a reason and no equivalence proof. The spill rows are all caught
  but stay out of CI while the spill bench has a known failure. Nine kills come
  from assertions inside the RTL.
- No test reaches the cover point `cp_reads_max` (a class at its largest
  number of refill reads in flight); `make coverage` lists it as missed and
  does not fail on it.
- CI takes about 50 minutes on this machine (lint 12 s, elab 29 s, formal
  199 s, test 1,517 s, coverage 1 s, then the planted faults, whose `gtm_sched`
  row needs its own top-level build), above the half-hour aim. Most of the
  test step is one file of the top bench, whose test tasks Verilator inlines
  into functions of over 100,000 lines.
- `line_rate_100km` passes but never reaches XOFF, so it does not exercise
  headroom. Of the long runs, `lossless_100km`, `lossless_mix_100km`,
  `r11_refresh_100`, `line_rate`, `line_rate_100km` and `deep_r1_eight_100km`
  ran on this revision and pass. `r11_refresh_25`, `r11_refresh_50` and the
  200,000-cycle hand-over runs ran on the RTL before the epoch-boundary and
  guarantee changes.
- The counter tests preset counters through the counter store's internal
  arrays (`mem` and its checking copy), and the top-level checkers read a few
  internal nets of `gtm_top` (status, events, spill clock enable, pool B
  ports) for per-cycle checks.
- `HBM_LOST_FRAMES` counts runs of lost records, not frames, because the
  number of frames in a run whose headers are lost cannot be known.
- A frame delivered with the HBM error flag whose record header lay in a bad
  block has its length rounded up to 8 bytes (the deep path section states it).
- With one class refilling alone and the minimum refill target of 152 cells,
  refill runs at about 77 Gb/s, so a class catches up slowly after a pause and
  may not reach the hand-over under sustained load (row N8).
- With `SEG_COUNT` 1 a ring that fills its only segment can never release it
  (found by reasoning, not tested).
- The effect of an unaligned APB address is not specified.
- The `gtm_regs` counter store bench was written by the unit's designer.
