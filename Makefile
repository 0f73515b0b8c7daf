# Garlic-TM build, lint and test targets.
BUILD     ?= build
# JOBS is the number of C++ compile jobs of one bench build. Under make -j the
# builds share make's job slots instead, and JOBS has no effect.
JOBS      ?= $(shell nproc)
TEST_JOBS ?= 4
VERILATOR ?= verilator
RTL_F     := rtl/gtm.f
RTL_SRCS  := $(shell cat $(RTL_F))
# Verilator joins its C++ files into one per build job unless told otherwise.
# The top bench's test coroutines then share one file that takes over ten
# minutes to compile, so every file is compiled on its own. The Slow files
# (construction, reset and settle code, run once) are compiled without
# optimization, which takes a fraction of the time. Every bench counts lines,
# branches and cover points, so make coverage needs no builds of its own.
SIM_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique -O2 --output-groups 0 \
             -MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O2 \
             --coverage-line --coverage-user dv/coverage/coverage.vlt
UNITS     := cell adm spill ram regs sched
# Benches run in Icarus, four-state and without coverage data
ICARUS_UNITS := sched
MUTANT_JOBS ?= 4
MUTANT_UNITS ?=
MUTANT_IDS   ?=
# Bench C++ goes through ccache when it is installed, with the cache in the
# build folder. Planted-fault copies share it, so a fault recompiles only the
# files that it changes.
OBJCACHE   ?= $(if $(shell command -v ccache),ccache)
ifeq ($(CCACHE_DIR),)
CCACHE_DIR := $(abspath $(BUILD))/ccache
endif
export OBJCACHE CCACHE_DIR
# Every top bench build holds TOP_LOCK when it is set, so that a shared
# machine runs one at a time.
TOP_LOCK   ?=

.PHONY: all lint elab test test-unit test-top clean $(addprefix unit-,$(UNITS))
.SECONDEXPANSION:

all: lint elab test

# LINT
lint:
	$(VERILATOR) --lint-only -Wall -Wno-MULTITOP -f $(RTL_F) --top-module gtm_top rtl/lint_waivers.vlt
	slang --top gtm_top -f $(RTL_F) --quiet
	python3 scripts/check_regs_header.py
	@for file in $(RTL_SRCS); do \
	  verible-verilog-format --verify $$file || { echo "$$file is not formatted"; exit 1; }; \
	done

# ELABORATION CHECKS
elab:
	mkdir -p $(BUILD)/elab
	rm -f $(BUILD)/elab/yosys.log $(BUILD)/elab/netlist.il
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys | cat > $(BUILD)/elab/netlist.il
	python3 scripts/check_elab.py $(BUILD)/elab/yosys.log $(BUILD)/elab/netlist.il

# SYNTHESIS (outside CI)
# The OpenROAD flow runs in a work folder under $(BUILD). SYN_TOP, SYN_PARAMS
# and SYN_FILES pick another top, for example a RAM wrapper alone.
SYN_TOP    ?= gtm_top
SYN_PARAMS ?=
SYN_FILES  ?=
SYN_WORK   ?= $(abspath $(BUILD))/flow/$(SYN_TOP)
SYN_FLOW   := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
              DESIGN_NAME=$(SYN_TOP) VERILOG_TOP_PARAMS="$(SYN_PARAMS)" NUM_CORES=2 \
              $(if $(SYN_FILES),VERILOG_FILES="$(addprefix $(CURDIR)/,$(SYN_FILES))")
SYN_RESULT := $(SYN_WORK)/results/asap7/$(SYN_TOP)/base

.PHONY: synth
synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYN_WORK)
	cd $(SYN_WORK) && TMPDIR=/tmp $(SYN_FLOW) synth
	cd $(SYN_WORK) && TMPDIR=/tmp GTM_TOP=$(SYN_TOP) GTM_NETLIST=$(SYN_RESULT)/1_2_yosys.v \
	  GTM_SDC=$(abspath syn/constraint.sdc) GTM_REPORT_DIR=$(SYN_WORK) \
	  GTM_LIBS="$$($(SYN_FLOW) -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  sta -no_init -no_splash -exit $(abspath syn/timing.tcl)
	python3 syn/synth_report.py $(SYN_WORK) $(SYN_TOP)

# GATE-LEVEL SIMULATION (outside CI)
# The netlist of make synth in Icarus from unknown state, with the platform's
# cell models and our own macro models.
# GATE_ARGS passes plusargs, for example +dump_from=20 for a waveform.
GATE_NETLIST ?= $(SYN_RESULT)/1_2_yosys.v
GATE_CELLS   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATE_ARGS    ?=

.PHONY: gate
gate:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f "$(GATE_NETLIST)" || { echo "no netlist at $(GATE_NETLIST)"; exit 1; }
	mkdir -p $(BUILD)/gate
	rm -f $(BUILD)/gate/tb_gate.log
	iverilog -g2012 -gno-specify -s tb_gate -o $(BUILD)/gate/tb_gate.vvp dv/gate/tb_gate.sv \
	  dv/unit/ram/asap7_macros.sv $(GATE_NETLIST) $(wildcard $(GATE_CELLS)/*RVT*.v) $(GATE_CELLS)/empty.v
	vvp -n $(BUILD)/gate/tb_gate.vvp +vcd=$(BUILD)/gate/gate.vcd $(GATE_ARGS) | tee $(BUILD)/gate/tb_gate.log
	grep -q "^PASS gate" $(BUILD)/gate/tb_gate.log

# NETLIST IN THE TOP BENCH (outside CI)
# One test of the top-level list runs on the netlist of make synth in
# Verilator, with its own stimulus and plusargs. Yosys turns the standard cells
# into plain logic from their Liberty functions, and GTM_NETLIST leaves out the
# checks that read internal nets. Verilator takes about 9 GB for the whole
# block, so the build must not run beside a layout. The graph optimizer is
# left out (-fno-dfg), which saves a tenth of that, and the C++ is compiled at
# -O1, one file a job, to keep the time and memory of each job down.
GATE_TOP_TEST    ?= smoke
GATE_TOP_JOBS    ?= 2
GATE_TOP_TIMEOUT ?= 14400
GATE_TOP_DIR     := $(BUILD)/gate-top
GATE_TOP_FLAGS   := --binary --timing --assert -j $(GATE_TOP_JOBS) -Wno-fatal -Wno-lint -Wno-style \
                    --x-assign unique --x-initial unique -O2 -fno-dfg --output-groups 0 --timescale 1ps/1ps \
                    -DGTM_NETLIST \
                    -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O1 -MAKEFLAGS OPT_GLOBAL=-O1

$(GATE_TOP_DIR)/netlist.v: $(GATE_NETLIST) dv/gate/flatten.tcl dv/gate/asap7_icg.sv
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@test -f "$(GATE_NETLIST)" || { echo "no netlist at $(GATE_NETLIST)"; exit 1; }
	mkdir -p $(GATE_TOP_DIR)
	GATE_NETLIST=$(GATE_NETLIST) GATE_TOP=gtm_top GATE_OUT=$@.tmp GATE_ICG_MODEL=dv/gate/asap7_icg.sv \
	  GATE_LIBS="$$($(SYN_FLOW) -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')" \
	  TMPDIR=/tmp yosys -q -c dv/gate/flatten.tcl
	mv $@.tmp $@

$(GATE_TOP_DIR)/Vtb: $(GATE_TOP_DIR)/netlist.v dv/gate/tb_top.f dv/gate/asap7_icg.sv \
                     sw/gtm_regs.h $(wildcard dv/tb/*) $(wildcard dv/bfm/*) $(wildcard dv/model/*) \
                     dv/unit/ram/asap7_macros.sv
	$(if $(TOP_LOCK),flock $(TOP_LOCK)) $(VERILATOR) $(GATE_TOP_FLAGS) -f dv/gate/tb_top.f $< \
	  --top-module tb_top --Mdir $(GATE_TOP_DIR)/obj -o ../Vtb

.PHONY: gate-top
gate-top: $(GATE_TOP_DIR)/Vtb
	grep -E '^$(GATE_TOP_TEST)[[:space:]]' dv/tests/top_tests.txt > $(GATE_TOP_DIR)/tests.txt
	TEST_TIMEOUT=$(GATE_TOP_TIMEOUT) scripts/run_tests.sh $< $(GATE_TOP_DIR)/tests.txt $(GATE_TOP_DIR)/logs

# LAYOUT (outside CI)
# One unit at a time, from the same config and SDC as synthesis. PNR_PARAMS
# gives reduced sizes for a unit too large to lay out whole.
PNR_TOP    ?= gtm_pfc
PNR_PARAMS ?=
PNR_CORES  ?= 2
PNR_SPACE  := $() $()
PNR_WORK   ?= $(abspath $(BUILD))/pnr/$(subst $(PNR_SPACE),_,$(strip $(PNR_TOP) $(PNR_PARAMS)))
PNR_FLOW   := $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
              DESIGN_NAME=$(PNR_TOP) VERILOG_TOP_PARAMS="$(PNR_PARAMS)" NUM_CORES=$(PNR_CORES)

.PHONY: pnr
pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(PNR_WORK)
	cd $(PNR_WORK) && TMPDIR=/tmp $(PNR_FLOW) finish
	cd $(PNR_WORK) && rm -f pnr_summary.txt && $(PNR_FLOW) run \
	  RUN_SCRIPT=$(abspath syn/pnr_report.tcl) RUN_LOG_NAME_STEM=7_gtm_report
	python3 syn/pnr_check.py $(PNR_WORK)

# SIMULATION
# The top bench is listed first so that its build, the longest, starts first
SUITES    := top $(addprefix unit-,$(UNITS))
SUMMARIES := $(foreach suite,$(SUITES),$(BUILD)/$(suite)/logs/summary)
test_list  = $(if $(filter top,$1),dv/tests/top_tests.txt,dv/unit/$(1:unit-%=%)/tests.txt)

$(BUILD)/unit-%/Vtb: $(RTL_SRCS) $$(wildcard dv/unit/$$*/*) $(wildcard dv/bfm/*) dv/coverage/coverage.vlt
	mkdir -p $(BUILD)/unit-$*
	$(VERILATOR) $(SIM_FLAGS) -f dv/unit/$*/tb.f --top-module tb_$* \
	  --Mdir $(BUILD)/unit-$*/obj -o ../Vtb

# The RTL's concurrent assertions, which Icarus cannot parse, are left out
# with SYNTHESIS. They run in the Verilator benches.
$(BUILD)/unit-sched/Vtb: $(RTL_SRCS) $(wildcard dv/unit/sched/*)
	mkdir -p $(BUILD)/unit-sched
	iverilog -g2012 -DSYNTHESIS -s tb_sched -o $@ -c dv/unit/sched/tb.f

$(BUILD)/top/Vtb: $(RTL_SRCS) sw/gtm_regs.h $(wildcard dv/tb/*) $(wildcard dv/bfm/*) $(wildcard dv/model/*) \
                  $(wildcard dv/formal/sva/*) dv/coverage/coverage.vlt
	mkdir -p $(BUILD)/top
	$(if $(TOP_LOCK),flock $(TOP_LOCK)) $(VERILATOR) $(SIM_FLAGS) -f dv/tb/tb.f --top-module tb_top \
	  --Mdir $(BUILD)/top/obj -o ../Vtb

# A suite runs again when its binary, list or inputs change, and always when a
# test target is asked for. The summary is written even when tests fail, so
# the sums below and make coverage see every result.
ifneq ($(filter test test-unit test-top $(addprefix unit-,$(UNITS)),$(MAKECMDGOALS))$(if $(MAKECMDGOALS),,all),)
.PHONY: $(SUMMARIES)
endif
$(SUMMARIES): $(BUILD)/%/logs/summary: $(BUILD)/%/Vtb $$(call test_list,$$*) dv/tests/known_failures.txt \
                                      $(wildcard dv/tests/cases/*) scripts/run_tests.sh
	COV_DIR=$(BUILD)/cov/$* TEST_JOBS=$(TEST_JOBS) scripts/run_tests.sh $< $(call test_list,$*) \
	  $(BUILD)/$*/logs || true

# Sum of the summaries given, with the number of suites expected
sum_results = cat $1 2>/dev/null | awk -v suites=$2 '{p += $$1; f += $$2; k += $$3; n++} \
  END {if (n != suites) {print "missing suite results"; f += suites - n} \
  if (k) print k " known failures, listed in dv/tests/known_failures.txt"; \
  print "total: " p " passed, " f " failed"; exit (f > 0)}'

$(addprefix unit-,$(UNITS)): unit-%: $(BUILD)/unit-%/logs/summary
	@$(call sum_results,$<,1)

test-top: $(BUILD)/top/logs/summary
	@$(call sum_results,$<,1)

test-unit: $(addprefix unit-,$(UNITS))

# Every bench binary, without running a test
.PHONY: benches
benches: $(foreach suite,$(SUITES),$(BUILD)/$(suite)/Vtb)

test: $(SUMMARIES)
	@$(call sum_results,$(SUMMARIES),$(words $(SUITES)))

clean:
	rm -rf $(BUILD)

# MODEL CHECKING (outside CI)
.PHONY: model
model:
	$(MAKE) -C dv/murphi BUILD=$(abspath $(BUILD))/murphi

# FORMAL PROOFS
FORMAL_BUILD := $(BUILD)/formal

.PHONY: formal
formal:
	dv/formal/run.sh $(FORMAL_BUILD)

# LONG TOP-LEVEL RUNS (outside CI)
.PHONY: test-top-long
# Runs of millions of cycles take over an hour of wall time each on a loaded
# machine, so the wall-clock limit is raised here; each test keeps its own
# cycle watchdog.
test-top-long: $(BUILD)/top/Vtb
	TEST_TIMEOUT=14400 scripts/run_tests.sh $< dv/tests/long_tests.txt $(BUILD)/top/logs-long

# PLANTED FAULTS (deliberate test bugs, each applied to a copy of the tree)
.PHONY: mutants
mutants:
	python3 scripts/mutants.py run --jobs $(MUTANT_JOBS) --build-jobs $(JOBS) --build $(BUILD) \
	  $(if $(MUTANT_UNITS),--units $(MUTANT_UNITS)) $(if $(MUTANT_IDS),--ids $(MUTANT_IDS)) \
	  $(if $(TOP_LOCK),--top-lock $(TOP_LOCK))

# COVERAGE
# Line, branch and cover-point coverage of rtl/ over the runs of make test,
# checked against dv/coverage/exclusions. A suite whose results are older than
# its binary runs first. A failing test fails the target after the figures.
.PHONY: coverage
coverage: $(SUMMARIES)
	python3 scripts/coverage.py $(BUILD)/cov dv/coverage/exclusions doc/test_plan.rst \
	  $(filter-out $(addprefix unit-,$(ICARUS_UNITS)),$(SUITES))
	@$(call sum_results,$(SUMMARIES),$(words $(SUITES))) >/dev/null || \
	  { echo "coverage: the figures include failed tests"; exit 1; }
