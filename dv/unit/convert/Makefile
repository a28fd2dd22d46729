# Tick conversion unit test

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/unit/convert
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

BIN := $(BUILD)/Vmg_tick_convert

.PHONY: test run clean

run: test

test: $(BIN)
	$(BIN)

$(BIN): $(ROOT)/rtl/mg_tick_convert.v $(ROOT)/rtl/include/mg_defs.vh tb_convert.cpp
	$(VERILATOR) --cc --exe --build -O2 -j $(JOBS) -Wno-fatal \
	  -I$(ROOT)/rtl/include -GPAYLOAD_W=32 --top-module mg_tick_convert \
	  --Mdir $(BUILD) -o Vmg_tick_convert \
	  $(ROOT)/rtl/mg_tick_convert.v $(abspath tb_convert.cpp)

clean:
	rm -rf $(BUILD)
