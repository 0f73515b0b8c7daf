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
  hysteresis, tail drop on lossy classes only, overrun counting. The span-to-local
  headroom is computed from the span-length register (122,500 bytes a
  kilometre of round trip plus two maximum frames plus a margin).
- Two cell pools of 4,096 64-byte cells in banked single-port RAM, with
  per-class linked lists, pre-allocated tails, per-bank free bitmaps with a
  pipelined search, posted per-bank write queues, reads winning collisions,
  two writers on pool B with a per-class lock and class interleaving, and a
  reservation count shared by ingress and refill.
- The deep path: store-and-forward staging, a packer that fills 256-byte HBM
  bursts end to end with per-class partial blocks, a shared pool of 64 KiB
  segments chained per class, commit on write response, round-robin refill
  with per-class targets and guarantees, a 64-tag tracker with in-order
  release per class, an unpacker into pool B, drain-through when a class's ring
  is caught up, error handling that delivers damaged frames flagged, and a gated
  clock.
- Two egress schedulers, strict priority over deficit round robin, pause-aware
  and frame-granular, committing by queued wire time.
- Per-class 64-bit counters in register files with read-modify-write
  pipelines, sticky interrupt causes, and a C register header checked against
  the documented map.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, with `rtl/gtm.f` listing the whole block |
| `dv/` | testbench, bus-functional models, reference model, unit benches, Murphi models, test inputs |
| `doc/` | interface specification (`interface.rst`), design notes, review record, test plan |
| `syn/` | synthesis and elaboration scripts for the ASAP7 flow |
| `sw/` | C register header |

## Build and test

The test command, run by CI from a clean clone:

```
make lint elab formal && make -j 4 test
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole block |
| `make elab` | Yosys reads the block and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | unit benches (`gtm_cell`, `gtm_adm`, `gtm_spill`, and the ASAP7 RAM mapping) and the top-level tests, self-checking, fixed seeds. Tests listed in `dv/tests/known_failures.txt` run and report their failure without failing the target |
| `make formal` | SymbiYosys proofs of the spill ordering rule, the FIFO and the cell allocator, and a bounded check of cell conservation |
| `make test-top-long` | long top-level runs (100 km span, full-length refresh), not in CI |
| `make model` | Murphi models of the spill ordering protocol (not in CI) |
| `make synth` | ASAP7 synthesis and timing at 400 MHz with the OpenROAD flow (not in CI) |
| `make mutants` | planted one-line faults from `dv/mutants.tsv` against their tests |

The EDA tools (Verilator 5.052, slang, Yosys, SymbiYosys) come with the build
machine. `.ci/run` installs scapy from PyPI.

## Measured results

Figures from the runs of this revision. Each names the make target and test
that measured it. The requirements' targets are quoted as written.

| Target | Measured | Source |
|---|---|---|
| Line rate each way, 65-byte client frames | 99.96 Gb/s on local TX and on span TX, 100.00 Gb/s offered | `make test`, top `r13_small` |
| Line rate through the HBM path, frames of 60 to 9,212 bytes | 100.00 Gb/s on local TX with every frame through HBM | `make test`, top `deep_line_rate` |
| Line rate through the HBM path, 500 ns read latency, 20% backpressure | 99.8 Gb/s into staging with no stall, 131 Gb/s refill | `make test`, spill `line_rate` |
| 60% load without pauses: no bytes to HBM, spill unit enabled under 1% of cycles | 0 bytes, enabled in 0 of 231,430 cycles | `make test`, top `deep_load60` |
| While spilling, at least 95% of bursts full | 98.6% | `make test`, spill `full_bursts` |
| No frame of a paused class starts later than 32 cycles after the PFC's `tlast` | no late start at 25, 50 and 100 Gb/s, with our own PFC frames inserted | `make test`, top `pause_react_*`, `r12_react_*` |
| Timers within one quantum at every local rate | release within 3 cycles of the timer's end (pipeline included) at 25, 50 and 100 Gb/s; 40,963 cycles against 40,960 after a 100 to 25 Gb/s change | `make test`, top `pause_react_*`, `rate_drop` |
| Cell pool read rate (0.702 cells a cycle needed) | 1.000 cells a cycle | `make test`, cell `drain_rate_*`, `b2b_a`, `one_class_*` |
| XOFF evaluation after a change | 6 cycles | `make test`, adm `l2s_latency`, `s2l_latency` |
| Spill ordering rule, FIFO | proved (k-induction, PDR) | `make formal` |
| Cell conservation | bounded, depth 11 (32 cells) | `make formal` |
| 400 MHz at the slow corner | `gtm_pfc`, `gtm_adm`, `gtm_cell`, `gtm_sched`, `gtm_regs` and the RAM wrappers, each synthesized alone from an earlier revision, meet it (worst +856 ps in `gtm_sched`). `gtm_spill` and the whole top did not finish synthesis | `make synth SYN_TOP=<unit>` |

## Known issues

Each line is a missed target, a failing test, a feature not yet built or a
weakness found by probing or reasoning.

- A class carrying uniform frames shorter than about 300 bytes at steady 60%
  load after one pause stops writing to HBM but stays in spill mode, with the
  spill unit's clock enabled, because every SOF arrives before the previous
  frame's charge has come back (spill `drain_steady_60` checks the rest). The
  exit by hand-over that removes this is specified in `doc/spill.rst` and
  model-checked (`make model`), but not yet built in RTL.
- A frame delivered with the HBM error flag whose record header lay in a bad
  block has its length rounded up to 8 bytes (the deep path section states it).
- Timing is not closed for the whole block: `gtm_spill` and `gtm_top` did not
  finish synthesis. The unpacker's lane multiplexers and start encoders and
  the tracker's per-class header multiplexers are expected to exceed 2.5 ns
  and are not yet pipelined. Layout (`make pnr`) is not built.
- Area: `gtm_regs` synthesizes to about 173,000 cells because its counter
  register files are each under 4,096 bits and stay in flops, and each
  `gtm_sched` to about 51,000 because of its 16-beat transmit FIFO in flops.
  The synthesis configuration raises `SYNTH_MEMORY_MAX_BITS` to 8,384 so that
  the flop FIFOs of the schedulers and the pool write queues are accepted.
- Coverage (`make coverage`, 90% of lines and branches) is not built.
- Planted faults (`make mutants`, table in `dv/mutants.tsv`): 21 of 30 are
  caught by their named tests. M02, M05, M07, M13 and M16 (`gtm_spill`), M10
  and M19 (`gtm_pfc`), M20 and M24 (`gtm_adm`) survive and need new tests or
  an equivalence argument. CI runs only the `gtm_cell` and `gtm_sched` rows,
  whose share is all caught.
- The top-level test `deep_r5_reserve` fails: its stimulus never starts a
  frame of the unspilled class while refill reads are outstanding and pool B
  is short, so review case R5 is shown only in the spill and cell benches.
- The per-class refill guarantee of pool B (review case S2) has no test of its
  own. The per-class failed-write range of the spill unit is not in the Murphi
  model, which checks a different fix.
- The long runs (`make test-top-long`: the lossless target with a 100 km span,
  the full-length refresh cases) were not run on this revision.
- The `gtm_cell` unit bench and its model were written by the unit's
  designer, not by an independent verifier.
- The top-level checkers read a few internal nets of `gtm_top` (status,
  events, spill clock enable) for per-cycle checks, and compare most counters
  as sums over classes.
- The RTL is hand-aligned and has not been passed through
  `verible-verilog-format`; formatting it moves lines that the planted-fault
  table names, so it waits for the next draw.
- With one class refilling alone and the minimum refill target of 152 cells,
  refill runs at about 77 Gb/s, so a class catches up slowly after a pause.
