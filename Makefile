SHELL := /bin/bash
BUILD ?= build
SEED  ?= 1
JOBS  ?= $(shell nproc)

include tools/tools.mk

RTL_LIST := rtl/bhm.f
MACRO_LIST := rtl/macros.f
MACRO_MODELS := $(shell cat rtl/macros.f)
SV_SOURCES := $(shell find rtl dv include -name '*.sv' -o -name '*.svh')

# parameter sets that are shipped and linted
BUILDS := default small large
PARAMS_default :=
PARAMS_small := -GNUM_BANKS=8 -GROW_BITS=13 -GQUEUE_DEPTH=32
PARAMS_large := -GNUM_BANKS=32 -GROW_BITS=16 -GQUEUE_DEPTH=64

.PHONY: all ci lint lint-verilator lint-slang lint-format test test-unit test-top soak \
        elab mutants mutants-draw model synth perf sim clean check-tools

all: lint test elab

ci: lint elab test coverage formal mutants

# lint

lint: lint-verilator lint-slang lint-format

lint-verilator: $(addprefix lint-verilator-,$(BUILDS))

lint-verilator-%:
	@echo "verilator -Wall ($*)"
	@verilator --lint-only -Wall -Iinclude lint/verilator.vlt -f $(MACRO_LIST) -f $(RTL_LIST) \
	  --top-module bhm_top $(PARAMS_$*)

lint-slang:
	@for b in $(BUILDS); do \
	  echo "slang ($$b)"; \
	  slang -q -Iinclude -f $(MACRO_LIST) -f $(RTL_LIST) --top bhm_top $(PARAMS_$$b) || exit 1; \
	done

lint-format:
	@echo "verible format check"
	@verible-verilog-format --verify --inplace $(SV_SOURCES)

# simulation

# a run that prints more than this is cut off and fails
SIM_LOG_LIMIT := 20000000

# register offsets read from the software header, for the register tests
REGS_OFFSETS := $(BUILD)/regs/header_offsets.txt

$(REGS_OFFSETS): include/bhm_regs.h dv/unit/regs/regs_offsets.c
	@mkdir -p $(dir $@)
	@cc -std=c99 -Wall -Wextra -Werror -pedantic -Iinclude dv/unit/regs/regs_offsets.c -o $(BUILD)/regs/regs_offsets
	@$(BUILD)/regs/regs_offsets > $@

# one run, as the test runner calls it
sim: $(REGS_OFFSETS)
	@mkdir -p $(dir $(SIM_LOG))
	@set -o pipefail; $(call sim_run,$(foreach l,$(SIM_LISTS),-f $(l)),$(SIM_TOP),$(SEED),$(subst REGS_OFFSETS,$(REGS_OFFSETS),$(SIM_ARGS)) \
	  $(if $(filter +RANDOM_START,$(SIM_ARGS)),$(call sim_random_start,$(SEED),bhm_top))) 2>&1 \
	  | head -c $(SIM_LOG_LIMIT) > $(SIM_LOG)

# each row runs once, in the simulator its group column names; Verilator rows also leave coverage
RUN_ARGS = --list dv/tests.txt --build $(BUILD)/tests --jobs $(JOBS) \
  --verilator "$(COVERAGE_VERILATOR)" --verilator-optimize "$(COVERAGE_OPTIMIZE)" \
  --optimized-tops "$(COVERAGE_OPTIMIZED_TOPS)" --regs-offsets $(REGS_OFFSETS)
RUN_TESTS = python3 scripts/run_tests.py $(RUN_ARGS)

test: $(REGS_OFFSETS)
	$(RUN_TESTS) --group unit --group top --group perf

# the longest runs, outside CI
soak: $(REGS_OFFSETS)
	$(RUN_TESTS) --group soak

test-unit: $(REGS_OFFSETS)
	$(RUN_TESTS) --group unit

test-top: $(REGS_OFFSETS)
	$(RUN_TESTS) --group top

# one unit's tests, and a compile check of its RTL, as the mutant runner uses them
test-unit-%: $(REGS_OFFSETS)
	$(RUN_TESTS) --prefix unit_$*_ $(RUN_FLAGS)

build-test-unit-%: $(REGS_OFFSETS)
	$(RUN_TESTS) --prefix unit_$*_ --compile-only

# top-level tests by name prefix, for mutants that only the full design reaches
test-top-%: $(REGS_OFFSETS)
	$(RUN_TESTS) --prefix top_$* $(RUN_FLAGS)

build-test-top-%: $(REGS_OFFSETS)
	$(RUN_TESTS) --prefix top_$* --compile-only

sim-compile:
	@mkdir -p $(dir $(SIM_LOG))
	@$(call sim_compile,$(foreach l,$(SIM_LISTS),-f $(l)),$(SIM_TOP),$(SIM_ARGS)) > $(SIM_LOG) 2>&1

# the perf rows of make test, and those of the soak group
perf: $(REGS_OFFSETS)
	$(RUN_TESTS) --group perf
	$(RUN_TESTS) --group soak --prefix perf_

# elaboration

elab:
	@echo "elaborating bhm_top for synthesis"
	@$(call elab_run,$(RTL_LIST),bhm_top,$(MACRO_MODELS))

# mutants

MUTANT_UNITS ?= host_port,regs,phy_port,init,refresh,rob,sched,retention,retention_ctrl,power,replay,cbc,errlog,ecc,regs_ecc,common,channel,sched_dir,addr_map,axi_split,bresp,age_matrix,ram_1r1w,ram_sp,ecc_regs,status_regs,sweep_timer,sync,temp_filter,pkg,host_insert,bresp_lines,timing_flight,sched_flight,bresp_id

mutants:
	python3 scripts/mutants.py run --enable "$(MUTANT_UNITS)" --build $(BUILD)/mutants --jobs $(JOBS) $(MUTANT_FLAGS)

mutants-draw:
	python3 scripts/mutants.py draw

# proofs

include dv/formal/formal.mk

# protocol models, outside CI

model:
	$(MAKE) -C model

clean:
	rm -rf $(BUILD)

check-tools:
	@$(check_tools)

# synthesis of one block at the slow corner: make synth SYNTH_TOP=bhm_host_port
SYNTH_TOP ?= bhm_top
SYNTH_PARAMS ?=

synth:
	@mkdir -p $(BUILD)/synth/$(SYNTH_TOP)
	$(call synth_run,$(SYNTH_TOP),$(RTL_LIST),syn/bhm.sdc,$(BUILD)/synth/$(SYNTH_TOP),$(SYNTH_PARAMS)) \
	  > $(BUILD)/synth/$(SYNTH_TOP)/synth.log 2>&1 || { tail -n 30 $(BUILD)/synth/$(SYNTH_TOP)/synth.log; exit 1; }
	@grep -i -E "slack|area|cells" $(BUILD)/synth/$(SYNTH_TOP)/synth.log | head -n 20

include dv/coverage.mk

# layout, outside CI

include pnr/pnr.mk

# the synthesized netlist of the whole design in one top-level test, outside CI
GATE_NETLIST ?= $(BUILD)/synth/bhm_top/bhm_top.v
GATE_TEST ?= ret_mode_message
GATE_CELLS := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PHONY: gate
gate: $(REGS_OFFSETS)
	@test -f $(GATE_NETLIST) || { echo "no netlist $(GATE_NETLIST): run make synth SYNTH_TOP=bhm_top"; exit 1; }
	@mkdir -p $(BUILD)/gate
	@sed 's/^module bhm_top\b/module bhm_top_netlist/' $(GATE_NETLIST) > $(BUILD)/gate/bhm_top_netlist.v
	@grep -q '^module bhm_top_netlist' $(BUILD)/gate/bhm_top_netlist.v
	$(call gate_sim_run,-f $(MACRO_LIST) rtl/bhm_pkg.sv rtl/bhm_ecc_pkg.sv $(GATE_CELLS) $(BUILD)/gate/bhm_top_netlist.v \
	  dv/gate/bhm_top_gate.sv -f dv/tb/dev_model.f -f dv/tb/tb.f,tb_top,$(SEED),+TEST=$(GATE_TEST) +SEED=$(SEED)) \
	  > $(BUILD)/gate/$(GATE_TEST).log 2>&1 || { tail -n 20 $(BUILD)/gate/$(GATE_TEST).log; exit 1; }
	@grep -q "TEST $(GATE_TEST) PASSED" $(BUILD)/gate/$(GATE_TEST).log || { tail -n 20 $(BUILD)/gate/$(GATE_TEST).log; exit 1; }
	@grep "TEST $(GATE_TEST) PASSED" $(BUILD)/gate/$(GATE_TEST).log
