# OpenROAD-flow-scripts design configuration for mg_sweeper on ASAP7

MG_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export PLATFORM = asap7
export DESIGN_NICKNAME ?= mg_sweeper

# sources
export VERILOG_FILES = $(addprefix $(MG_ROOT)/,$(shell cat $(MG_ROOT)/rtl/mg_syn.f))
export VERILOG_INCLUDE_DIRS = $(MG_ROOT)/rtl/include
export SDC_FILE = $(MG_ROOT)/syn/constraints.sdc

# layout units
# PNR_UNIT names one top-level instance of mg_sweeper, which is then laid out
# on its own with the parameters mg_sweeper passes it at full size. Without
# PNR_UNIT the design is the whole block.
MG_UNITS = frontend emitter tick_engine session regs slot_table list_engine node_store audit
MG_FULL_PARAMS = NODE_AW 16 L0_BITS 8 L1_BITS 6 L2_BITS 6 L3_BITS 6 POOL_BITS 6 SESS_BITS 3 DATE_BITS 5 WIN_BITS 5

# Reductions, where a later value wins as in a Tcl dict
# The full-size node arrays tile into 1,024 macros, so the node store is laid
# out at NODE_AW=10 with 12 of them. The front end is mostly fixed-width logic,
# and two sessions and four dates are the least tried that take it below
# 40,000 cells.
MG_REDUCED_node_store = NODE_AW 10
MG_REDUCED_frontend = SESS_BITS 1 DATE_BITS 2

# Threads per unit. With two units at once, the front end and then the
# emitter run beside the others in turn and leave one of eight cores free.
MG_CORES_frontend = 4
MG_CORES_emitter = 4
MG_CORES_tick_engine = 3
MG_CORES_session = 3
MG_CORES_regs = 3
MG_CORES_slot_table = 3
MG_CORES_list_engine = 3
MG_CORES_node_store = 3
MG_CORES_audit = 3

PNR_UNIT ?=
ifneq ($(strip $(PNR_UNIT)),)
ifeq ($(filter $(PNR_UNIT),$(MG_UNITS)),)
$(error PNR_UNIT=$(PNR_UNIT) is none of $(MG_UNITS))
endif
export DESIGN_NAME = mg_$(PNR_UNIT)
export VERILOG_TOP_PARAMS = $(MG_FULL_PARAMS) $(MG_REDUCED_$(PNR_UNIT))
export FLOW_VARIANT = $(PNR_UNIT)$(subst $(MG_SPACE),,$(foreach w,$(MG_REDUCED_$(PNR_UNIT)),_$(w)))
export NUM_CORES = $(MG_CORES_$(PNR_UNIT))
else
export DESIGN_NAME = mg_sweeper
# Reduced node arrays, for example MG_NODE_AW=10 for the netlist checks
ifneq ($(strip $(MG_NODE_AW)),)
export VERILOG_TOP_PARAMS = NODE_AW $(MG_NODE_AW)
endif
endif
MG_SPACE := $(subst ,, )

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
# The node store's twelve macros leave rows too short for the clock tree's
# buffers at 40 %, where clock tree synthesis could not place two of them, so
# it gets a lower utilization and a wider halo.
MG_UTIL_node_store = 20
MG_HALO_node_store = 5 5
ifneq ($(strip $(MG_UTIL_$(PNR_UNIT))),)
export CORE_UTILIZATION = $(MG_UTIL_$(PNR_UNIT))
endif
ifneq ($(strip $(MG_HALO_$(PNR_UNIT))),)
export MACRO_PLACE_HALO = $(MG_HALO_$(PNR_UNIT))
else
export MACRO_PLACE_HALO = 2 2
endif
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.55

# The floorplan step only removes the synthesis buffers and skips its timing
# repair. The internal reset is still one unbuffered net there, and its tens of
# nanoseconds of recovery slack kept repair_timing busy on a net that placement
# buffers anyway. Timing is repaired after placement, clock tree synthesis and
# global routing.
export REMOVE_ABC_BUFFERS = 1

# Hold repair after clock tree synthesis and global routing may need more
# buffers than the flow allows by default, see syn/hold_repair.tcl.
export PRE_CTS_TCL = $(MG_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(MG_ROOT)/syn/hold_repair.tcl

# The slot table's write buffer meets the macros' 50 ps hold time straight
# from its flops, and routing left four of those paths at -0.9 ps after hold
# repair had closed them on global routes, so its repair keeps a margin (ps).
MG_HOLD_MARGIN_slot_table = 10
ifneq ($(strip $(MG_HOLD_MARGIN_$(PNR_UNIT))),)
export HOLD_SLACK_MARGIN = $(MG_HOLD_MARGIN_$(PNR_UNIT))
endif

# The front end's te_cur inputs meet hold through buffers that also lie on
# their setup paths to fe_op_list, and detailed routing took 19 ps from the
# slack that repair had left after global routing, so its repair keeps a
# setup margin (ps).
MG_SETUP_MARGIN_frontend = 30
ifneq ($(strip $(MG_SETUP_MARGIN_$(PNR_UNIT))),)
export SETUP_SLACK_MARGIN = $(MG_SETUP_MARGIN_$(PNR_UNIT))
endif

# Detailed placement may move a cell far enough to leave the short rows
# between macros, where the first layout attempt found no legal site.
export DETAIL_PLACEMENT_ARGS ?= -max_displacement {1000 200}
