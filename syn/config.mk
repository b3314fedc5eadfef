# OpenROAD flow configuration, ASAP7
# DR_ROOT, DR_TOP and DR_FILE_LIST come from the repository Makefile.

export PLATFORM = asap7
export DESIGN_NAME = $(DR_TOP)
export DESIGN_NICKNAME = darter_$(DR_TOP)

# File lists may name other lists with -f, which are expanded in place
dr_files = $(foreach word,$(shell sed -e 's/^[[:space:]]*-f[[:space:]]\+/@/' -e '/^[[:space:]]*$$/d' $(DR_ROOT)/$(1)),$(if $(filter @%,$(word)),$(call dr_files,$(patsubst @%,%,$(word))),$(DR_ROOT)/$(word)))
# The flow reads this file again in steps that get no file list
export VERILOG_FILES = $(if $(DR_FILE_LIST),$(call dr_files,$(DR_FILE_LIST)))
export SDC_FILE = $(DR_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
# Modules above SYNTH_MINIMUM_KEEP_SIZE (NAND2 equivalents) keep their
# hierarchy, so abc maps each kept module once, however often it is
# instantiated. A flat dr_path run spent over 70 minutes in abc.
export SYNTH_HIERARCHICAL ?= 1
export SYNTH_MINIMUM_KEEP_SIZE ?= 1000

# The platform's adder map is left out on purpose, the flow's own adders are used
export ADDER_MAP_FILE =

# RAMs stay at 4,096 bits or less in flops through the wrappers, but Yosys
# also turns constant tables into ROMs (CFR prototypes of 2,048 x 16, NCO
# octants of 512 x 16) and the DUC carrier histories into an 8,832-bit array,
# all of which map to logic. The guard is raised to the largest of them.
export SYNTH_MEMORY_MAX_BITS = 32768

# Memory macros, black boxes in synthesis
DR_MACROS = fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 fakeram7_128x64 \
  fakeram7_64x256 fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(DR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(DR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Slow corner for synthesis, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# Hold is repaired on global-route parasitics, and the extracted ones after
# detailed routing left a few fast-corner paths short by up to 3 ps. The
# margin keeps those repaired with room to spare.
#
# dr_txout routed short of fast-corner hold by 20.2 ps with 20 ps of margin,
# dr_rx_agc by 12.2 ps, dr_dpd_branch by 5.6 ps and dr_cap by 0.5 ps, so these
# get a margin of 50 ps.
ifneq ($(filter $(DR_TOP),dr_txout dr_rx_agc dr_dpd_branch dr_cap),)
export HOLD_SLACK_MARGIN ?= 50
endif
export HOLD_SLACK_MARGIN ?= 20
export PRE_CTS_TCL = $(DR_ROOT)/syn/repair_hook.tcl
export PRE_GLOBAL_ROUTE_TCL = $(DR_ROOT)/syn/repair_hook.tcl
