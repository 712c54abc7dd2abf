SHELL := /bin/bash
.SHELLFLAGS := -euo pipefail -c
.DEFAULT_GOAL := ci

BUILD := build
JOBS ?= 4
MUTANT_JOBS ?= $(JOBS)
MUTANT_LIMIT ?= 3600
TESTS ?=
COVERAGE ?=
CACHE ?= $(abspath $(BUILD)/ccache)
UNITS ?=
ROWS ?=

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format

MODELS_F := dv/models.f
SHARED_SV := rtl/pkg/bt_pkg.sv $(wildcard rtl/if/*.sv)
FORMAT_SV = $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)

.PHONY: ci lint elab test regress model format format-check coverage formal mutants equiv synth \
  synth-flow synth-timing pnr clean

# The tests of make ci run once, on builds with coverage, and coverage then only merges their
# files. make runs the targets in this order, so ci must not be run with -j (JOBS sets the
# parallelism inside each target).
ci: COVERAGE := 1
ci: lint elab test formal coverage mutants

# LINT
lint:
	@rm -rf $(BUILD)/lint
	@mkdir -p $(BUILD)/lint
	@python3 scripts/mutants.py check
	@scripts/units.sh $(UNITS) > $(BUILD)/lint/units.txt
	@failed=0; count=0; \
	if ! $(SLANG) --lint-only -Werror $(SHARED_SV) > $(BUILD)/lint/shared.log 2>&1; then \
	  echo "lint  shared definitions FAIL"; cat $(BUILD)/lint/shared.log; failed=$$((failed + 1)); \
	fi; \
	while read -r top flist; do \
	  dir=$(BUILD)/lint/$$top; mkdir -p $$dir; count=$$((count + 1)); \
	  python3 scripts/flist.py $$flist $(MODELS_F) > $$dir/files.f; \
	  verilator=ok; slang=ok; \
	  $(VERILATOR) --lint-only -Wall --top-module $$top syn/lint_waivers.vlt -f $$dir/files.f \
	    > $$dir/verilator.log 2>&1 || verilator=FAIL; \
	  $(SLANG) --top $$top -Weverything -Werror -f syn/slang_waivers -f $$dir/files.f \
	    > $$dir/slang.log 2>&1 || slang=FAIL; \
	  printf 'lint  %-28s verilator %-4s  slang %s\n' $$top $$verilator $$slang; \
	  if [[ $$verilator$$slang != okok ]]; then \
	    failed=$$((failed + 1)); \
	    [[ $$verilator == ok ]] || head -n 40 $$dir/verilator.log; \
	    [[ $$slang == ok ]] || head -n 40 $$dir/slang.log; \
	  fi; \
	done < $(BUILD)/lint/units.txt; \
	echo "lint: $$count units and the shared definitions, $$failed failed"; \
	[[ $$failed -eq 0 ]]

# ELABORATION
elab:
	@rm -rf $(BUILD)/elab
	@mkdir -p $(BUILD)/elab
	@scripts/units.sh $(UNITS) > $(BUILD)/elab/units.txt
	@failed=0; count=0; \
	while read -r top flist; do \
	  dir=$(BUILD)/elab/$$top; mkdir -p $$dir; count=$$((count + 1)); \
	  python3 scripts/flist.py $$flist syn/elab_models.f > $$dir/files.f; \
	  if ELAB_TOP=$$top ELAB_FLIST=$$dir/files.f $(YOSYS) -q -l $$dir/yosys.log -c syn/elab.tcl \
	    > /dev/null 2>&1; then \
	    printf 'elab  %-28s ok\n' $$top; \
	  else \
	    printf 'elab  %-28s FAIL\n' $$top; failed=$$((failed + 1)); \
	    grep -B2 -A8 -m 5 -E 'ERROR|[Ee]rror:' $$dir/yosys.log || tail -n 20 $$dir/yosys.log; \
	  fi; \
	done < $(BUILD)/elab/units.txt; \
	echo "elab: $$count units, $$failed failed"; \
	[[ $$failed -eq 0 ]]

# SIMULATION
COVERAGE_FLAG = $(if $(filter 1,$(COVERAGE)),--coverage)

test:
	@mkdir -p $(BUILD)/test
	@python3 scripts/run_tests.py --tests dv/tests.txt --other dv/regress.txt \
	  --known dv/known_issues.txt --build $(BUILD)/test --jobs $(JOBS) --select "$(TESTS)" \
	  --cache $(CACHE) $(COVERAGE_FLAG)

# Long tests run before each release, outside CI.
regress:
	@mkdir -p $(BUILD)/regress
	@python3 scripts/run_tests.py --tests dv/regress.txt --other dv/tests.txt \
	  --known dv/known_issues.txt --build $(BUILD)/regress --jobs $(JOBS) --select "$(TESTS)" \
	  --cache $(CACHE)

# COVERAGE
# With COVERAGE=1 (as in make ci) the tests have already run on instrumented builds, so only the
# report is made. Otherwise the tests run first. TESTS measures a subset.
coverage:
	@if [[ "$(COVERAGE)" != 1 ]]; then \
	  $(MAKE) --no-print-directory test COVERAGE=1 || true; \
	fi
	@python3 scripts/coverage.py --tests dv/tests.txt --select "$(TESTS)" \
	  --manifest $(BUILD)/test/coverage_files.txt --known dv/known_issues.txt \
	  --build $(BUILD)/coverage

# PROTOCOL MODELS
model:
	@if [[ ! -f model/run.sh ]]; then echo "model: model/run.sh is missing"; exit 1; fi
	@mkdir -p $(BUILD)/model
	@BUILD_DIR=$(abspath $(BUILD)/model) bash model/run.sh

# FORMATTING
format:
	@$(VERIBLE_FORMAT) --inplace $(FORMAT_SV)
	@echo "format: $(words $(FORMAT_SV)) files"

format-check:
	@failed=0; \
	for file in $(FORMAT_SV); do \
	  $(VERIBLE_FORMAT) --verify $$file > /dev/null 2>&1 || { echo "needs formatting: $$file"; failed=$$((failed + 1)); }; \
	done; \
	echo "format-check: $(words $(FORMAT_SV)) files, $$failed need formatting"; \
	[[ $$failed -eq 0 ]]

# MUTANTS
# Each row of dv/mutants.tsv is applied to a copy of the tree and run against its test or proof.
# Mutant builds take the flags of make test (with coverage in make ci), so that every C++ file a
# row leaves unchanged comes from the compiler cache. ROWS picks rows.
mutants:
	@python3 scripts/mutants.py check
	@mkdir -p $(BUILD)/mutants
	@python3 scripts/mutants.py run --build $(abspath $(BUILD)/mutants) --jobs $(MUTANT_JOBS) \
	  --limit $(MUTANT_LIMIT) --cache $(CACHE) --reference $(abspath $(BUILD)/test) $(COVERAGE_FLAG) $(ROWS)

# EQUIVALENCE PROOFS
# eqy proves surviving mutants equivalent to the design, one row at a time. ROWS picks rows, and
# by default every row whose waiver begins with "equivalent:" is proved again, as make mutants
# also does.
equiv:
	@mkdir -p $(BUILD)/equiv
	@python3 scripts/equiv.py --build $(abspath $(BUILD)/equiv) $(ROWS)

# FLOWS IN THEIR OWN FILES
include syn/synth.mk syn/pnr.mk dv/formal/formal.mk

clean:
	rm -rf $(BUILD)/lint $(BUILD)/elab $(BUILD)/test $(BUILD)/regress $(BUILD)/coverage \
	  $(BUILD)/model $(BUILD)/mutants $(BUILD)/ccache
