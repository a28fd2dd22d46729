# Synthesis and layout of mg_sweeper on ASAP7 with OpenROAD-flow-scripts

SYN_HOME := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

BUILD ?= build
FLOW_HOME ?= /opt/orfs/flow
STA ?= sta
OPENROAD ?= openroad
YOSYS ?= yosys

# NODE_AW override, empty for the full-size design
SYNTH_NODE_AW ?=

# Layout unit, or all of them, at most PNR_JOBS at once
PNR_UNIT ?=
PNR_JOBS ?= 2

# A timing violation after buffering fails synth unless this is 0
SYNTH_TIMING_GATE ?= 1

ORFS_CONFIG = $(SYN_HOME)/config.mk
ORFS = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(ORFS_CONFIG)

SYNTH_DIR = $(abspath $(BUILD))/synth
SYNTH_VARIANT = $(if $(strip $(SYNTH_NODE_AW)),aw$(strip $(SYNTH_NODE_AW)),full)
SYNTH_RESULTS = $(SYNTH_DIR)/results/asap7/mg_sweeper/$(SYNTH_VARIANT)
SYNTH_REPORTS = $(SYNTH_DIR)/reports/asap7/mg_sweeper/$(SYNTH_VARIANT)

ORFS_SYNTH = $(ORFS) WORK_HOME=$(SYNTH_DIR) FLOW_VARIANT=$(SYNTH_VARIANT) MG_NODE_AW=$(SYNTH_NODE_AW) PNR_UNIT=

PNR_DIR = $(abspath $(BUILD))/pnr
ORFS_PNR = $(ORFS) WORK_HOME=$(PNR_DIR)
PNR_UNITS = $$($(ORFS_PNR) PNR_UNIT= print-MG_UNITS | sed -n 's/^MG_UNITS: //p')
PNR_REPORT_DIR = $(abspath $(BUILD))/pnr-report
UNIT_PORTS = python3 $(SYN_HOME)/unit_ports.py --build $(abspath $(BUILD))/pnr-ports \
  --units "$(PNR_UNITS)" --yosys $(YOSYS)

# The whole block at NODE_AW=10, placed or with its clock tree (cts)
PNR_BLOCK_DIR ?= $(abspath $(BUILD))/pnr-block
PNR_BLOCK_STEP ?= place
PNR_BLOCK_CORES ?= 6
PNR_BLOCK_REPORT_DIR = $(abspath $(BUILD))/pnr-block-report
ORFS_BLOCK = $(ORFS) WORK_HOME=$(PNR_BLOCK_DIR) PNR_UNIT= MG_NODE_AW=10 FLOW_VARIANT=block_aw10
block_var = $$($(ORFS_BLOCK) print-$(1) | sed -n 's/^$(1): //p')

SYNTH_LIBS = $$($(ORFS_SYNTH) print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
SYNTH_DONT_USE = $$($(ORFS_SYNTH) print-DONT_USE_CELLS | sed -n 's/^DONT_USE_CELLS: //p')

.PHONY: synth synth-netlist synth-sta synth-buffered pnr pnr-ports pnr-ports-check pnr-report pnr-clean \
  pnr-block pnr-block-report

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

# Unit layout to GDS, not part of CI
pnr:
	@case "$(PNR_UNIT)" in \
	  "") echo "pnr: set PNR_UNIT to one of $(PNR_UNITS) or to all"; exit 1;; \
	  all) units="$(PNR_UNITS)";; \
	  *) units="$(PNR_UNIT)";; \
	esac; \
	$(MAKE) --no-print-directory pnr-ports-check || exit 1; \
	status=0; \
	rm -rf $(PNR_DIR)/failed-$(PNR_UNIT) && mkdir -p $(PNR_DIR)/failed-$(PNR_UNIT); \
	$(MAKE) --no-print-directory -j $(PNR_JOBS) PNR_PORTS_CHECKED=1 $$(printf 'pnr-queue-%s ' $$units) || status=1; \
	failed=$$(ls $(PNR_DIR)/failed-$(PNR_UNIT)); \
	[ -z "$$failed" ] || { echo "pnr: FAIL the flow of" $$failed; status=1; }; \
	$(MAKE) --no-print-directory pnr-report PNR_UNIT=$(PNR_UNIT) || status=1; \
	exit $$status

# A unit that fails is only noted, so the other units go on.
pnr-queue-%:
	@$(MAKE) --no-print-directory pnr-unit-$* || touch $(PNR_DIR)/failed-$(PNR_UNIT)/$*

# The front end and the emitter are each expected to need about 12 GB to
# route, so the emitter waits for the front end instead of running beside it.
ifeq ($(PNR_UNIT),all)
pnr-queue-emitter: pnr-queue-frontend
endif

# The flop port lists of the SDC are checked against the RTL first, once for
# every make pnr. The tree is recorded before the flow starts. A run left by
# another tree is removed first, because the flow would keep the steps it has
# made. The flow itself runs serially and stops at its first error, whatever
# the flags of this make, because some of its SDC files are written as a side
# effect of another step and a parallel make looks for them too early.
pnr-unit-%:
	@[ -n "$(PNR_PORTS_CHECKED)" ] || $(MAKE) --no-print-directory pnr-ports-check || exit 1; \
	logs=$$($(ORFS_PNR) PNR_UNIT=$* print-LOG_DIR | sed -n 's/^LOG_DIR: //p'); \
	[ -n "$$logs" ] || { echo "pnr: $* has no LOG_DIR"; exit 1; }; \
	tree=$$(git -C $(SYN_HOME) rev-parse --short HEAD)$$([ -z "$$(git -C $(SYN_HOME) status --porcelain)" ] || echo -dirty); \
	if [ -f $$logs/tree.txt ] && [ "$$(cat $$logs/tree.txt)" != "$$tree" ]; then \
	  echo "pnr: $* was started on $$(cat $$logs/tree.txt), so it starts again on $$tree"; \
	  $(MAKE) --no-print-directory pnr-clean PNR_UNIT=$* || exit 1; \
	fi; \
	mkdir -p $$logs; \
	echo $$tree > $$logs/tree.txt; \
	echo "pnr: $* started on $$tree, log in $$logs/flow.log"; \
	cd $(PNR_DIR) && TMPDIR=/tmp TERM=$${TERM:-xterm} /usr/bin/time -v -o $$logs/time.txt \
	  $(ORFS_PNR) -j1 -S PNR_UNIT=$* finish > $$logs/flow.log 2>&1; \
	status=$$?; \
	peak=$$(sed -n 's/.*Maximum resident set size (kbytes): //p' $$logs/time.txt); \
	wall=$$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' $$logs/time.txt); \
	if [ $$status -ne 0 ]; then tail -n 20 $$logs/flow.log; grep -m 10 -E '^make.*\*\*\*|ERROR' $$logs/flow.log; fi; \
	echo "pnr: $* $$([ $$status -eq 0 ] && echo finished || echo FAILED) after $$wall, peak $$((peak / 1024)) MB"; \
	exit $$status

# The flop port lists of the SDC, read off the whole block, and their check
pnr-ports:
	@$(UNIT_PORTS)

pnr-ports-check:
	@$(UNIT_PORTS) --check $(SYN_HOME)/constraints.sdc

pnr-clean:
	@[ -n "$(PNR_UNIT)" ] && [ "$(PNR_UNIT)" != all ] || { echo "pnr-clean: set PNR_UNIT to one unit"; exit 1; }
	@for dir in LOG_DIR RESULTS_DIR REPORTS_DIR OBJECTS_DIR; do \
	  path=$$($(ORFS_PNR) PNR_UNIT=$(PNR_UNIT) print-$$dir | sed -n "s/^$$dir: //p"); \
	  [ -n "$$path" ] && rm -rf $$path; \
	done

# One table of every unit asked for. Each corner gets an openroad run of its
# own, because one run with both corners drops the arcs that the BC libraries
# do not share with the WC ones.
pnr-report:
	@mkdir -p $(PNR_REPORT_DIR)
	@MG_UNITS="$(if $(filter-out all,$(PNR_UNIT)),$(PNR_UNIT),$(PNR_UNITS))" \
	  MG_ORFS="$(ORFS_PNR)" MG_REPORT_DIR=$(PNR_REPORT_DIR) MG_OPENROAD=$(OPENROAD) \
	  tclsh $(SYN_HOME)/pnr_report.tcl

# The tree is recorded as for a unit, but a run left by another tree is not
# removed, because the block takes about an hour to place. Removing
# PNR_BLOCK_DIR starts it again.
pnr-block:
	@logs=$(call block_var,LOG_DIR); \
	[ -n "$$logs" ] || { echo "pnr-block: FAIL the flow has no LOG_DIR"; exit 1; }; \
	tree=$$(git -C $(SYN_HOME) rev-parse --short HEAD)$$([ -z "$$(git -C $(SYN_HOME) status --porcelain)" ] || echo -dirty); \
	if [ -f $$logs/tree.txt ] && [ "$$(cat $$logs/tree.txt)" != "$$tree" ]; then \
	  echo "pnr-block: FAIL $(PNR_BLOCK_DIR) was started on $$(cat $$logs/tree.txt), not $$tree"; exit 1; \
	fi; \
	mkdir -p $$logs; \
	echo $$tree > $$logs/tree.txt; \
	log=$(PNR_BLOCK_DIR)/flow_$(PNR_BLOCK_STEP).log; \
	echo "pnr-block: $(PNR_BLOCK_STEP) started on $$tree, log in $$log"; \
	cd $(PNR_BLOCK_DIR) && TMPDIR=/tmp TERM=$${TERM:-xterm} /usr/bin/time -v -o time_$(PNR_BLOCK_STEP).txt \
	  $(ORFS_BLOCK) NUM_CORES=$(PNR_BLOCK_CORES) -j1 -S $(PNR_BLOCK_STEP) > $$log 2>&1; \
	status=$$?; \
	peak=$$(sed -n 's/.*Maximum resident set size (kbytes): //p' time_$(PNR_BLOCK_STEP).txt); \
	wall=$$(sed -n 's/.*Elapsed (wall clock) time (h:mm:ss or m:ss): //p' time_$(PNR_BLOCK_STEP).txt); \
	if [ $$status -ne 0 ]; then tail -n 20 $$log; grep -m 10 -E '^make.*\*\*\*|ERROR' $$log; fi; \
	echo "pnr-block: $(PNR_BLOCK_STEP) $$([ $$status -eq 0 ] && echo finished || echo FAILED) after $$wall, peak $$((peak / 1024)) MB"; \
	[ $$status -eq 0 ] && $(MAKE) --no-print-directory -C $(CURDIR) pnr-block-report

pnr-block-report:
	@MG_RESULTS=$(call block_var,RESULTS_DIR) MG_LOGS=$(call block_var,LOG_DIR) \
	  MG_WC_LIB_FILES="$(call block_var,WC_LIB_FILES)" MG_BC_LIB_FILES="$(call block_var,BC_LIB_FILES)" \
	  MG_SET_RC=$(call block_var,SET_RC_TCL) MG_STEP=$(PNR_BLOCK_STEP) \
	  MG_REPORT_DIR=$(PNR_BLOCK_REPORT_DIR) MG_OPENROAD=$(OPENROAD) tclsh $(SYN_HOME)/block_report.tcl
