# Storage unit test, with the behavioural RAM and with the ASAP7 RAM wrapper

HERE := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT := $(abspath $(HERE)/../../..)
BUILD ?= $(ROOT)/build/unit/storage
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

RTL_DEPS := $(wildcard $(ROOT)/rtl/*.v) $(wildcard $(ROOT)/rtl/include/*.vh) \
	$(wildcard $(ROOT)/rtl/ram/*/*.v) $(wildcard $(ROOT)/rtl/ram/asap7/models/*.v) \
	$(ROOT)/dv/checkers/mg_storage_checker.sv
TB_DEPS := $(HERE)/tb_storage.cpp $(HERE)/tb_storage_top.sv $(HERE)/tb_storage_size.sv

VFLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique -Wno-fatal \
	-j $(JOBS) --output-split 20000 --output-split-cfuncs 2000 --top-module tb_storage_top

.PHONY: all run sim asap7 clean

all: run

# The ASAP7 build has no behavioural arrays, so it skips error injection. Its
# macro models make a large C++ model, which we compile at -O1, because at -O2
# its build held up the top-level tests and the bench ran no faster.
define build
$(BUILD)/$(1)/tb_storage: $(HERE)/storage_$(1).f $(TB_DEPS) $(RTL_DEPS)
	@mkdir -p $(BUILD)/$(1)
	cd $(ROOT) && $(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/$(1) -o tb_storage \
	  -CFLAGS "$(2) -std=c++17 $(3)" -f $(HERE)/storage_$(1).f $(HERE)/tb_storage.cpp \
	  >$(BUILD)/$(1)/build.log 2>&1 || (tail -n 30 $(BUILD)/$(1)/build.log; exit 1)
endef

$(eval $(call build,sim,-O2,))
$(eval $(call build,asap7,-O1,-DSTORAGE_NO_INJECTION))

sim: $(BUILD)/sim/tb_storage
	$(BUILD)/sim/tb_storage

asap7: $(BUILD)/asap7/tb_storage
	$(BUILD)/asap7/tb_storage

run: $(BUILD)/sim/tb_storage $(BUILD)/asap7/tb_storage
	@status=0; \
	$(BUILD)/sim/tb_storage || status=1; \
	$(BUILD)/asap7/tb_storage || status=1; \
	exit $$status

clean:
	rm -rf $(BUILD)/sim $(BUILD)/asap7
