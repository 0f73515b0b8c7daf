GTM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM        = asap7
export DESIGN_NAME    ?= gtm_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# SOURCES
# GTM_ASAP7 selects the macro tiling in the RAM wrappers and the ICG cell in
# the clock-gate wrapper.
export VERILOG_FILES   = $(addprefix $(GTM_ROOT)/,$(shell cat $(GTM_ROOT)/rtl/gtm.f))
export VERILOG_DEFINES = -D GTM_ASAP7
export SDC_FILE        = $(GTM_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =
# The transmit FIFOs (16 x 524) and pool write queues (8 x 543) are flop
# arrays read combinationally, so they cannot be macros. The limit is raised
# to the largest of them and every larger array still stops synthesis.
export SYNTH_MEMORY_MAX_BITS = 8384

# SRAM MACROS
GTM_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram_256x128 \
             fakeram_256x64 fakeram7_256x32 fakeram_512x8 fakeram7_64x28 \
             fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(GTM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(GTM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# CORNERS
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2
export PDN_TCL          = $(GTM_ROOT)/syn/pdn.tcl

# The segment manager has 1,900 cells beside eight macros 42 um tall. A core
# sized for 40% is 64 um high, too low for two rows of macros with halos, and
# one row is too wide, so the macro placer finds no tiling.
ifeq ($(DESIGN_NAME),gtm_spill_seg)
export CORE_UTILIZATION = 15
endif
# The units have thousands of pins (four 512-bit streams in gtm_pfc), more
# than one layer pair holds on a die sized for the cells alone.
export IO_PLACER_H = M4 M6
export IO_PLACER_V = M5 M7
export GDS_ALLOW_EMPTY  = fake.*

# CLOCK TREE
# Hold is repaired to 20 ps because the routed clock tree is slower than the
# placement estimate, and there is no repair after detailed routing.
export HOLD_SLACK_MARGIN = 20
