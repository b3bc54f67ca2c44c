# Grassquit-PTP build and checks

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
VERILATOR ?= verilator
RTL_F := rtl/gq_ptp.f
CHK_F := rtl/gq_ptp_chk.f
TB_ORDER := $(if $(wildcard dv/tb/tb_order.f),$(shell cat dv/tb/tb_order.f))
TB_SRC := $(TB_ORDER)
SIM_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -O2 --x-assign unique --x-initial unique
HARNESSES := gq_tb_single $(if $(wildcard dv/tb/gq_tb_system.sv),gq_tb_system) $(basename $(notdir $(wildcard dv/tb/*_unit_tb.sv)))
SIM_DEPS := $(shell cat $(RTL_F) $(CHK_F) 2>/dev/null) $(wildcard dv/tb/*.sv) $(RTL_F) $(CHK_F)

.PHONY: all lint test elab mutants sim clean

all: lint test elab

# Lint every shipped build with Verilator and slang
lint:
	@echo "lint: verilator -Wall on gq_ptp_top"
	$(VERILATOR) --lint-only -Wall rtl/lint/waivers.vlt -f $(RTL_F) --top-module gq_ptp_top
	@echo "lint: verilator -Wall on gq_ptp_top with checkers"
	$(VERILATOR) --lint-only -Wall --assert rtl/lint/waivers.vlt -f $(RTL_F) -f $(CHK_F) --top-module gq_ptp_top
	@echo "lint: slang on gq_ptp_top with checkers"
	slang --top gq_ptp_top -f $(RTL_F) -f $(CHK_F)

# Build the simulation harnesses
sim: $(foreach h,$(HARNESSES),$(BUILD)/sim/$(h).stamp)

$(BUILD)/sim/%.stamp: $(SIM_DEPS)
	@mkdir -p $(BUILD)/sim
	@echo "sim: building $*"
	@$(VERILATOR) $(SIM_FLAGS) -f $(RTL_F) -f $(CHK_F) $(TB_SRC) dv/tb/$*.sv \
	  --top-module $* -Mdir $(BUILD)/sim/$* -j $(JOBS) > $(BUILD)/sim/$*.build.txt 2>&1 \
	  || { tail -40 $(BUILD)/sim/$*.build.txt; exit 1; }
	@touch $@

# Run every listed test
test: sim
	bash dv/scripts/run_tests.sh $(BUILD)

# Elaborate with Yosys and look for latches, loops, undriven and multiply driven nets
elab:
	bash dv/scripts/elab.sh $(BUILD)

# Run the planted test bugs of the mutant table
mutants:
	bash dv/mutants/run_mutants.sh $(BUILD)

clean:
	rm -rf $(BUILD)

# Synthesize gq_ptp_top for ASAP7 and time it at both corners
FLOW_HOME ?= /opt/orfs/flow
SYN_DIR = $(abspath $(BUILD))/syn
SYN_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk GQ_SYN_DIR=$(SYN_DIR)
SYN_NETLIST = $(SYN_DIR)/results/asap7/gq_ptp_top/base/1_2_yosys.v
ASAP7_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell

.PHONY: synth synth-gl

synth:
	@echo "synth: snapshot of $(RTL_F) in $(SYN_DIR)/src"
	@rm -rf $(SYN_DIR)/src.new && mkdir -p $(SYN_DIR)/src.new/rtl
	@cp -p $(RTL_F) $(SYN_DIR)/src.new/rtl/
	@for f in $$(cat $(RTL_F)); do mkdir -p $(SYN_DIR)/src.new/$$(dirname $$f); cp -p $$f $(SYN_DIR)/src.new/$$f; done
	@if ! diff -rq $(SYN_DIR)/src $(SYN_DIR)/src.new > /dev/null 2>&1; then rm -f $(SYN_DIR)/results/asap7/gq_ptp_top/base/1_*; fi
	@rm -rf $(SYN_DIR)/src && mv $(SYN_DIR)/src.new $(SYN_DIR)/src
	@echo "synth: yosys (log in $(SYN_DIR)/logs)"
	TMPDIR=/tmp $(SYN_FLOW) synth
	@echo "synth: OpenSTA at WC and BC"
	GQ_NETLIST=$(SYN_NETLIST) GQ_SDC=$(CURDIR)/syn/constraints.sdc GQ_REPORT_DIR=$(SYN_DIR)/timing \
	  GQ_WC_LIBS="$$($(SYN_FLOW) print-WC_LIB_FILES | sed 's/^WC_LIB_FILES: //')" \
	  GQ_BC_LIBS="$$($(SYN_FLOW) print-BC_LIB_FILES | sed 's/^BC_LIB_FILES: //')" \
	  sta -no_splash -exit syn/timing.tcl > $(SYN_DIR)/timing.log 2>&1 || { tail -20 $(SYN_DIR)/timing.log; exit 1; }
	python3 syn/report.py $(SYN_DIR)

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

# Measure line, branch and cover-point coverage of the RTL over every listed test
COV_BUILD = $(BUILD)/cov

.PHONY: coverage

coverage:
	@$(MAKE) --no-print-directory sim BUILD=$(COV_BUILD) \
	  SIM_FLAGS="$(SIM_FLAGS) --coverage-line --coverage-user" \
	  TB_SRC="$(TB_ORDER) $(shell cat dv/coverage/cover.f)"
	COV_JOBS=$(JOBS) bash dv/scripts/coverage.sh $(COV_BUILD)

# Prove the formal properties with SymbiYosys, each task of each formal/*.sby as one run.
# The match store runs start first because they take longest.
FORMAL_DIR = $(BUILD)/formal
FORMAL_JOBS ?= $(JOBS)
FORMAL_SBY = $(filter formal/gq_match.sby,$(wildcard formal/*.sby)) \
  $(filter-out formal/gq_match.sby,$(wildcard formal/*.sby))

.PHONY: formal

formal:
	@rm -rf $(FORMAL_DIR) && mkdir -p $(FORMAL_DIR)
	@for f in $(FORMAL_SBY); do for t in $$(sby --dumptasks $$f); do \
	  echo "$$(basename $$f .sby) $$t"; done; done > $(FORMAL_DIR)/runs.txt
	@echo "formal: $$(wc -l < $(FORMAL_DIR)/runs.txt) runs, $(FORMAL_JOBS) at a time, in $(FORMAL_DIR)"
	@xargs -P $(FORMAL_JOBS) -L 1 bash -c 'start=$$SECONDS; \
	  sby -f -d $(FORMAL_DIR)/$$0_$$1 formal/$$0.sby $$1 > $(FORMAL_DIR)/$$0_$$1.txt 2>&1; \
	  kind="$$(sed -n "s/^mode //p" formal/$$0.sby) depth $$(sed -n "s/^depth //p" formal/$$0.sby)"; \
	  result=$$(cut -d " " -f 1 $(FORMAL_DIR)/$$0_$$1/status 2>/dev/null || echo ERROR); \
	  echo "formal: $$0 $$1 ($$kind) $$result in $$((SECONDS - start)) s"' < $(FORMAL_DIR)/runs.txt
	@pass=0; fail=0; while read -r name task; do \
	  if grep -q "^PASS" $(FORMAL_DIR)/$${name}_$$task/status 2>/dev/null; then pass=$$((pass + 1)); \
	  else fail=$$((fail + 1)); echo "formal: $$name $$task did not pass, see $(FORMAL_DIR)/$${name}_$$task.txt"; fi; \
	done < $(FORMAL_DIR)/runs.txt; \
	echo "$$pass passed, $$fail failed"; test $$fail -eq 0
