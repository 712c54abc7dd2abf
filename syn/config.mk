# bt_l2 at full size (1,024 sets per bank) on ASAP7, synthesis only.
# SYNTH_DIR is the run folder that make synth fills with the sources and this file list.
# SYNTH_TOP picks another top, such as bt_axi_read, for a quick run.
SYNTH_TOP ?= bt_l2
export DESIGN_NAME = $(SYNTH_TOP)
export DESIGN_NICKNAME = $(SYNTH_TOP)
export PLATFORM = asap7

export VERILOG_FILES = $(shell cat $(SYNTH_DIR)/files.txt)
export SDC_FILE = $(SYNTH_DIR)/constraints.sdc
ifeq ($(SYNTH_TOP),bt_l2)
# SYNTH_SETS gives a reduced size for netlist simulation.
SYNTH_SETS ?= 1024
export VERILOG_TOP_PARAMS = SETS_PER_BANK $(SYNTH_SETS)
# The four banks share one mapped body, see share_bank.tcl. SYNTH_SHARE_BANK=0 maps each bank
# on its own, which needs about four times the memory.
SYNTH_SHARE_BANK ?= 1
ifeq ($(SYNTH_SHARE_BANK),1)
export SYNTH_CANONICALIZE_TCL = $(SYNTH_DIR)/share_bank.tcl
endif
else
# A unit top keeps its interface ports, which become flat ports named after the interface
# member. SYNTH_PARAMS sets its parameters as name and value pairs ("DEPTH 1024 WIDTH 576").
SYNTH_PARAMS ?=
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports
export VERILOG_TOP_PARAMS = $(SYNTH_PARAMS)
endif

# FRONTEND
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc -nofsm
export ADDER_MAP_FILE =
# The three per-bank arrays that doc/architecture.rst keeps in flip-flops (input queues, egress
# streams, replay requests) are inferred as memories of up to 9,328 bits before they are mapped
# to flip-flops, so the check allows that size.
export SYNTH_MEMORY_MAX_BITS = 9328

# MACROS
MACROS = fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 fakeram_256x128 \
  fakeram_256x64 fakeram_32x46 fakeram_512x8 fakeram_64x20 fakeram_64x22 fakeregfile_32x46 \
  fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# CORNERS
# The fakeram Liberty files have one corner, so both corners read the same macro views.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ABC_CLOCK_PERIOD_IN_PS = 2083
export NUM_CORES = 2

# HIERARCHY
# Modules above SYNTH_MINIMUM_KEEP_SIZE (NAND2 equivalents) stay as hierarchy, so a module that is
# instantiated many times with the same parameters is mapped once.
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 2000
