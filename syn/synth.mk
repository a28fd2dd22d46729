# Synthesis and layout of mg_sweeper on ASAP7 with OpenROAD-flow-scripts

SYN_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

BUILD ?= build
FLOW_HOME ?= /opt/orfs/flow
STA ?= sta
OPENROAD ?= openroad

# NODE_AW override, empty for the full-size design
SYNTH_NODE_AW ?=

# The full-size node arrays tile into more than a thousand macros, so layout
# runs at the reduced node count unless told otherwise.
PNR_NODE_AW ?= 10

# A timing violation after buffering fails synth unless this is 0
SYNTH_TIMING_GATE ?= 1

ORFS_CONFIG = $(SYN_HOME)/config.mk
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ORFS_CONFIG)

SYNTH_DIR = $(abspath $(BUILD))/synth
SYNTH_VARIANT = $(if $(strip $(SYNTH_NODE_AW)),aw$(strip $(SYNTH_NODE_AW)),full)
SYNTH_RESULTS = $(SYNTH_DIR)/results/asap7/mg_sweeper/$(SYNTH_VARIANT)
SYNTH_REPORTS = $(SYNTH_DIR)/reports/asap7/mg_sweeper/$(SYNTH_VARIANT)

ORFS_SYNTH = $(ORFS) WORK_HOME=$(SYNTH_DIR) FLOW_VARIANT=$(SYNTH_VARIANT) MG_NODE_AW=$(SYNTH_NODE_AW)

PNR_DIR = $(abspath $(BUILD))/pnr
PNR_VARIANT = $(if $(strip $(PNR_NODE_AW)),aw$(strip $(PNR_NODE_AW)),full)
PNR_RESULTS = $(PNR_DIR)/results/asap7/mg_sweeper/$(PNR_VARIANT)
PNR_REPORTS = $(PNR_DIR)/reports/asap7/mg_sweeper/$(PNR_VARIANT)
PNR_LOGS = $(PNR_DIR)/logs/asap7/mg_sweeper/$(PNR_VARIANT)

# pnr-report writes its logs here, so it can read another tree's run
PNR_REPORT_DIR = $(abspath $(BUILD))/pnr-report/$(PNR_VARIANT)

ORFS_PNR = $(ORFS) WORK_HOME=$(PNR_DIR) FLOW_VARIANT=$(PNR_VARIANT) MG_NODE_AW=$(PNR_NODE_AW)

SYNTH_LIBS = $$($(ORFS_SYNTH) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
SYNTH_DONT_USE = $$($(ORFS_SYNTH) print-DONT_USE_CELLS | sed -n 's/^DONT_USE_CELLS: //p')

.PHONY: synth synth-netlist synth-sta synth-buffered pnr pnr-report

synth: synth-sta synth-buffered

# Yosys through the flow's own synth step
synth-netlist:
	@mkdir -p $(SYNTH_DIR)
	cd $(SYNTH_DIR) && TMPDIR=/tmp TERM=$${TERM:-xterm} $(ORFS_SYNTH) synth

# The raw netlist is only reported, because its unbuffered nets cannot meet
# timing whatever the RTL does. The buffered view decides pass or fail.
synth-sta: synth-netlist
	MG_LIB_FILES="$(SYNTH_LIBS)" MG_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v \
	  MG_SDC=$(SYN_HOME)/constraints.sdc MG_REPORTS=$(SYNTH_REPORTS)/sta MG_TIMING_GATE=0 \
	  $(STA) -no_splash -exit $(SYN_HOME)/sta.tcl

synth-buffered: synth-netlist
	@mkdir -p $(SYNTH_REPORTS)/buffered
	MG_LIB_FILES="$(SYNTH_LIBS)" MG_DONT_USE="$(SYNTH_DONT_USE)" MG_ODB=$(SYNTH_RESULTS)/1_synth.odb \
	  MG_SDC=$(SYN_HOME)/constraints.sdc MG_REPORTS=$(SYNTH_REPORTS)/buffered \
	  MG_TIMING_GATE=$(SYNTH_TIMING_GATE) \
	  $(OPENROAD) -no_splash -exit $(SYN_HOME)/buffered.tcl > $(SYNTH_REPORTS)/buffered/openroad.log 2>&1; \
	  status=$$?; tail -n 20 $(SYNTH_REPORTS)/buffered/openroad.log; exit $$status

# complete flow to GDS, not part of CI
pnr:
	@mkdir -p $(PNR_DIR)
	cd $(PNR_DIR) && TMPDIR=/tmp TERM=$${TERM:-xterm} $(ORFS_PNR) finish
	$(MAKE) --no-print-directory pnr-report

# Routing, router DRC and timing at each corner of the finished layout. Each
# corner gets an openroad run of its own, because one run with both corners
# drops the arcs that the BC libraries do not share with the WC ones.
pnr-report:
	@mkdir -p $(PNR_REPORT_DIR)
	@status=0; \
	corners=$$($(ORFS_PNR) print-CORNERS | sed -n 's/^CORNERS: //p'); \
	[ -n "$$corners" ] || { echo "pnr: FAIL no CORNERS in $(ORFS_CONFIG)"; exit 1; }; \
	for step in route $$corners; do \
	  log=$(PNR_REPORT_DIR)/$$step.log; \
	  if [ $$step = route ]; then corner= libs=; else \
	    corner=$$step; \
	    libs=$$($(ORFS_PNR) print-$${step}_LIB_FILES | sed -n "s/^$${step}_LIB_FILES: //p"); \
	  fi; \
	  MG_RESULTS=$(PNR_RESULTS) MG_REPORTS=$(PNR_REPORTS) MG_LOGS=$(PNR_LOGS) \
	    MG_SDC=$(SYN_HOME)/constraints.sdc MG_CORNER=$$corner MG_LIB_FILES="$$libs" \
	    $(OPENROAD) -no_splash -exit $(SYN_HOME)/pnr_report.tcl >$$log 2>&1 || status=1; \
	  grep '^pnr:' $$log || { tail -n 20 $$log; status=1; }; \
	done; \
	exit $$status
