# Emitter unit test, built out of tree

ROOT := $(abspath ../../..)
BUILD ?= $(ROOT)/build/unit/emitter
VERILATOR ?= verilator
JOBS ?= $(shell nproc)

RTL := $(ROOT)/rtl/mg_emitter.v $(ROOT)/rtl/mg_drain.v $(ROOT)/rtl/mg_due_queue.v $(ROOT)/rtl/mg_prefetch.v \
  $(ROOT)/rtl/mg_window.v $(ROOT)/dv/checkers/mg_emitter_checker.sv
TB := $(abspath tb_emitter.cpp)

FULL := NODE_AW=16 L0_BITS=8 L1_BITS=6 L2_BITS=6 L3_BITS=6 POOL_BITS=6 SESS_BITS=3 DATE_BITS=5 WIN_BITS=5
SMALL := NODE_AW=4 L0_BITS=2 L1_BITS=2 L2_BITS=2 L3_BITS=2 POOL_BITS=3 SESS_BITS=1 DATE_BITS=2 WIN_BITS=2

VFLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique -Wno-fatal \
  -O2 -CFLAGS -O2 -j $(JOBS) -I$(ROOT)/rtl/include --top-module mg_emitter

.PHONY: all run full small clean

all: run

define build
$(BUILD)/$(1)/Vmg_emitter: $(RTL) $(TB)
	@mkdir -p $(BUILD)/$(1)
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/$(1) $(foreach p,$(2),-G$(p)) \
	  -CFLAGS "$(foreach p,$(2),-DTB_$(p))" $(RTL) $(TB) >$(BUILD)/$(1)/build.log
endef

$(eval $(call build,full,$(FULL)))
$(eval $(call build,small,$(SMALL)))

full: $(BUILD)/full/Vmg_emitter
	$(BUILD)/full/Vmg_emitter

small: $(BUILD)/small/Vmg_emitter
	$(BUILD)/small/Vmg_emitter

run: full small

clean:
	rm -rf $(BUILD)/full $(BUILD)/small
