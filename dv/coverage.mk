# line and branch coverage of the design in Verilator, outside CI

COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_BUILD_JOBS ?= 2
COVERAGE_CCACHE := $(shell command -v ccache)

# registers start from the row's seed when a row asks for a random start, and from zero otherwise
COVERAGE_VERILATOR := verilator --binary --timing --assert --coverage-line --coverage-user \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  --timescale 1ns/1ps -Iinclude --unroll-count 4 -j 2 \
  --MAKEFLAGS 'OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 $(if $(COVERAGE_CCACHE),OBJCACHE=$(COVERAGE_CCACHE))'

.PHONY: coverage coverage-summary

coverage: $(REGS_OFFSETS)
	python3 scripts/coverage.py --list dv/tests.txt --rows dv/coverage_rows.txt \
	  --waivers dv/coverage_waivers.tsv --build $(COVERAGE_BUILD) --jobs $(JOBS) --build-jobs $(COVERAGE_BUILD_JOBS) \
	  --verilator "$(COVERAGE_VERILATOR)" --regs-offsets $(REGS_OFFSETS)

# summary and annotation again from the merged data, after the exclusions change
coverage-summary:
	python3 scripts/coverage.py --waivers dv/coverage_waivers.tsv --build $(COVERAGE_BUILD) \
	  --verilator "$(COVERAGE_VERILATOR)" --regs-offsets $(REGS_OFFSETS) --summary-only
