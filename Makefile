# Grassquit-PTP build and checks

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
RTL_F := rtl/gq_ptp.f
CHK_F := rtl/gq_ptp_chk.f
TB_ORDER := $(if $(wildcard dv/tb/tb_order.f),$(shell cat dv/tb/tb_order.f))
COVERAGE ?= 1
COV_FLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user)
COV_SRC := $(if $(filter 1,$(COVERAGE)),$(shell cat dv/coverage/cover.f))
SIM_EXTRA ?=
SIM_FLAGS := --main --exe --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 --x-assign unique --x-initial unique \
  --output-groups $(JOBS) $(COV_FLAGS) $(SIM_EXTRA)
# Compile the C++ at -O1 rather than at Verilator's default -Os. The system harness compiles
# in less than half the processor time, the match unit tests run twice as fast and the
# top-level tests about 10% faster. Compile without optimization the harnesses whose tests
# run for seconds in all.
SIM_OPT ?= -O1
SIM_UNOPTIMIZED ?= gq_regs_unit_tb
SIM_CONFIG := $(SIM_FLAGS) $(TB_ORDER) $(COV_SRC) C++: $(SIM_OPT) unoptimized: $(SIM_UNOPTIMIZED)
$(foreach h,$(SIM_UNOPTIMIZED),$(eval SIM_OPT_$(h) := -O0))
HARNESSES := gq_tb_single $(if $(wildcard dv/tb/gq_tb_system.sv),gq_tb_system) $(basename $(notdir $(wildcard dv/tb/*_unit_tb.sv)))
SIM_DEPS := $(shell cat $(RTL_F) $(CHK_F) 2>/dev/null) $(wildcard dv/tb/*.sv) $(RTL_F) $(CHK_F)

# Jobs of a parent make share its pool, and a make run alone opens a pool of $(JOBS)
POOL = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

# Cache compiled objects inside the build, so that the harnesses compile the Verilator
# runtime once
ifneq ($(shell command -v ccache),)
OBJCACHE ?= ccache
export OBJCACHE
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

# Testbench files of harness $(1): dv/tb/tb_order.f up to the last file that declares a name
# the harness uses. Each file there depends only on those before it.
tb_files = $(wordlist 1,$(shell awk 'FNR == 1 { file++ } \
  file == 1 { gsub(/[^A-Za-z0-9_]+/, " "); for (i = 1; i <= NF; i++) used[$$i] = 1; next } \
  match($$0, /^[ \t]*(package|interface|module|class)[ \t]+[A-Za-z0-9_]+/) { \
    n = split(substr($$0, RSTART, RLENGTH), word, /[ \t]+/); if (word[n] in used) last = file - 1 } \
  END { print last + 0 }' dv/tb/$(1).sv $(TB_ORDER)),$(TB_ORDER))

# Tests in run order, longest expected first, as key:harness
TEST_ORDER := $(shell bash dv/scripts/run_tests.sh $(BUILD) order)
TEST_RUNS := $(foreach test,$(TEST_ORDER),run-$(firstword $(subst :, ,$(test))))

.PHONY: all check check-all check-coverage check-formal check-mutants lint test test-start test-runs test-report test-times elab mutants sim clean FORCE \
  $(TEST_RUNS)

all: lint test elab

# Run every check of CI in one pool of jobs. The tests of each harness start when it is
# built, and the other checks fill the pool around them.
check:
	+@$(MAKE) --no-print-directory $(POOL) -k check-all

check-all: lint test-report elab check-formal check-coverage check-mutants

# Start the proofs and the mutants only when every harness is built. Their own makes take
# jobs from the pool as fast as the tests do, so they would otherwise hold it while the
# harnesses of the longest tests wait.
check-formal check-mutants: check-%: | $(foreach h,$(HARNESSES),$(BUILD)/sim/$(h).stamp)
	+@$(MAKE) --no-print-directory $*

# Lint one build with Verilator and slang. $(1) names the build, and $(2) holds its defines
# and extra sources.
define lint_build
	@echo "lint: verilator -Wall on gq_ptp_top with $(1)"
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt $(2) -f $(RTL_F) --top-module gq_ptp_top
	@echo "lint: verilator -Wall on gq_ptp_top with $(1) and checkers"
	$(VERILATOR) --lint-only -Wall --assert rtl/lint/waivers.vlt $(2) -f $(RTL_F) -f $(CHK_F) --top-module gq_ptp_top
	@echo "lint: slang on gq_ptp_top with $(1) and checkers"
	slang --top gq_ptp_top $(2) -f $(RTL_F) -f $(CHK_F)
endef

RAM_MODELS := $(sort $(wildcard syn/models/*.v))

# Lint both shipped builds, the flop arrays and the RAM macros that are synthesized
lint:
	$(call lint_build,flop-array RAMs,)
	$(call lint_build,RAM macros,-DGQ_RAM_MACROS $(RAM_MODELS))

# Build the simulation harnesses, with coverage unless COVERAGE=0
sim:
	+@$(MAKE) --no-print-directory $(POOL) $(foreach h,$(HARNESSES),$(BUILD)/sim/$(h).stamp)

# Rewrite the build options only when they change, so that a change rebuilds every harness
$(BUILD)/sim/config.txt: FORCE
	@mkdir -p $(@D)
	@echo '$(SIM_CONFIG)' | cmp -s - $@ || echo '$(SIM_CONFIG)' > $@

FORCE:

# Verilate, then compile the C++ with the jobs of the pool
$(BUILD)/sim/%.stamp: $(SIM_DEPS) $(BUILD)/sim/config.txt
	@mkdir -p $(BUILD)/sim
	@echo "sim: building $*"
	@TIMEFORMAT="sim: verilated $* in %0R s, %0U s user and %0S s system time"; \
	  time { $(VERILATOR) $(SIM_FLAGS) -f $(RTL_F) -f $(CHK_F) $(call tb_files,$*) $(COV_SRC) dv/tb/$*.sv \
	  --top-module $* -Mdir $(BUILD)/sim/$* > $(BUILD)/sim/$*.build.txt 2>&1 \
	  || { tail -40 $(BUILD)/sim/$*.build.txt; exit 1; }; } 2>&1
	+@TIMEFORMAT="sim: compiled $* in %0R s, %0U s user and %0S s system time"; \
	  time { $(MAKE) --no-print-directory -C $(BUILD)/sim/$* -f V$*.mk $(POOL) \
	  OPT_FAST=$(or $(SIM_OPT_$*),$(SIM_OPT)) OPT_GLOBAL=$(or $(SIM_OPT_$*),$(SIM_OPT)) >> $(BUILD)/sim/$*.build.txt 2>&1 \
	  || { tail -40 $(BUILD)/sim/$*.build.txt; exit 1; }; } 2>&1
	@touch $@

# Run every listed test, each as soon as its harness is built, then the C header test
test:
	+@$(MAKE) --no-print-directory $(POOL) test-report

test-start: $(BUILD)/sim/config.txt
	@bash dv/scripts/run_tests.sh $(BUILD) start
	@echo "running $(words $(TEST_RUNS)) simulation tests, longest expected first"

$(foreach test,$(TEST_ORDER),$(eval run-$(subst :,: $(BUILD)/sim/,$(test)).stamp))

$(TEST_RUNS): test-start
	@bash dv/scripts/run_tests.sh $(BUILD) one $(@:run-%=%)

test-runs: $(TEST_RUNS)

test-report: test-runs
	@bash dv/scripts/run_tests.sh $(BUILD) report

# Write the expected run times of the tests from the last run
test-times:
	bash dv/scripts/test_times.sh $(BUILD) > $(BUILD)/test_times.txt
	mv $(BUILD)/test_times.txt dv/tests/test_times.txt

# Elaborate with Yosys and look for latches, loops, undriven and multiply driven nets
elab:
	bash dv/scripts/elab.sh $(BUILD)

# Run the tests of the single-port harness on the netlist that read_slang elaborates, which
# is what synthesis reads, in place of the RTL that Verilator elaborates
SLANG_BUILD = $(BUILD)/slang

.PHONY: slang-sim

slang-sim:
	bash dv/scripts/slang_netlist.sh $(SLANG_BUILD)
	+@GQ_TEST_HARNESS=gq_tb_single $(MAKE) --no-print-directory BUILD=$(SLANG_BUILD) \
	  RTL_F=$(SLANG_BUILD)/gq_ptp.f CHK_F=$(SLANG_BUILD)/gq_ptp_chk.f COVERAGE=0 test

# Run the planted test bugs of the mutant table
mutants:
	+bash dv/mutants/run_mutants.sh $(BUILD)

clean:
	rm -rf $(BUILD)

# Synthesize gq_ptp_top and each unit block for ASAP7, and time the top at both corners
FLOW_HOME ?= /opt/orfs/flow
SYN_DIR = $(abspath $(BUILD))/syn
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(SYN_DIR)/src/syn/config.mk GQ_SYN_DIR=$(SYN_DIR)
SYN_NETLIST = $(SYN_DIR)/results/asap7/gq_ptp_top/base/1_2_yosys.v
ASAP7_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
BLOCKS_F := syn/blocks/gq_blocks.f
UNITS := gq_fup gq_servo gq_tod gq_rx gq_tx gq_match gq_regs

# Copy rtl/gq_ptp.f with its sources, the blocks $(3), the SDC, the config and
# the sign-off hook into $(1)/src, and run $(2) first when the copy differs from the last one
define snapshot
	@rm -rf $(1)/src.new && mkdir -p $(1)/src.new
	@for f in $(RTL_F) $$(cat $(RTL_F)) $(3) syn/constraints.sdc syn/config.mk syn/signoff.tcl; do \
	  mkdir -p $(1)/src.new/$$(dirname $$f); cp -p $$f $(1)/src.new/$$f; done
	@if ! diff -rq $(1)/src $(1)/src.new > /dev/null 2>&1; then $(2); fi
	@rm -rf $(1)/src && mv $(1)/src.new $(1)/src
endef

.PHONY: synth synth-gl pnr

synth:
	@echo "synth: snapshot of the sources in $(SYN_DIR)/src"
	$(call snapshot,$(SYN_DIR),rm -f $(SYN_DIR)/results/asap7/*/base/1_* $(SYN_DIR)/results/asap7/*/base/clock_period.txt,$$(cat $(BLOCKS_F)))
	@echo "synth: yosys on gq_ptp_top (log in $(SYN_DIR)/logs)"
	TMPDIR=/tmp $(SYN_FLOW) synth
	@for unit in $(UNITS); do \
	  echo "synth: yosys on $$unit alone through $${unit}_blk"; \
	  TMPDIR=/tmp $(SYN_FLOW) GQ_UNIT=$$unit GQ_PARAMS_$$unit= synth > $(SYN_DIR)/$$unit.txt 2>&1 \
	    || { tail -20 $(SYN_DIR)/$$unit.txt; exit 1; }; \
	done
	@echo "synth: OpenSTA at WC and BC"
	GQ_NETLIST=$(SYN_NETLIST) GQ_SDC=$(SYN_DIR)/src/syn/constraints.sdc GQ_REPORT_DIR=$(SYN_DIR)/timing GQ_RESET_UNBUFFERED=1 \
	  GQ_WC_LIBS="$$($(SYN_FLOW) print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')" \
	  GQ_BC_LIBS="$$($(SYN_FLOW) print-BC_LIB_FILES | sed 's/^BC_LIB_FILES: //')" \
	  sta -no_splash -exit syn/timing.tcl > $(SYN_DIR)/timing.log 2>&1 || { tail -20 $(SYN_DIR)/timing.log; exit 1; }
	python3 syn/report.py $(SYN_DIR) $(UNITS)

# Lay out one unit (UNIT=gq_fup) through its block, or every unit in turn
PNR_DIR = $(abspath $(BUILD))/pnr
UNIT ?=

pnr:
ifeq ($(UNIT),)
	@failed=""; for unit in $(UNITS); do \
	  $(MAKE) --no-print-directory pnr UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi
else
	@test -f syn/blocks/$(UNIT)_blk.sv || { echo "pnr: no block syn/blocks/$(UNIT)_blk.sv"; exit 1; }
	@echo "pnr: snapshot of the sources in $(PNR_DIR)/$(UNIT)/src"
	$(call snapshot,$(PNR_DIR)/$(UNIT),rm -rf $(addprefix $(PNR_DIR)/$(UNIT)/,results logs reports objects),syn/blocks/$(UNIT)_blk.sv)
	@echo "pnr: OpenROAD flow on $(UNIT)_blk (logs in $(PNR_DIR)/$(UNIT)/logs)"
	TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_DIR)/$(UNIT)/src/syn/config.mk \
	  GQ_SYN_DIR=$(PNR_DIR)/$(UNIT) GQ_UNIT=$(UNIT) finish
	python3 syn/check_pnr.py $(PNR_DIR)/$(UNIT) $(UNIT)_blk
endif

# Simulate the synthesized netlist from X in Icarus
synth-gl:
	@test -f $(SYN_NETLIST) || { echo "synth-gl: no netlist, run make synth first"; exit 1; }
	@mkdir -p $(SYN_DIR)/gl
	@echo "synth-gl: compiling $(SYN_NETLIST)"
	iverilog -g2012 -o $(SYN_DIR)/gl/gq_gl_tb.vvp -s gq_gl_tb \
	  $(ASAP7_CELLS)/empty.v $(wildcard $(ASAP7_CELLS)/*RVT*.v) syn/models/*.v \
	  $(SYN_NETLIST) dv/gl/gq_gl_tb.sv > $(SYN_DIR)/gl/compile.txt 2>&1 || { tail -20 $(SYN_DIR)/gl/compile.txt; exit 1; }
	vvp -n $(SYN_DIR)/gl/gq_gl_tb.vvp | tee $(SYN_DIR)/gl/run.txt
	@grep -qx "1 passed, 0 failed" $(SYN_DIR)/gl/run.txt

# Measure line, branch and cover-point coverage of the RTL over the tests of make test
.PHONY: coverage

coverage: sim
	bash dv/scripts/coverage.sh $(BUILD)

check-coverage: test-runs
	bash dv/scripts/coverage.sh $(BUILD)

# Prove the formal properties with SymbiYosys, each task of each formal/*.sby as one job of
# the pool. The match store runs start first because they take longest. Each run prints its
# kind, its result, its wall time and the processor time that SymbiYosys reports for it.
FORMAL_DIR = $(BUILD)/formal
FORMAL_JOBS ?= $(JOBS)
FORMAL_FIRST = formal/gq_match.sby formal/gq_match_full.sby formal/gq_match_order.sby
FORMAL_SBY = $(filter $(FORMAL_FIRST),$(wildcard formal/*.sby)) \
  $(filter-out $(FORMAL_FIRST),$(wildcard formal/*.sby))
FORMAL_RUNS ?=

.PHONY: formal formal-runs $(addprefix formal-run-,$(FORMAL_RUNS))

formal:
	@rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)
	@for f in $(FORMAL_SBY); do tasks=$$(sby --dumptasks $$f); \
	  test -n "$$tasks" || { echo "formal: $$f names no task" >&2; exit 1; }; \
	  for t in $$tasks; do echo "$$(basename $$f .sby) $$t"; done; done > $(FORMAL_DIR)/runs.txt
	@echo "formal: $$(wc -l < $(FORMAL_DIR)/runs.txt) runs, $(if $(findstring jobserver,$(MAKEFLAGS)),in the jobs of make,$(FORMAL_JOBS) at a time), in $(FORMAL_DIR)"
	+@$(MAKE) --no-print-directory $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(FORMAL_JOBS)) formal-runs \
	  FORMAL_RUNS="$$(tr ' ' . < $(FORMAL_DIR)/runs.txt)"
	@pass=0; fail=0; while read -r name task; do \
	  if grep -q "^PASS" $(FORMAL_DIR)/$${name}_$$task/status 2>/dev/null; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "formal: $$name $$task did not pass, see $(FORMAL_DIR)/$${name}_$$task.txt"; fi; \
	done < $(FORMAL_DIR)/runs.txt; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0

formal-runs: $(addprefix formal-run-,$(FORMAL_RUNS))

$(addprefix formal-run-,$(FORMAL_RUNS)):
	@run=$(@:formal-run-%=%); name=$${run%%.*}; task=$${run#*.}; start=$$SECONDS; dir=$(FORMAL_DIR)/$${name}_$$task; \
	  sby -f -d $$dir formal/$$name.sby $$task > $$dir.txt 2>&1; \
	  kind="$$(sed -n "s/^mode //p" $$dir/config.sby 2>/dev/null) depth $$(sed -n "s/^depth //p" $$dir/config.sby 2>/dev/null)"; \
	  cpu=$$(sed -n "s/.*Elapsed process time.*(\([0-9]*\)).*/\1/p" $$dir.txt); \
	  result=$$(cut -d " " -f 1 $$dir/status 2>/dev/null || echo ERROR); \
	  echo "formal: $$name $$task ($$kind) $$result in $$((SECONDS - start)) s, $${cpu:-?} s processor"
