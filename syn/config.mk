# ORFS design configuration for Sulmona-FHE synthesis on ASAP7

SM_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7

# top, files and parameters, set by run_synth.sh and run_pnr.sh
export DESIGN_NAME = $(or $(SM_TOP),sm_top)
export DESIGN_NICKNAME = $(or $(SM_NICKNAME),sm_top)

export VERILOG_FILES = $(SM_VERILOG_FILES)
export VERILOG_INCLUDE_DIRS = $(or $(SM_INCLUDE_DIRS),$(SM_ROOT)/rtl)
export VERILOG_DEFINES = -D SM_ASAP7_MACROS
export VERILOG_TOP_PARAMS = $(SM_TOP_PARAMS)
export SDC_FILE = $(SM_ROOT)/syn/constraint.sdc
export SYNTH_BLACKBOXES = $(SM_BLACKBOXES)

# slang front end; hierarchy kept so that each unit can be reported and
# the flow stays within memory
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_HIERARCHICAL = 1
# The glue of a bottom-up run is flattened around its black-box units, because
# the flow cannot size a black box when it picks the modules to keep.
ifneq ($(SM_BLACKBOXES),)
export SYNTH_HIERARCHICAL = 0
endif
export ABC_AREA ?= 0
export ADDER_MAP_FILE :=

# Some arrays are flops by design: the sm_fifo queues (the largest is the
# 32-entry output FIFO of sm_bconv_wr, 16,864 bits), the bank input
# registers of each sm_spad_group (4 x 256 bits of write data) and the
# read-data registers of sm_spad, which Yosys collects as memories. We
# raise the limit to 32,768 bits for them. Every RAM goes through sm_ram_sp
# and its macros, and the smallest scratchpad bank has 65,536 bits, so a
# bank that fell back to flops would still stop synthesis here.
export SYNTH_MEMORY_MAX_BITS = 32768

# RAM macros behind sm_ram_sp and register files behind sm_ram_1r1w
SM_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 \
            fakeram7_256x32 fakeram7_2048x39 \
            fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(SM_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SM_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow corner for timing, fast corner for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export NUM_CORES ?= 4
