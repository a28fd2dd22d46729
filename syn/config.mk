# OpenROAD-flow-scripts design configuration for mg_sweeper on ASAP7

MG_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NAME = mg_sweeper
export DESIGN_NICKNAME ?= mg_sweeper

# sources
export VERILOG_FILES = $(addprefix $(MG_ROOT)/,$(shell cat $(MG_ROOT)/rtl/mg_syn.f))
export VERILOG_INCLUDE_DIRS = $(MG_ROOT)/rtl/include
export SDC_FILE = $(MG_ROOT)/syn/constraints.sdc

# Reduced node arrays, for example MG_NODE_AW=10 for layout trials
ifneq ($(strip $(MG_NODE_AW)),)
export VERILOG_TOP_PARAMS = NODE_AW $(MG_NODE_AW)
endif

# synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096

# The platform's adder map instantiates HAxp5 cells, which the don't-use
# list keeps out everywhere else, so we leave adders to ABC.
export ADDER_MAP_FILE :=

# register file macros
MG_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach m,$(MG_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MG_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan and placement
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55
export MACRO_PLACE_HALO = 2 2

# The floorplan step only removes the synthesis buffers and does not repair
# timing. Its internal reset is still one unbuffered net to every flop there,
# and the tens of nanoseconds of recovery slack on it kept repair_timing busy
# on a path that placement buffers anyway. Timing is repaired after placement,
# after clock tree synthesis and after global routing.
export REMOVE_ABC_BUFFERS = 1

# Detailed placement may move a cell far enough to leave the short rows
# between macros, where the first layout attempt found no legal site.
export DETAIL_PLACEMENT_ARGS ?= -max_displacement {1000 200}
