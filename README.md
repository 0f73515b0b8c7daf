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
make lint elab && make -j 4 test
```

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the whole block |
| `make elab` | Yosys reads the block and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | unit benches (`gtm_cell`, `gtm_adm`, `gtm_spill`) and the top-level tests, self-checking, fixed seeds |
| `make model` | Murphi models of the spill ordering protocol (not in CI) |
| `make synth` | ASAP7 synthesis and timing at 400 MHz with the OpenROAD flow (not in CI) |
| `make mutants` | planted one-line faults from `dv/mutants.tsv` against their tests |

The EDA tools (Verilator 5.052, slang, Yosys, SymbiYosys) come with the build
machine. `.ci/run` installs scapy from PyPI.

## Measured results

RESULTS

## Known issues

KNOWN
