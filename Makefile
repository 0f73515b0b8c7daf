# Garlic-TM build, lint and test targets.
BUILD     ?= build
JOBS      ?= $(shell nproc)
VERILATOR ?= verilator
RTL_F     := rtl/gtm.f
RTL_SRCS  := $(shell cat $(RTL_F))
SIM_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique -O2 -CFLAGS -O2
UNITS     := cell adm spill

.PHONY: all lint elab test test-unit test-top clean $(addprefix unit-,$(UNITS))

all: lint elab test

# LINT
lint:
	$(VERILATOR) --lint-only -Wall -Wno-MULTITOP -f $(RTL_F) --top-module gtm_top rtl/lint_waivers.vlt
	slang --top gtm_top -f $(RTL_F) --quiet

# ELABORATION CHECKS
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys
	python3 scripts/check_elab.py $(BUILD)/elab/yosys.log

# SIMULATION
$(BUILD)/unit-%/Vtb: $(RTL_SRCS) $(wildcard dv/unit/%/*) $(wildcard dv/bfm/*)
	mkdir -p $(BUILD)/unit-$*
	$(VERILATOR) $(SIM_FLAGS) -f dv/unit/$*/tb.f --top-module tb_$* \
	  --Mdir $(BUILD)/unit-$*/obj -o ../Vtb

unit-%: $(BUILD)/unit-%/Vtb
	scripts/run_tests.sh $< dv/unit/$*/tests.txt $(BUILD)/unit-$*/logs

$(BUILD)/top/Vtb: $(RTL_SRCS) $(wildcard dv/tb/*) $(wildcard dv/bfm/*) $(wildcard dv/model/*)
	mkdir -p $(BUILD)/top
	$(VERILATOR) $(SIM_FLAGS) -f dv/tb/tb.f --top-module tb_top \
	  --Mdir $(BUILD)/top/obj -o ../Vtb

test-top: $(BUILD)/top/Vtb
	scripts/run_tests.sh $< dv/tests/top_tests.txt $(BUILD)/top/logs

test-unit: $(addprefix unit-,$(UNITS))

test: test-unit test-top

clean:
	rm -rf $(BUILD)

# MODEL CHECKING (outside CI)
.PHONY: model
model:
	$(MAKE) -C dv/murphi BUILD=$(abspath $(BUILD))/murphi
