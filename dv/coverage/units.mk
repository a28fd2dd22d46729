# Unit benches of the coverage run, built and run under one job limit

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../..)
COV ?= $(ROOT)/build/coverage
WRAPPER := $(ROOT)/dv/coverage/bin/verilator
BUILD_INPUTS := $(ROOT)/dv/coverage/bin $(ROOT)/dv/coverage/coverage.vlt $(wildcard $(ROOT)/dv/coverage/mg_cov_dump.*)

# Longest first. The list bench builds the whole block twice and runs its
# own random sequences at full size, so it goes first.
ORDER := list storage tick session emitter convert regs
FOUND := $(notdir $(patsubst %/Makefile,%,$(wildcard $(ROOT)/dv/unit/*/Makefile)))
UNITS ?= $(filter $(FOUND),$(ORDER)) $(filter-out $(ORDER),$(FOUND))

.PHONY: all $(UNITS)

all: $(UNITS)

# Each bench builds its configurations side by side, one compile job each,
# because the sub-make takes its share of the job slots given to this make.
# The bench makefiles do not see the coverage build files, so a change there
# starts the bench's build afresh.
$(UNITS):
	@if [ ! -e $(COV)/unit/$@/built ] || [ -n "$$(find $(BUILD_INPUTS) -newer $(COV)/unit/$@/built)" ]; then \
	  rm -rf $(COV)/unit/$@; \
	fi
	@rm -rf $(COV)/data/unit-$@ && mkdir -p $(COV)/data/unit-$@ $(COV)/unit/$@ && touch $(COV)/unit/$@/built
	@echo "coverage: unit $@"
	@if MG_COV_DIR=$(COV)/data/unit-$@ MG_COV_JOBS=1 $(MAKE) -C $(ROOT)/dv/unit/$@ \
	  BUILD=$(COV)/unit/$@ VERILATOR=$(WRAPPER) JOBS=1 run >$(COV)/unit-$@.log 2>&1; then \
	  echo "PASS unit $@"; \
	else \
	  echo "FAIL unit $@ (log $(COV)/unit-$@.log)"; \
	  exit 1; \
	fi
