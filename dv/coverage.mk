# line and branch coverage of the design in Verilator

COVERAGE_CCACHE := $(shell command -v ccache)

# every build compiles Verilator's runtime library again, so later builds take those objects
# from a cache in the build folder
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

# Registers start from the row's seed when a row asks for a random start, and from zero
# otherwise. The merge of duplicate logic is off, because it took most of the verilation time of
# the testbenches with many inlined tasks and left their C++ unchanged.
COVERAGE_VERILATOR := verilator --binary --timing --assert --coverage-line --coverage-user \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  --timescale 1ns/1ps -Iinclude --unroll-count 4 -fno-dedup -j 2 \
  --MAKEFLAGS 'OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 $(if $(COVERAGE_CCACHE),OBJCACHE=$(COVERAGE_CCACHE))'

# Testbenches are compiled without C++ optimization, which builds them in less than half the
# CPU time and runs them up to five times slower. Those with runs of a minute or more are
# optimized.
COVERAGE_OPTIMIZE := --MAKEFLAGS 'OPT_FAST=-O1 OPT_GLOBAL=-O1'
COVERAGE_OPTIMIZED_TOPS := tb_sched tb_refresh tb_errlog tb_timing tb_cbc

COVERAGE_FLAGS = --waivers dv/coverage_waivers.tsv --out $(BUILD)/coverage

.PHONY: coverage coverage-top coverage-summary

# every row that runs in Verilator, the few top-level rows marked so among them, with the runs
# of the last make test where the sources are unchanged
coverage: $(REGS_OFFSETS)
	python3 scripts/coverage.py $(RUN_ARGS) $(COVERAGE_FLAGS)

# the same with the top-level rows of dv/coverage_rows.txt, outside CI, because their runs in
# Verilator take about half an hour of CPU time
coverage-top: $(REGS_OFFSETS)
	python3 scripts/coverage.py $(RUN_ARGS) $(COVERAGE_FLAGS) --rows dv/coverage_rows.txt

# tb_top is optimized for this target alone, where its many runs repay the longer build
coverage-top: COVERAGE_OPTIMIZED_TOPS += tb_top

# summary and annotation again from the merged data, after the exclusions change
coverage-summary:
	python3 scripts/coverage.py $(COVERAGE_FLAGS) --summary-only
