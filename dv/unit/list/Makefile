# List engine unit test at full and small size, with and without the bound
# checkers, and the initialization test, built out of tree

HERE := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT := $(abspath $(HERE)/../../..)
BUILD ?= $(ROOT)/build/unit/list
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

RTL_DIRS := -y $(ROOT)/rtl -y $(ROOT)/rtl/ram/sim
RTL_DEPS := $(wildcard $(ROOT)/rtl/*.v) $(ROOT)/rtl/ram/sim/mg_ram_1r1w.v $(wildcard $(ROOT)/rtl/include/*.vh)
TOP := $(HERE)/tb_list_top.sv
HARNESS := $(HERE)/tb_list.cpp $(HERE)/list_model.cpp
HEADERS := $(HERE)/list_model.h

FULL := NODE_AW=16 L0_BITS=8 L1_BITS=6 L2_BITS=6 L3_BITS=6 POOL_BITS=6
SMALL := NODE_AW=4 L0_BITS=2 L1_BITS=2 L2_BITS=2 L3_BITS=2 POOL_BITS=3

VFLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique -Wno-fatal \
	-O2 -j $(JOBS) -I$(ROOT)/rtl/include $(RTL_DIRS) --top-module tb_list_top \
	-CFLAGS "-O2 -std=c++17 -I$(HERE)"

.PHONY: all run full small checked init clean

all: run

define build
$(BUILD)/$(1)/Vtb_list_top: $(TOP) $(HARNESS) $(HEADERS) $(RTL_DEPS)
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/$(1) $(foreach p,$(2),-G$(p)) \
	  -CFLAGS "$(foreach p,$(2),-DTB_$(p))" $(TOP) $(HARNESS) >$(BUILD)/$(1)/build.log 2>&1 || \
	  (tail -n 30 $(BUILD)/$(1)/build.log; exit 1)
endef

$(eval $(call build,full,$(FULL)))
$(eval $(call build,small,$(SMALL)))

# Small size again with the list and audit checkers bound. The tests that
# write the RAM behind the pipeline's back are left out of this run, because
# the checkers' shadow copies cannot see those writes.
CHECKERS := $(ROOT)/dv/checkers/mg_list_checker.sv $(ROOT)/dv/checkers/mg_audit_checker.sv

$(BUILD)/checked/Vtb_list_top: $(TOP) $(HARNESS) $(HEADERS) $(RTL_DEPS) $(CHECKERS)
	@mkdir -p $(BUILD)/checked
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/checked $(foreach p,$(SMALL),-G$(p)) \
	  -CFLAGS "$(foreach p,$(SMALL),-DTB_$(p)) -DTB_CHECKERS" $(TOP) $(CHECKERS) $(HARNESS) \
	  >$(BUILD)/checked/build.log 2>&1 || (tail -n 30 $(BUILD)/checked/build.log; exit 1)

# Whole block at the small size, for INIT_DONE against the time tracker
INIT_TOP := $(HERE)/tb_init_top.sv
INIT_FLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique -Wno-fatal \
	-O2 -j $(JOBS) -I$(ROOT)/rtl/include $(RTL_DIRS) --top-module tb_init_top -CFLAGS "-O2 -std=c++17"

$(BUILD)/init/Vtb_init_top: $(INIT_TOP) $(HERE)/tb_init.cpp $(RTL_DEPS)
	@mkdir -p $(BUILD)/init
	$(VERILATOR) $(INIT_FLAGS) --Mdir $(BUILD)/init $(foreach p,$(SMALL) SESS_BITS=1 DATE_BITS=2 WIN_BITS=2,-G$(p)) \
	  $(INIT_TOP) $(HERE)/tb_init.cpp >$(BUILD)/init/build.log 2>&1 || \
	  (tail -n 30 $(BUILD)/init/build.log; exit 1)

full: $(BUILD)/full/Vtb_list_top
	$(BUILD)/full/Vtb_list_top +verilator+rand+reset+2

small: $(BUILD)/small/Vtb_list_top
	$(BUILD)/small/Vtb_list_top +verilator+rand+reset+2

checked: $(BUILD)/checked/Vtb_list_top
	$(BUILD)/checked/Vtb_list_top +verilator+rand+reset+2

init: $(BUILD)/init/Vtb_init_top
	$(BUILD)/init/Vtb_init_top +verilator+rand+reset+2

# A size that dies before its own tally counts as one failed test.
run: $(BUILD)/small/Vtb_list_top $(BUILD)/full/Vtb_list_top $(BUILD)/checked/Vtb_list_top $(BUILD)/init/Vtb_init_top
	@status=0; passed=0; failed=0; \
	for size in small full checked init; do \
	  bin=$(BUILD)/$$size/Vtb_list_top; [ $$size = init ] && bin=$(BUILD)/init/Vtb_init_top; \
	  $$bin +verilator+rand+reset+2 >$(BUILD)/$$size/run.log 2>&1 || status=1; \
	  cat $(BUILD)/$$size/run.log; \
	  tally=$$(sed -n 's/^\([0-9][0-9]*\) passed, \([0-9][0-9]*\) failed$$/\1 \2/p' $(BUILD)/$$size/run.log | tail -n 1); \
	  if [ -n "$$tally" ]; then \
	    set -- $$tally; passed=$$((passed + $$1)); failed=$$((failed + $$2)); \
	  else \
	    failed=$$((failed + 1)); status=1; \
	  fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$status -eq 0 ] && [ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD)/full $(BUILD)/small $(BUILD)/checked $(BUILD)/init
