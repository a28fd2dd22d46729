# Tick conversion unit test

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/unit/convert
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

BIN := $(BUILD)/Vmg_tick_convert
CLOSE_BIN := $(BUILD)/close/Vtb_close_top

.PHONY: test run clean

run: test

test: $(BIN) $(CLOSE_BIN)
	$(BIN)
	$(CLOSE_BIN)

$(BIN): $(ROOT)/rtl/mg_tick_convert.v $(ROOT)/rtl/mg_increment.v $(ROOT)/rtl/include/mg_defs.vh tb_convert.cpp
	$(VERILATOR) --cc --exe --build -O2 -j $(JOBS) -Wno-fatal \
	  -I$(ROOT)/rtl/include -GPAYLOAD_W=32 --top-module mg_tick_convert \
	  --Mdir $(BUILD) -o Vmg_tick_convert \
	  $(ROOT)/rtl/mg_tick_convert.v $(ROOT)/rtl/mg_increment.v $(abspath tb_convert.cpp)

$(CLOSE_BIN): $(ROOT)/rtl/mg_tick_convert.v $(ROOT)/rtl/mg_increment.v $(ROOT)/rtl/mg_fe_place.v $(ROOT)/rtl/include/mg_defs.vh \
  tb_close_top.sv tb_close.cpp
	$(VERILATOR) --cc --exe --build -O2 -j $(JOBS) -Wall \
	  -I$(ROOT)/rtl/include --top-module tb_close_top \
	  --Mdir $(BUILD)/close -o Vtb_close_top \
	  $(ROOT)/rtl/mg_tick_convert.v $(ROOT)/rtl/mg_increment.v $(ROOT)/rtl/mg_fe_place.v $(abspath tb_close_top.sv) \
	  $(abspath tb_close.cpp)

clean:
	rm -rf $(BUILD)
