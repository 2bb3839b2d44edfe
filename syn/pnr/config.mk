# ORFS configuration of the reduced layout build: four butterflies, N up to
# 2^12 and two q primes, taken through routing. Everything else follows the
# synthesis configuration one level up.

include $(dir $(lastword $(MAKEFILE_LIST)))../config.mk

export DESIGN_NICKNAME = $(or $(SM_NICKNAME),sm_top_pnr)

# A unit or smaller block gets the parameters of its instance in the reduced
# sm_top, which run_pnr.sh reads with syn/pnr/params.py.
SM_REDUCED_PARAMS = BUTTERFLIES 4 LOGN_MAX 12 L_MAX 2
export VERILOG_TOP_PARAMS = $(or $(SM_TOP_PARAMS),$(SM_REDUCED_PARAMS))

# The 32 bank macros (33 x 84 um each) and the four constant RAM macros take
# about 100,000 um2, so the die is sized by utilization over cells and macros.
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55

# The macro placer keeps 10 um around each macro, because a laid-out block
# has pins on every side and needs the room for the wires into them.
export MACRO_PLACE_HALO = 10 10

# Hold repair after clock tree synthesis and global routing aims 30 ps above
# zero. The clock wires to the register-file macros of sm_cmd_tables are long,
# and without the margin the routed block missed hold at BC by 18.7 ps on a
# macro read address.
export HOLD_SLACK_MARGIN ?= 30

# per-corner slack, cell count and unrouted nets for syn/pnr/check.py
export POST_FINAL_REPORT_TCL = $(SM_ROOT)/syn/pnr/signoff.tcl

# A block laid out to be placed as a macro in its unit keeps M7 free for the
# unit's power straps (run_pnr.sh -m). A unit has those straps.
ifeq ($(SM_MACRO),1)
export MAX_ROUTING_LAYER = M6
else
export PDN_TCL = $(SM_ROOT)/syn/pnr/pdn_parent.tcl
endif

# A layout under another cell name (run_pnr.sh -n) synthesizes a wrapper of
# that name, and syn/pnr/canonicalize.tcl puts the module in its place.
ifneq ($(or $(SM_CELL),$(SM_TOP)),$(SM_TOP))
export DESIGN_NAME = $(SM_CELL)
export SYNTH_CANONICALIZE_TCL = $(SM_ROOT)/syn/pnr/canonicalize.tcl
endif

# Laid-out blocks placed as macros (run_pnr.sh -b). Synthesis sees them as
# black boxes, and the layout reads their abstracts and their models at each
# corner.
ifneq ($(strip $(SM_HARD_CELLS)),)
export SYNTH_CANONICALIZE_TCL = $(SM_ROOT)/syn/pnr/canonicalize.tcl
export ADDITIONAL_LEFS += $(SM_HARD_LEFS)
export WC_LIB_FILES += $(SM_HARD_WC_LIBS)
export BC_LIB_FILES += $(SM_HARD_BC_LIBS)
export ADDITIONAL_GDS += $(SM_HARD_GDS)
# sm_top places the units themselves, whose power pins are on M7
ifeq ($(SM_TOP),sm_top)
export PDN_TCL = $(SM_ROOT)/syn/pnr/pdn_top.tcl
endif
endif
