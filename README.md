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
make lint elab formal && make -j 4 test
```

CI also runs the planted faults of `gtm_cell` and `gtm_sched`
(`make mutants MUTANT_UNITS="cell sched"`).

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole block, and the C header against the register tables |
| `make elab` | Yosys reads the block and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | unit benches (`gtm_cell`, `gtm_adm`, `gtm_spill`, the `gtm_regs` counter store and the ASAP7 RAM mapping) and the top-level tests, self-checking, fixed seeds. Tests listed in `dv/tests/known_failures.txt` run and report their failure without failing the target |
| `make formal` | SymbiYosys proofs (spill ordering rule, FIFOs, cell allocator, one writer per class and append progress in the cell pool) and bounded checks of cell conservation |
| `make coverage` | line and branch coverage of `rtl/` over the unit benches and top tests, with the exclusions in `dv/coverage/exclusions` and the test plan's cover points; fails below 90% |
| `make mutants` | planted one-line faults (deliberate test bugs) from `dv/mutants.tsv`, each applied to a copy of the tree and run against its test |
| `make test-top-long` | long top-level runs (100 km span, full-length refresh, 200,000-cycle hand-over windows), not in CI |
| `make model` | Murphi models of the spill ordering protocol (not in CI) |
| `make synth` | ASAP7 synthesis and timing at 400 MHz with the OpenROAD flow (not in CI); `SYN_TOP` picks a unit |
| `make pnr` | layout of one unit (`PNR_TOP`, `PNR_PARAMS`) and the report check `syn/pnr_check.py` (not in CI) |
| `make gate` | the synthesized netlist in Icarus from unknown state (not in CI) |

The EDA tools (Verilator 5.052, slang, Yosys, SymbiYosys, Icarus, the OpenROAD
flow) come with the build machine. `.ci/run` installs scapy from PyPI.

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
| Lossless at 100 km, 100 Gb/s each way, random remote and local pauses | zero drops; deep buffer peak 13,108,272 bytes against threshold plus headroom of 13,284,816 | `make test-top-long`, `lossless_100km`, run on the revision before the hand-over |
| Refresh during a 10 ms pause with jumbo frames in flight (R11) | no lapse of the far end's timer at 25, 50 and 100 Gb/s; longest XOFF received by the local switch about 4,000,000 cycles | `make test-top-long`, `r11_refresh_*`, run on the revision before the hand-over |
| Threshold against the span-length register | XOFF at 92,232 bytes at 120 km (90,784 from the formula) and 1,316,952 bytes at 100 km (1,315,784) | `make test`, top `span_km_sweep` |
| Dynamic thresholds, alpha 1/4 and 1 sharing the pool | 42,336 and 81,648 bytes held, 40,000 and 78,832 predicted | `make test`, top `alpha_shares` |
| Pool B reservations (R5, S2) | 22 class-5 starts with refill reads outstanding, least `o_avail_cells` 63; 150 of 150 frames of the released class in 16,000 cycles with 10 cells free | `make test`, top `deep_r5_reserve`, `deep_s2_guarantee` |
| Cell pool read rate (0.702 cells a cycle needed) | 1.000 cells a cycle | `make test`, cell `drain_rate_*`, `b2b_a`, `one_class_*` |
| XOFF evaluation after a change | 6 cycles | `make test`, adm `l2s_latency`, `s2l_latency` |
| Spill ordering rule, FIFOs, cell allocator, one writer per class and append within 24 cycles of EOF in the cell pool | proved (k-induction, PDR), with the hand-over inputs of the cell pool tied off | `make formal` |
| Cell conservation at four cells per class | bounded, depth 6 (counts alone depth 8) | `make formal` |
| Spill ordering models | message model with the failed-write range and pipeline model with the hand-over pass | `make model` |
| Line and branch coverage of `rtl/`, 90% each | 99.1% lines, 97.8% branches, 30 of 32 cover points hit, on the revision before the hand-over | `make coverage` |
| Planted faults | 29 of 30 caught and M07 waived, on the revision before the hand-over | `make mutants` |
| 400 MHz at the slow corner | met by the whole block in synthesis, worst setup slack +370.3 ps (layout not passed) | `make synth` (table below) |

Synthesis of the whole `gtm_top` with `SYNTH_HIERARCHICAL=1` (`make synth`) on
this revision's RTL, timed at the slow corner at 400 MHz on data pins with
input and output delays on every port. The whole block meets 400 MHz with
+370.3 ps of worst setup slack, in `gtm_spill` (refill to the staging class
counts, 43 levels). Before the counter and spill rework the same run gave
971,024 cells and -119.2 ps.

| Unit | Cells | Flops | Macros | Area (um2) | Worst setup slack (ps) | Levels |
|---|---|---|---|---|---|---|
| `u_adm_l2s` | 21,741 | 2,979 | 0 | 3,010.2 | +1,391.2 | 21 |
| `u_adm_s2l` | 27,608 | 3,455 | 0 | 3,760.9 | +1,219.3 | 23 |
| `u_pfc` | 34,472 | 5,918 | 0 | 4,806.6 | +1,313.6 | 23 |
| `u_pool_a` | 136,471 | 20,252 | 66 | 121,820.6 | +867.4 | 34 |
| `u_pool_b` | 146,399 | 21,516 | 66 | 123,071.1 | +658.5 | 35 |
| `u_regs` | 29,166 | 4,806 | 3 | 5,032.4 | +677.3 | 30 |
| `u_sched_local` | 51,281 | 8,650 | 0 | 6,913.4 | +1,248.4 | 26 |
| `u_sched_span` | 51,281 | 8,650 | 0 | 6,913.4 | +1,248.8 | 26 |
| `u_spill` | 263,163 | 42,257 | 28 | 62,047.0 | +370.3 | 43 |
| whole `gtm_top` | 761,837 | 118,513 | 163 | 337,411.7 | +370.3 | 43 |

No unit has passed `make pnr` yet (see the known issues).

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by probing or reasoning.

- The spill exit by hand-over is built, and a class leaves spill mode under
  steady 60% load at every frame size (top `handover_exit_*`). The older frames
  still staged at the hand-over are then packed and written, 512 to 3,584 bytes
  in the next 200,000 cycles, so the target of zero bytes to HBM after the exit
  is missed and the five `handover_exit_*` tests fail.
- The hand-over starts when the ring is within 64 blocks of the last packed
  record, not when it is exactly caught up as the approved rule states,
  because with the exact rule a class under steady load is never handed over.
  Order does not depend on this bit (model run `pipe_near`), but the rule has
  not had an independent review (design review row M1).
- Design review H2 is only partly built: refill stops at the epoch boundary,
  but the kept start map and the unpacker's wait rule are not, so a read error
  on the block that holds an epoch boundary can hang the class. This is a known
  hang and blocks a release.
- Spill bench `handover_9212` and `handover_reentry` fail: at steady 60% load
  of 9,212-byte frames the ring stays more than 64 blocks behind in that bench,
  so the class is never handed over.
- Admission bench `s2l_random_2` fails: after the random phase with hand-overs,
  class 6 keeps its spill bit once every frame and return has drained. The
  cause is not found.
- The top-level hand-over tests `handover_60` to `handover_mix`,
  `handover_churn`, `handover_after_entry` and `handover_join_before_append`
  fail: the class does leave spill mode, but the spill clock stays enabled in
  1.4 to 3.1% of the 50,000 cycles after the exit (target under 1%) and 256 to
  3,328 bytes still go to HBM, and the churn and ordering cases reach fewer
  exits than the tests ask for.
- Top `deep_r5_full` fails: a class entering spill mode with pool B full has
  its 152-cell refill guarantee counted with no free cells behind it, so
  `o_avail_cells` reaches -78 and pool B free cells 0, and refill reads inside
  the guarantee ignore `i_pb_avail`. The reservation rule of review case R5
  and the per-class guarantee (S2) must be reconciled in the specification.
- Top `deep_r5_race` fails: with `RESERVE_CELLS` 144, admission and refill both
  claim cells against an `o_avail_cells` a few cycles old and it reaches -4. No
  frame is lost in the run, and the default of 432 covers it.
- Layout: `make pnr` has not passed on any unit. `gtm_pfc` failed pin
  placement, then hold repair on its input ports, and a routed run did not
  finish. With port delays counted from the clock port, every input path
  loses the clock-tree insertion delay (about 300 ps at WC) to hold. `gtm_sched`
  and `gtm_cell` were not laid out at reduced sizes.
- `make gate` fails on this revision's netlist in Icarus: control outputs,
  the transmit valids among them, are unknown from cycle 23 (reset ends at
  16). The earlier netlist showed the same, traced to the admission charge
  registers, which are now reset, so the unknown value has another source that
  is not yet found.
- Area: the whole block is 761,837 cells beside 163 macros. The free-cell
  allocators (about 15,000 cells each, four of them) stay in flops, because
  each bank takes one allocation and two releases a cycle, and the scheduler
  transmit FIFOs (about 46,000 cells each) stay in flops because they are read
  in the cycle they are addressed. The counter store uses 283 clock gates.
- Formal: cell conservation is only bounded (depth 6, the counts alone depth
  8). Induction needs invariants over every cell's list membership and the
  allocator's search timing, and the reachable diameter (at least 25 cycles)
  is not reached. The RTL's own `FORMAL` assertions are never proved, because
  `read_slang` defines `SYNTHESIS`. The cell-pool proofs tie the hand-over
  inputs off (no join, one epoch), so no proof covers side runs, the join or
  the hop cell, and there is no proof of the hand-over ordering. `make formal`
  takes about 6 minutes.
- Planted faults: three rows (M03, M13, M18) left the table because their lines
  are gone, and three new rows are still to be drawn. M07 is waived with a
  reason and no equivalence proof. The rows were last run before the
  hand-over, and M10 and M19 only on a copy with a per-fault switch. CI runs
  only the `gtm_cell` and `gtm_sched` rows, because the admission and spill
  benches each have a known failure and the other rows were not run again on
  this revision.
- `make coverage` is built and passed on the revision before the hand-over,
  but it is not in CI, because it was not run again on this revision. It takes
  about 23 minutes at `JOBS=2`, mostly building, and no test reaches the cover
  points `cp_reads_max` and `cp_seg_drop`.
- The long runs (`make test-top-long`) ran on the revision before the
  hand-over. `lossless_mix_100km` met its data checks but failed on the far
  end's last PFC frames still in the fiber, and `line_rate_100km` delivered
  every frame but failed the same way; the testbench fix is not re-run.
- Counter wrap and tear-free 64-bit reads are tested in the counter store's
  bench only, not at the top. The byte-counter delta width relies on each byte
  source reporting at most one beat a cycle, which an assertion checks.
- `HBM_LOST_FRAMES` counts runs of lost records, not frames, because the
  number of frames in a run whose headers are lost cannot be known.
- A frame delivered with the HBM error flag whose record header lay in a bad
  block has its length rounded up to 8 bytes (the deep path section states it).
- With one class refilling alone and the minimum refill target of 152 cells,
  refill runs at about 77 Gb/s, so a class catches up slowly after a pause.
- With `SEG_COUNT` 1 a ring that fills its only segment can never release it
  (found by reasoning, not tested).
- The effect of an unaligned APB address is not specified.
- The `gtm_regs` counter store bench was written by the unit's designer. The
  admission bench's `wait_idle()` can return before the last queued frame.
- The top-level checkers read a few internal nets of `gtm_top` (status, events,
  spill clock enable, pool B ports) for per-cycle checks.
- The RTL has not been passed through `verible-verilog-format`, because
  formatting moves lines that the planted-fault table names.
