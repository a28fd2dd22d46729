# Tick and cascade engine unit tests
BUILD ?= ../../../build/unit/tick
RTL = ../../../rtl
INC = $(RTL)/include
ENGINE = $(RTL)/mg_tick_engine.v $(RTL)/mg_time_track.v $(RTL)/mg_registered_increment.v $(RTL)/mg_cascade.v \
  $(RTL)/mg_close_queue.v \
  ../../checkers/mg_tick_checker.sv
JOBS ?= 2
VFLAGS = --cc --exe --build -j $(JOBS) -O2 -Wall -I$(INC) -CFLAGS "-O2 -std=c++17"
SMALL = -GNODE_AW=4 -GL0_BITS=2 -GL1_BITS=2 -GL2_BITS=2 -GL3_BITS=2 -GPOOL_BITS=3 -GSESS_BITS=1 -GDATE_BITS=2 -GWIN_BITS=2
SMALL_DEFS = -CFLAGS "-DL0B=2 -DL1B=2 -DL2B=2 -DL3B=2 -DNODE_BITS=4 -DSESS_B=1 -DPOOL_B=3 -DDATE_B=2"

.PHONY: all run time engine engine_small

all: run

$(BUILD)/time/Vmg_time_track: $(RTL)/mg_time_track.v $(RTL)/mg_registered_increment.v tb_time_track.cpp
	verilator $(VFLAGS) --top-module mg_time_track -Mdir $(BUILD)/time $^

$(BUILD)/engine/Vmg_tick_engine: $(ENGINE) tb_tick_engine.cpp
	verilator $(VFLAGS) --assert --top-module mg_tick_engine -Mdir $(BUILD)/engine $^

$(BUILD)/engine_small/Vmg_tick_engine: $(ENGINE) tb_tick_engine.cpp
	verilator $(VFLAGS) $(SMALL) $(SMALL_DEFS) --assert --top-module mg_tick_engine \
	  -Mdir $(BUILD)/engine_small $^

time: $(BUILD)/time/Vmg_time_track
	$(BUILD)/time/Vmg_time_track

engine: $(BUILD)/engine/Vmg_tick_engine
	$(BUILD)/engine/Vmg_tick_engine

engine_small: $(BUILD)/engine_small/Vmg_tick_engine
	$(BUILD)/engine_small/Vmg_tick_engine +seeds=8 +cycles=400000

run: time engine engine_small
