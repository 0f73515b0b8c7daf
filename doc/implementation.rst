Implementation
==============

We take the block through the stock OpenROAD flow for ASAP7 from one
configuration (``syn/config.mk``) and one constraint file
(``syn/constraint.sdc``). Synthesis uses the slang front end and no ABC
restructuring of adders, and the whole ``gtm_top`` is synthesized with
``SYNTH_HIERARCHICAL=1`` so that each unit is mapped on its own and reported
with its own area.

Memories
--------

Arrays over 4,096 bits go through the RAM wrappers (``gtm_ram_sp`` and
``gtm_rf_1r1w``), which tile the platform's SRAM macros in synthesis and use
their own behavioural model in simulation. The configuration accepts flop
arrays up to 8,384 bits, because the pool write queues (8 x 543) and the
scheduler transmit FIFOs (16 x 524) are read in the cycle they are addressed
and cannot be single-cycle macros.

The free-cell bitmaps of the pools stay in flops. Each bank takes one
allocation and up to two releases a cycle at arbitrary bits, and a 1R1W
register file would need a read-modify-write per release.

Constraints
-----------

The core clock is 2,500 ps. Every port except the clock has separate minimum
and maximum delays:

========================  =======
Delay                     ps
========================  =======
input, maximum            500
input, minimum            50
output, maximum           500
output, minimum           50
========================  =======

Port delays are counted from the clock as it arrives at the unit's own flops,
because the neighbour that drives or samples a port sits on the same clock
tree. The SDC gives them with ``-reference_pin`` on the clock pin of the first
flop by name that is clocked straight from ``i_clk``, not through a clock gate.
Before the clock tree is built that pin sees the ideal clock edge, so synthesis
timing is the same as from the clock port. After clock tree synthesis an input
path starts from the insertion delay (about 300 ps at WC) like the flop that
captures it, so that delay does not count against hold.

Synthesis timing (``make synth``) leaves the reset out, because the reset net
is not buffered before placement. Layout times it like any other input.

Layout
------

``make pnr PNR_TOP=<unit> PNR_PARAMS="<name value ...>"`` lays out one unit to
the routed and filled design and then runs ``syn/pnr_report.tcl`` on the final
database with the extracted parasitics. ``syn/pnr_check.py`` fails on a missing
report, an unparsed line, an unrouted net, a violation left by the router, or
negative setup or hold slack at WC or BC. The markers of the DRC check on the
final layout are reported by type and layer but do not fail the check (see
below).

The whole block is far over the 40,000 cells that lay out in reasonable time
and memory, so we lay it out unit by unit, one layout at a time and none over
about 50,000 cells:

- ``gtm_pfc``, ``gtm_regs`` and both variants of ``gtm_adm`` are laid out
  whole.
- ``gtm_sched`` (about 49,000 cells, most of them its 16-entry transmit FIFO)
  is laid out with ``FIFO_DEPTH 8``. The depth must be at least the four beats
  a frame needs in the FIFO before it starts. The reduced depth is for layout
  only and makes no claim on throughput.
- ``gtm_cell`` is not laid out. As pool B its size hardly depends on
  ``NUM_CELLS``, because the two eight-entry bank write queues (543 bits an
  entry), the 32-entry append FIFO and the reader are the same at every size.
  The README gives its synthesis size (``make synth SYN_TOP=gtm_cell``) at
  ``NUM_CELLS 64 FRAME_CELLS 6``, the smallest pool B of the unit testbench,
  which has 16,787 flops and four macros.
- ``gtm_spill`` (about 270,000 cells) is laid out by submodule, each as its own
  top with its default parameters, which are those of ``gtm_spill``: the
  packer, write engine, staging buffer, refill engine, hand-over block and
  segment manager. The tracker (``u_trk``) and the unpacker (``u_unpack``)
  are over the limit and have no size parameter, so they are not laid out.

The hand-over block takes the gated clock of ``gtm_spill`` on its own port
(``i_gclk``). Laid out alone, that port gets a second clock of the same period
and phase in the SDC, so the paths between the two clocks are timed.

Floorplan and power grid
------------------------

The core is sized for 40% utilization of cells and macros together, with a
2 um halo round every macro. The segment manager alone is set to 15%, because
its 1,900 cells sit beside eight macros 42 um tall, and a core sized for 40%
is too low for two rows of them and too narrow for one. At 40% its macros
with their halos take 3,010 um2 of a 4,109 um2 core, and the macro placer
finds no tiling.

The power grid is the platform's (M1 and M2 rails, M5 and M6 straps every
5.4 um) with one addition in ``syn/pdn.tcl``. A ``fakeram_512x8`` is 4.18 um
wide, so it can sit between two M5 straps and its M4 rails are then left
unconnected. Without further straps this leaves two of the eight macros of
the segment manager (``u_successor``) unconnected at 15%. Every unrotated
macro therefore gets its own M5 straps every 2.16 um, tied to the core M6
straps, so every macro of that floorplan has vias from its M4 rails to M5 and
from M5 to M6. Units without macros get the platform grid alone.

Spill engine by submodule
-------------------------

``make synth SYN_TOP=gtm_spill SYNTH_HIERARCHICAL=1`` keeps the submodules of
``gtm_spill`` apart and gives the table below, timed at WC at 400 MHz with the
port delays on the ports of ``gtm_spill``, here on the RTL of a98dcad. Each
row counts the submodule with the FIFOs and RAM wrappers under it. Synthesis
flattens the two smallest submodules (``u_ret`` and ``u_w1``) into the top
level, so their cells are counted there.

============  =======  ======  ======  ==========  ======================  ======
Instance        Cells   Flops  Macros  Area (um2)  Worst setup slack (ps)  Levels
============  =======  ======  ======  ==========  ======================  ======
``u_unpack``   70,358   9,274       0     9,013.0                  +676.0      32
``u_trk``      59,523  11,860       8    20,771.4                  +501.0      44
``u_pack``     47,846   6,709       8     8,078.4                  +440.2      37
``u_wr``       35,797   6,855       0     5,043.0                  +550.5      41
``u_stage``    32,924   6,354       4    15,687.7                   +47.5      45
``u_rd``       14,031   1,231       0     1,815.5                  +144.3      45
``u_hand``      4,164      40       0       463.0                +1,545.3      10
``u_seg``       1,888     279       8     1,626.8                  +125.1      42
top level       2,296     215       0       260.3                  +370.1      38
whole         268,827  42,817      28    62,759.1                   +47.5      45
============  =======  ======  ======  ==========  ======================  ======

The 42,817 flops sit mostly in the tracker (11,860), the unpacker (9,274), the
write engine (6,855), the packer (6,709) and the staging buffer (6,354). These
five hold 41,052 of them, and the refill engine, segment manager, hand-over
and the flattened return and writer-1 logic hold the remaining 1,765. The
worst path of the whole engine starts at ``i_pb_main_cells`` and ends at the
per-class frame counts of the staging buffer, 45 levels deep after the 500 ps
input delay.

Hold repair
-----------

Hold is repaired by the stock timing repair after clock tree synthesis and
after global routing, to a margin of 20 ps (``HOLD_SLACK_MARGIN``), because the
flow has no repair after detailed routing and the extracted wires differ from
the placement estimate.

Port delays counted from the clock port would make every input path lose
the tree insertion delay to hold. On ``gtm_pfc`` (RTL of d1095c9) that left
3,914 failing endpoints after clock tree synthesis, more than the stock
repair mends with its own buffers, and a repair step with the platform's hold
buffers put in 10,914 cells (24% more cell area). With the port delays
counted from a flop of the unit, the repair after clock tree synthesis finds
no hold path under the 20 ps margin on ``gtm_adm`` (``DEEP 0``) nor on
``gtm_pfc``, and no failing setup path, so the flow has no extra hold repair
step. The ``gtm_adm`` layout of a98dcad ran with that step, which found no
path to repair.

Design rule checks
------------------

The pass criterion is the one the requirements name: every net routed and no
violation left by the router. ``syn/pnr_report.tcl`` also runs the router's
checker once more on the whole final layout, which finds markers that the
router did not report. They are listed per type and layer in the results but do
not fail the check. On ``gtm_adm`` every marker names a single net, and most of
them are end-of-line keep-out and spacing markers on M2 and M3. Of its 170
markers, 124 lie within 0.1 um of a cell pin of their own net, and the check
finds 170 markers on the routed database before filler cells are placed too.

Flow settings do not remove them. On the quanta generator alone (``make pnr
PNR_TOP=gtm_pfc_quanta``, 189 cells, RTL of c602ab1), with the stock settings
the final check finds 8 markers (3 end-of-line keep-out on M2, 4 on M3 and one
metal spacing on M3). Restricting vias inside pins to M1
(``VIA_IN_PIN_MIN_LAYER=M1``, ``VIA_IN_PIN_MAX_LAYER=M1``) and using only the
technology's own vias (``DISABLE_VIA_GEN=1``) left 4 markers, all on M2 (3
end-of-line keep-out, one metal spacing). The settings do not remove the
markers, so the configuration keeps the stock ones.

Layout results
--------------

Every figure comes from ``make pnr`` with the unit and parameters named, at
400 MHz. Setup and hold slack are the worst on the extracted parasitics of the
final layout.

The README gives the figures of every unit laid out, with the RTL each ran
on. ``gtm_adm`` with ``DEEP 0`` (``make pnr PNR_TOP=gtm_adm PNR_PARAMS="DEEP
0"``) has 2,782 flops. Its 170 final-check markers lie 120 on M2, 37 on M3 and
13 on M4 and M5, and they are 123 end-of-line keep-out, 28 metal spacing, 9
end-of-line spacing, 8 corner spacing and 2 minimum width markers, each on a
single net. Its detailed routing took 91 minutes on two threads and peaked at
6.3 GB.

The segment manager (``make pnr PNR_TOP=gtm_spill_seg``) has not been laid
out with the floorplan and power grid above.

The units not laid out are, in the order we plan to take them, ``gtm_adm`` with
``DEEP 1``, ``gtm_sched`` with ``FIFO_DEPTH 8``, ``gtm_regs``, then the
packer, write engine, staging buffer, refill engine, hand-over block and
segment manager of ``gtm_spill``.

Gate-level simulation
---------------------

``make gate`` runs ``dv/gate/tb_gate.sv`` in Icarus on the netlist of
``make synth`` (``GATE_NETLIST`` picks another), with the platform's RVT cell
models and our own models of the SRAM macros. Cell delays are left out
(``-gno-specify``), and the testbench drives and samples on the falling edge.
Every flop and macro word starts unknown. The testbench checks that every
control output is known from the second reset cycle on, reads the ID register,
and sends four frames each way (64 to 1,500 bytes, on four classes) that must
leave the other port intact and in order. On the whole block it takes about two
minutes to compile and two to run.

A register that loads only with its valid and has no reset is normal in the
RTL, but in the netlist it can make a control output unknown. Synthesis merges
the valid into the logic that uses the value, for example the adder of a use
counter, and the cell models then pass the unknown operand on although the
valid is low. The silicon is not affected, because the merged logic gives the
same result for every value of the register, but the simulation never
recovers. Such a register must therefore be reset, or its output gated by its
valid at a module boundary, where it feeds a counter or any other control
state. Two places in the block need this:

- The credit registers of ``gtm_adm`` (``deq_charge_r`` and ``ret_charge_r``
  with their class and drop bits) are reset. Without a reset the use counts,
  every XOFF bit and both transmit valids are unknown from seven cycles after
  reset.
- The storage of ``gtm_fifo`` is read on ``o_pop_data`` while the FIFO is
  empty, so the FIFO head reads as zero then. Otherwise the head of the pool
  B append queue (``u_pend``) reaches the frame counts of the pool B reader in
  the first cycle after reset, and the local transmit valid is unknown once
  the first frame is read.

To follow an unknown value, ``GATE_ARGS=+dump_from=N`` writes the whole
netlist to ``gate.vcd`` in the build folder from cycle N on. Flops keep their
RTL register names in the netlist, so the value can be traced back register by
register.

Netlist in the top-level testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make gate-top`` runs one test of the top-level list on the same netlist
(``smoke`` by default, ``GATE_TOP_TEST`` picks another), in Verilator, with
the test's own stimulus, plusargs and checks. The test plan lists the checks
that the netlist build leaves out. ``dv/gate/flatten.tcl`` has Yosys read the
standard cells from their Liberty files (``read_liberty -ignore_miss_func``)
and merge them as plain logic into the units that synthesis kept. The clock
gate has a state table, which Yosys skips, so it and the SRAM macros remain
instances with our own models (``dv/gate/asap7_icg.sv`` and the macro models
of the RAM bench). Verilator has two states, so flops and macro words start at
random values rather than unknown. Unknown values are the job of ``make
gate``.

The whole block is large for Verilator. On the netlist of 77571de, Yosys
takes 6 minutes and 6.7 GB to write the 1.6 million gates, and Verilator a quarter of an hour and 8 GB to
turn them into 404 C++ files, so the build must not run beside a layout.
