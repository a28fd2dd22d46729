# Mineola-GTD build targets

BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
YOSYS ?= yosys
SLANG ?= slang
RUMUR ?= rumur
CC ?= cc

INCLUDE := -Irtl/include
SIM_F := rtl/mg_sim.f
SYN_F := rtl/mg_syn.f
MACRO_F := rtl/ram/asap7/models.f
CHECK_F := dv/checkers/checkers.f

# Formal and small-layout configurations of the same RTL
SMALL_PARAMS := -GNODE_AW=4 -GL0_BITS=2 -GL1_BITS=2 -GL2_BITS=2 -GL3_BITS=2 -GPOOL_BITS=3 -GSESS_BITS=1 -GDATE_BITS=2 -GWIN_BITS=2
LAYOUT_PARAMS := -GNODE_AW=10
# The front end's own layout size, see MG_REDUCED_frontend in syn/config.mk
FRONTEND_LAYOUT_PARAMS := -GSESS_BITS=1 -GDATE_BITS=2

# C++ optimisation of the Verilator builds, through OPT_FAST, which covers the
# generated evaluation code and the testbench and model sources. The generated
# set-up code keeps the empty OPT_SLOW (-O0), because it runs once. A level in
# -CFLAGS would override both for the generated code, and the testbench
# sources would still get the default OPT_FAST (-Os), which comes last on
# their command line.
TB_OPT ?= -O2
VFLAGS_COMMON := --assert --x-assign unique --x-initial unique -Wno-fatal -O2
VFLAGS_SPLIT := --output-split 20000 --output-split-cfuncs 2000
VFLAGS := $(VFLAGS_COMMON) -MAKEFLAGS OPT_FAST=$(TB_OPT) -j $(JOBS) $(VFLAGS_SPLIT)

# Waveforms only on request, because the trace code doubles the build time
TRACE ?= 0
ifeq ($(TRACE),1)
TB_TRACE := --trace-fst
endif
TB_SRC := $(wildcard dv/tb/*.cpp) dv/model/mg_model.cpp
# The localparams that the testbench reads from the model
TB_VLT := dv/tb/tb_root.vlt
TB_BIN := $(BUILD)/tb/Vmg_sweeper

UNITS := convert regs storage list tick emitter session

.PHONY: all lint test elab model model-selftest clean unit tb $(addprefix unit-,$(UNITS))

all: lint test elab

# Lint: Verible's format and rules on the RTL, then Verilator -Wall and slang
# on each shipped build
VERIBLE_FORMAT ?= verible-verilog-format
VERIBLE_LINT ?= verible-verilog-lint
VERIBLE_FORMAT_FLAGS := rtl/verible_format.flags
VERIBLE_LINT_RULES := rtl/verible_lint.rules
RTL_FILES := $(sort $(wildcard rtl/*.v rtl/include/*.vh) $(shell find rtl/ram -name '*.v'))
LINT_BUILD := $(BUILD)/lint

.PHONY: lint-format lint-rules lint-builds

lint: lint-format lint-rules lint-builds
	@echo "lint: clean"

# The formatter exits 0 and prints its input unchanged on a syntax error
# unless failsafe_success is off.
lint-format:
	@command -v $(VERIBLE_FORMAT) >/dev/null || { echo "FAIL lint-format: $(VERIBLE_FORMAT) not found"; exit 1; }
	@[ -n "$(RTL_FILES)" ] || { echo "FAIL lint-format: no RTL files"; exit 1; }
	@mkdir -p $(LINT_BUILD)
	@status=0; \
	for file in $(RTL_FILES); do \
	  if ! $(VERIBLE_FORMAT) --flagfile=$(VERIBLE_FORMAT_FLAGS) --failsafe_success=false $$file \
	    >$(LINT_BUILD)/formatted.v 2>$(LINT_BUILD)/format.log; then \
	    echo "FAIL lint-format: Verible cannot format $$file"; cat $(LINT_BUILD)/format.log; status=1; \
	  elif ! cmp -s $$file $(LINT_BUILD)/formatted.v; then \
	    echo "FAIL lint-format: $$file is not in Verible's format"; \
	    diff -u --label $$file --label formatted $$file $(LINT_BUILD)/formatted.v | head -n 40; status=1; \
	  fi; \
	done; \
	if [ $$status -ne 0 ]; then \
	  echo "To reformat a file: $(VERIBLE_FORMAT) --flagfile=$(VERIBLE_FORMAT_FLAGS) --inplace FILE"; exit 1; \
	fi; \
	echo "lint-format: $(words $(RTL_FILES)) files in Verible's format"

lint-rules:
	@command -v $(VERIBLE_LINT) >/dev/null || { echo "FAIL lint-rules: $(VERIBLE_LINT) not found"; exit 1; }
	@[ -n "$(RTL_FILES)" ] || { echo "FAIL lint-rules: no RTL files"; exit 1; }
	@$(VERIBLE_LINT) --rules_config=$(VERIBLE_LINT_RULES) --parse_fatal --lint_fatal $(RTL_FILES) \
	  || { echo "FAIL lint-rules: see the findings above"; exit 1; }
	@echo "lint-rules: $(words $(RTL_FILES)) files clean under $(VERIBLE_LINT_RULES)"

lint-builds:
	$(VERILATOR) --lint-only -Wall $(INCLUDE) -f $(SIM_F) --top-module mg_sweeper
	$(VERILATOR) --lint-only -Wall $(INCLUDE) -f $(SIM_F) --top-module mg_sweeper $(SMALL_PARAMS)
	$(VERILATOR) --lint-only -Wall $(INCLUDE) -f $(SYN_F) -f $(MACRO_F) --top-module mg_sweeper
	$(VERILATOR) --lint-only -Wall $(INCLUDE) -f $(SIM_F) -f $(CHECK_F) --top-module mg_sweeper
	$(VERILATOR) --lint-only -Wall $(INCLUDE) -f $(SYN_F) -f $(MACRO_F) --top-module mg_sweeper $(LAYOUT_PARAMS)
	$(VERILATOR) --lint-only -Wall $(INCLUDE) -f $(SYN_F) --top-module mg_frontend $(FRONTEND_LAYOUT_PARAMS)
	$(SLANG) -q $(INCLUDE) -f $(SIM_F) --top mg_sweeper
	$(SLANG) -q $(INCLUDE) -f $(SIM_F) --top mg_sweeper $(subst -G,-G ,$(SMALL_PARAMS))
	$(SLANG) -q $(INCLUDE) -f $(SYN_F) -f $(MACRO_F) --top mg_sweeper
	$(SLANG) -q $(INCLUDE) -f $(SYN_F) -f $(MACRO_F) --top mg_sweeper $(subst -G,-G ,$(LAYOUT_PARAMS))
	$(SLANG) -q $(INCLUDE) -f $(SYN_F) --top mg_frontend $(subst -G,-G ,$(FRONTEND_LAYOUT_PARAMS))
	$(SLANG) -q $(INCLUDE) -f $(SIM_F) -f $(CHECK_F) --top mg_sweeper

# Unit testbenches, then the top-level tests against the reference model
ABS_BUILD := $(abspath $(BUILD))

unit: $(addprefix unit-,$(UNITS))

$(addprefix unit-,$(UNITS)): unit-%:
	@mkdir -p $(ABS_BUILD)/unit/$*
	$(MAKE) -C dv/unit/$* BUILD=$(ABS_BUILD)/unit/$* run

model-selftest:
	@mkdir -p $(BUILD)/model
	$(CXX) -std=c++17 -O2 -Idv/model dv/model/mg_model.cpp dv/model/mg_model_selftest.cpp -o $(BUILD)/model/mg_model_selftest
	$(BUILD)/model/mg_model_selftest

tb: $(TB_BIN)

$(TB_BIN): $(shell cat $(SIM_F) $(CHECK_F)) $(wildcard rtl/include/*.vh) $(TB_SRC) $(TB_VLT) $(wildcard dv/tb/*.h dv/model/*.h) sw/mg_gtd_regs.h
	@mkdir -p $(BUILD)/tb
	$(VERILATOR) --cc --exe --build $(VFLAGS) $(TB_TRACE) $(INCLUDE) --top-module mg_sweeper \
	  --Mdir $(BUILD)/tb -o Vmg_sweeper \
	  -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/sw" \
	  -f $(SIM_F) -f $(CHECK_F) $(TB_VLT) $(TB_SRC) >$(BUILD)/tb/build.log 2>&1 || (tail -n 40 $(BUILD)/tb/build.log; exit 1)

# The same testbench with the RTL at the small size, for the tests of
# dv/tests/list_small.txt. The testbench reads the sizes from the design's
# parameters through tb_root.vlt.
TB_SMALL_BIN := $(BUILD)/tb_small/Vmg_sweeper

tb-small: $(TB_SMALL_BIN)

$(TB_SMALL_BIN): $(shell cat $(SIM_F) $(CHECK_F)) $(wildcard rtl/include/*.vh) $(TB_SRC) $(TB_VLT) $(wildcard dv/tb/*.h dv/model/*.h) sw/mg_gtd_regs.h
	@mkdir -p $(BUILD)/tb_small
	$(VERILATOR) --cc --exe --build $(VFLAGS) $(TB_TRACE) $(INCLUDE) --top-module mg_sweeper $(SMALL_PARAMS) \
	  --Mdir $(BUILD)/tb_small -o Vmg_sweeper \
	  -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/sw" \
	  -f $(SIM_F) -f $(CHECK_F) $(TB_VLT) $(TB_SRC) >$(BUILD)/tb_small/build.log 2>&1 || (tail -n 40 $(BUILD)/tb_small/build.log; exit 1)

# The testbench build, the unit benches and the model self-test share JOBS
# slots, the testbench first. The top-level tests start as soon as the
# testbench is built and run JOBS at a time beside the unit benches, so that a
# long unit bench does not hold them back and leave cores idle. Each Verilator
# build also compiles with JOBS of its own. Every failure is reported before
# the run fails.
TEST_BUILDS := $(TB_BIN) $(TB_SMALL_BIN) $(addprefix unit-,$(UNITS)) model-selftest

.PHONY: top-tests top-tests-small tb-small

test:
	@$(MAKE) --no-print-directory -k -j $(JOBS) -O $(TEST_BUILDS) top-tests top-tests-small

top-tests: $(TB_BIN)
	@JOBS=$(JOBS) dv/run_tests.sh $(TB_BIN) dv/tests/list.txt $(BUILD)/tests

top-tests-small: $(TB_SMALL_BIN)
	@JOBS=$(JOBS) dv/run_tests.sh $(TB_SMALL_BIN) dv/tests/list_small.txt $(BUILD)/tests_small

# Protocol models (outside CI). The list pipeline runs twice, with three
# operations in flight on one list and with two in flight on two lists.
# Unpacked states cost memory and save about a sixth of the run time.
MODEL_THREADS ?= 0

model:
	@mkdir -p $(BUILD)/model
	sed -e 's/^  LISTS: 1;$$/  LISTS: 2;/' -e 's/^  INFLIGHT: 3;$$/  INFLIGHT: 2;/' model/list_pipeline.m >$(BUILD)/model/list_pipeline_moves.m
	grep -q '^  LISTS: 2;$$' $(BUILD)/model/list_pipeline_moves.m
	grep -q '^  INFLIGHT: 2;$$' $(BUILD)/model/list_pipeline_moves.m
	for m in request_protocol list_pipeline list_pipeline_moves; do \
	  src=model/$$m.m; [ -f $$src ] || src=$(BUILD)/model/$$m.m; \
	  $(RUMUR) --threads $(MODEL_THREADS) --pack-state off --output=$(BUILD)/model/$$m.c $$src || exit 1; \
	  $(CC) -O2 -mcx16 -o $(BUILD)/model/$$m $(BUILD)/model/$$m.c -lpthread || exit 1; \
	  timeout 300 $(BUILD)/model/$$m >$(BUILD)/model/$$m.log 2>&1; status=$$?; \
	  sed -n '/^Status:/,$$p' $(BUILD)/model/$$m.log; \
	  [ $$status -eq 0 ] && grep -q 'No error found' $(BUILD)/model/$$m.log || { tail -n 60 $(BUILD)/model/$$m.log; exit 1; }; \
	done

# Elaboration: no latch, combinational loop, undriven or multiply driven net
elab:
	@mkdir -p $(BUILD)/elab
	ELAB_CONFIG=full ELAB_FILES=$(SYN_F) ELAB_LIBS=$(MACRO_F) TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/full.log -c syn/elab.tcl
	ELAB_CONFIG=small ELAB_FILES=$(SIM_F) TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/small.log -c syn/elab.tcl
	ELAB_CONFIG=layout ELAB_FILES=$(SIM_F) TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/layout.log -c syn/elab.tcl

# Formal proofs at the small configuration, two at a time unless set, the
# longest first (dv/formal/README.rst)
FORMAL_JOBS ?= 2
FORMAL_PROOFS := list:chain sweeper:ticks list:members sweeper:latency sweeper:close list:pipeline emitter:cover window sweeper:ticks_cover sweeper:close_cover sweeper:latency_cover list:cover emitter:prove due_queue prefetch list:pop_order secded:info fns:full skid_queue secded:entry fns:small secded:pointer

.PHONY: formal
formal:
	@mkdir -p $(BUILD)/formal
	dv/formal/run_formal.sh $(abspath $(BUILD)/formal) $(FORMAL_JOBS) $(FORMAL_PROOFS)

# Coverage of the RTL over the unit benches and the top-level tests of its own
# list, with the cover points of doc/verification_plan.rst. CI runs the tests
# that coverage-pick chose from a run of the full list with verilator_coverage
# --rank, because they hit the same points in a fraction of the test time.
# After a change to the RTL, the testbench or the tests, run make coverage-pick
# and commit the new selection.
COV_BUILD := $(BUILD)/coverage
COV_FULL := dv/coverage/tests.txt
COV_SELECTED := dv/coverage/selected.txt
COV_TESTS ?= $(COV_SELECTED)

# Planted test bugs, each in its own copy of the RTL. Every mutant build has
# one compile job, and the generated C++ is left ungrouped so that ccache
# serves the files the planted line does not touch. The mutant builds keep
# -CFLAGS -O1, because each runs one short test and most of their time goes
# into the compiler. Each eqy proof runs MUTANT_PROOF_JOBS partitions at a
# time.
MUTANT_BUILD := $(BUILD)/mutants
MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_JOBS ?= 4
MUTANT_BUILD_JOBS ?= 1
MUTANT_BASE_JOBS ?= 2
MUTANT_PROOF_JOBS ?= 2
MUTANT_TIMEOUT ?= 900
MUTANT_VFLAGS := $(VFLAGS_COMMON) -CFLAGS -O1 -j $(MUTANT_BUILD_JOBS) $(VFLAGS_SPLIT) --output-groups 0

.PHONY: coverage coverage-pick mutants

coverage:
	JOBS=$(JOBS) VERILATOR=$(VERILATOR) MG_COV_TESTS=$(abspath $(COV_TESTS)) dv/coverage/run.sh $(COV_BUILD)

coverage-pick:
	$(MAKE) --no-print-directory coverage COV_TESTS=$(COV_FULL)
	dv/coverage/pick_tests.sh $(COV_BUILD) $(COV_FULL) $(COV_SELECTED)

mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) MUTANT_BUILD_JOBS=$(MUTANT_BUILD_JOBS) MUTANT_BASE_JOBS=$(MUTANT_BASE_JOBS) \
	  MUTANT_PROOF_JOBS=$(MUTANT_PROOF_JOBS) MUTANT_TIMEOUT=$(MUTANT_TIMEOUT) MUTANT_VFLAGS="$(MUTANT_VFLAGS)" \
	  dv/mutants/run.sh $(MUTANT_BUILD) $(MUTANT_TABLE)

# Netlist checks at the layout size (outside CI). They synthesize their own
# netlist unless NETLIST names one made at NETLIST_NODE_AW.
NETLIST_NODE_AW ?= 10
NETLIST_SYNTH = $(abspath $(BUILD))/synth/results/asap7/mg_sweeper/aw$(NETLIST_NODE_AW)/1_2_yosys.v
NETLIST ?= $(NETLIST_SYNTH)
NETLIST_BUILD := $(BUILD)/netlist
# Tests that neither read nor plant RAM words
NETLIST_TESTS ?= smoke:1 close_vs_tick:36 registers:2 errors:3 framing:4 protocol:6 classes:7 \
  mix_basic:11 mix_random:14 mix_sessions:16 mix_close_ticks:19 mix_errors:17 close_roll:31 gtd_offsets:33
IVERILOG ?= iverilog
VVP ?= vvp
STDCELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
STDCELL_V = $(sort $(wildcard $(STDCELL_DIR)/*RVT*.v)) $(STDCELL_DIR)/empty.v
NETLIST_TB_BIN := $(NETLIST_BUILD)/tb/Vmg_sweeper
# Verilator gets the platform's table-based flops wrong, see syn/README.rst
NETLIST_VERILATOR_CELLS = $(filter-out %SEQ_RVT_TT_220101.v,$(STDCELL_V)) dv/netlist/flops.v

.PHONY: netlist-check netlist-reset netlist-test

netlist-check: netlist-reset netlist-test

$(NETLIST_SYNTH):
	$(MAKE) --no-print-directory synth-netlist SYNTH_NODE_AW=$(NETLIST_NODE_AW)

# From unknown state in Icarus. The cell models' specify blocks are skipped,
# because Icarus cannot take their edge paths.
netlist-reset: $(NETLIST)
	@mkdir -p $(NETLIST_BUILD)
	$(IVERILOG) -g2012 -gno-specify $(INCLUDE) -s tb_reset -P tb_reset.NODE_AW=$(NETLIST_NODE_AW) \
	  -o $(NETLIST_BUILD)/reset.vvp dv/netlist/tb_reset.v $(NETLIST) $(STDCELL_V) $(shell cat $(MACRO_F)) \
	  >$(NETLIST_BUILD)/reset_build.log 2>&1 || (tail -n 20 $(NETLIST_BUILD)/reset_build.log; exit 1)
	$(VVP) -n $(NETLIST_BUILD)/reset.vvp >$(NETLIST_BUILD)/reset.log 2>&1; \
	  status=$$?; grep '^PASS\|^FAIL' $(NETLIST_BUILD)/reset.log || tail -n 20 $(NETLIST_BUILD)/reset.log; \
	  [ $$status -eq 0 ] && grep -q '^PASS reset' $(NETLIST_BUILD)/reset.log && ! grep -q '^FAIL' $(NETLIST_BUILD)/reset.log

# The top-level testbench on the netlist, with the stand-ins of
# dv/netlist/standin.v in place of the RTL hierarchy it reaches into. The
# generated C++ is left ungrouped, because Verilator would otherwise merge it
# into JOBS files too large to compile in reasonable time. Each file loads the
# 10 MB model header precompiled rather than parsing it again. Unique X values
# stay, because the macro models return X on a read without
# ren_in and on a read that meets a write to the same row.
NETLIST_VFLAGS := --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style -O2 -CFLAGS -O1 \
  --output-split 20000 --output-split-cfuncs 2000 --output-groups 0

# Time limit of each netlist test, in seconds
NETLIST_TIMEOUT ?= 600

$(NETLIST_TB_BIN): $(NETLIST) dv/netlist/standin.v dv/netlist/flops.v $(TB_SRC) $(TB_VLT) $(wildcard dv/tb/*.h dv/model/*.h) sw/mg_gtd_regs.h
	@mkdir -p $(NETLIST_BUILD)/tb
	$(VERILATOR) --cc --exe --build $(NETLIST_VFLAGS) -j $(JOBS) \
	  $(INCLUDE) +define+NETLIST_NODE_AW=$(NETLIST_NODE_AW) --top-module mg_sweeper \
	  --Mdir $(NETLIST_BUILD)/tb -o Vmg_sweeper \
	  -CFLAGS "-std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb -I$(CURDIR)/sw" \
	  $(NETLIST) $(NETLIST_VERILATOR_CELLS) $(shell cat $(MACRO_F)) dv/netlist/standin.v $(TB_VLT) $(TB_SRC) \
	  >$(NETLIST_BUILD)/tb/build.log 2>&1 || (tail -n 40 $(NETLIST_BUILD)/tb/build.log; exit 1)

netlist-test: $(NETLIST_TB_BIN)
	@status=0; \
	[ -n "$(strip $(NETLIST_TESTS))" ] || { echo "FAIL netlist-test: NETLIST_TESTS is empty"; exit 1; }; \
	for entry in $(NETLIST_TESTS); do \
	  name=$${entry%%:*}; seed=$${entry##*:}; log=$(NETLIST_BUILD)/$$name-$$seed.log; \
	  start=$$(date +%s); \
	  timeout $(NETLIST_TIMEOUT) $(NETLIST_TB_BIN) --test $$name --seed $$seed --node-aw $(NETLIST_NODE_AW) \
	    +verilator+rand+reset+2 >$$log 2>&1; rc=$$?; \
	  if [ $$rc -eq 0 ] && grep -q "^PASS $$name $$seed " $$log && ! grep -q '^FAIL' $$log; then grep '^PASS' $$log; \
	  else status=1; echo "FAIL $$name $$seed (exit $$rc): $$(grep -m1 '^FAIL\|Assertion failed' $$log || tail -n 1 $$log)"; fi; \
	  echo "$$name $$seed took $$(( $$(date +%s) - start )) s"; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)

# Synthesis, static timing and layout (outside CI)
include syn/synth.mk
