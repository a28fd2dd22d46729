# mg_session unit test with snapshot filing, built at full size and at the formal size

HERE := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
ROOT := $(abspath $(HERE)/../../..)
BUILD ?= $(ROOT)/build/unit/session
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

SOURCES := $(ROOT)/rtl/mg_session.v $(ROOT)/rtl/mg_fe_place.v $(HERE)/tb_session_top.sv \
	$(ROOT)/dv/checkers/mg_session_checker.sv
HARNESS := $(HERE)/tb_session.cpp
VFLAGS := --cc --exe --build -Wall --assert --x-assign unique --x-initial unique \
	-I$(ROOT)/rtl/include --top-module tb_session_top -O2 -CFLAGS -O2 -j $(JOBS)

SMALL_PARAMS := -GNODE_AW=4 -GL0_BITS=2 -GL1_BITS=2 -GL2_BITS=2 -GL3_BITS=2 \
	-GPOOL_BITS=3 -GSESS_BITS=1 -GDATE_BITS=2 -GWIN_BITS=2
SMALL_DEFINES := -CFLAGS -DPOOL_BITS=3 -CFLAGS -DSESS_BITS=1 -CFLAGS -DDATE_BITS=2 \
	-CFLAGS -DWHEEL_SLOTS=16

.PHONY: all run clean

all: run

$(BUILD)/full/tb_session: $(SOURCES) $(HARNESS)
	$(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/full -o tb_session $(SOURCES) $(HARNESS)

$(BUILD)/small/tb_session: $(SOURCES) $(HARNESS)
	$(VERILATOR) $(VFLAGS) $(SMALL_PARAMS) $(SMALL_DEFINES) -Mdir $(BUILD)/small -o tb_session \
		$(SOURCES) $(HARNESS)

run: $(BUILD)/full/tb_session $(BUILD)/small/tb_session
	$(BUILD)/full/tb_session +verilator+rand+reset+2
	$(BUILD)/small/tb_session +verilator+rand+reset+2

clean:
	rm -rf $(BUILD)
