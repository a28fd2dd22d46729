# Register block unit test

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/../../..)
BUILD ?= $(ROOT)/build/unit/regs
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

BIN := $(BUILD)/Vmg_regs
SRC := $(ROOT)/rtl/mg_regs.v $(ROOT)/rtl/mg_errlog.v $(ROOT)/dv/checkers/mg_regs_checker.sv

.PHONY: test run clean

run: test

test: $(BIN)
	$(BIN)

$(BIN): $(SRC) $(wildcard $(ROOT)/rtl/include/*.vh) tb_regs.cpp
	$(VERILATOR) --cc --exe --build --assert -O1 -j $(JOBS) -Wno-fatal \
	  -I$(ROOT)/rtl/include --top-module mg_regs \
	  --Mdir $(BUILD) -o Vmg_regs $(SRC) $(abspath tb_regs.cpp)

clean:
	rm -rf $(BUILD)
