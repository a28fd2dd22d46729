# Tick conversion unit test

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/unit/convert
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

BIN := $(BUILD)/Vmg_tick_convert
CLOSE_BIN := $(BUILD)/close/Vtb_close_top
REFERENCE_BIN := $(BUILD)/reference/Vmg_frontend
FRONTEND_RTL := $(addprefix $(ROOT)/rtl/,mg_frontend.v mg_fe_ingress.v mg_tick_convert.v \
  mg_skid_queue.v mg_fe_place.v mg_fe_results.v mg_increment.v)

.PHONY: test run clean

run: test

test: $(BIN) $(CLOSE_BIN) $(REFERENCE_BIN)
	$(BIN)
	$(CLOSE_BIN)
	$(REFERENCE_BIN)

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

$(REFERENCE_BIN): $(FRONTEND_RTL) $(ROOT)/rtl/include/mg_defs.vh tb_reference.cpp
	$(VERILATOR) --cc --exe --build -O2 -j $(JOBS) -Wno-fatal --public-flat-rw \
	  -I$(ROOT)/rtl/include --top-module mg_frontend \
	  --Mdir $(BUILD)/reference -o Vmg_frontend \
	  $(FRONTEND_RTL) $(abspath tb_reference.cpp)

clean:
	rm -rf $(BUILD)
