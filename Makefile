# ============================================================================
# Makefile
# Lint, test and elaboration targets
# ============================================================================

PYTHON      ?= python3
BUILD       ?= build
JOBS        ?= $(shell nproc)
TEST_JOBS   ?= $(JOBS)
TESTS       ?= dv/tests
TOPS        := ivm_top ivm_top_weights

CFG_FULL    := 192'h000000400000001000000008000000440000000600000030
CFG_LAYOUT  := 192'h000000100000000400000008000000440000000200000030
PRESETS     := FULL LAYOUT

VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
VERIBLE     ?= verible-verilog-format
RTL_SOURCES  = $(wildcard rtl/*.sv)

# Object cache of every Verilator build, tests and mutant rows alike
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

.PHONY: all ci lint format test test-long test-full-slot coverage coverage-report durations elab mutants mutants-ci formal accuracy accuracy-tail tables clean

all: ci

# The coverage run is also the pass/fail run of the tests, so make ci does
# not run make test a second time. It comes before mutants, whose kills mean
# nothing unless the tests pass on the unchanged RTL. The whole table runs
# last, so its counts close the log.
ci:
	@for target in lint elab coverage formal mutants; do \
	  started=$$(date +%s); \
	  $(MAKE) --no-print-directory $$target || exit 1; \
	  echo "ci: make $$target took $$(( $$(date +%s) - started )) s"; \
	done

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each preset of each shipped build
# ----------------------------------------------------------------------------

lint:
	@mkdir -p $(BUILD)/lint
	@for top in $(TOPS); do for preset in $(PRESETS); do \
	  if [ $$preset = FULL ]; then cfg="$(CFG_FULL)"; else cfg="$(CFG_LAYOUT)"; fi; \
	  log=$(BUILD)/lint/$${top}_$$preset; \
	  echo "lint: verilator $$top $$preset"; \
	  $(VERILATOR) --lint-only -Wall -Irtl -F rtl/$$top.f --top-module $$top \
	    "-GCFG=$$cfg" > $${log}_verilator.log 2>&1 \
	    || { cat $${log}_verilator.log; exit 1; }; \
	  echo "lint: slang $$top $$preset"; \
	  $(SLANG) -F rtl/$$top.f --top $$top -G "CFG=$$cfg" \
	    > $${log}_slang.log 2>&1 \
	    || { cat $${log}_slang.log; exit 1; }; \
	  grep -q "0 errors, 0 warnings" $${log}_slang.log \
	    || { cat $${log}_slang.log; exit 1; }; \
	done; done
	@echo "lint: verible format"
	@command -v $(VERIBLE) > /dev/null || { echo "lint: $(VERIBLE) not found"; exit 1; }
	@unformatted=""; for file in $(RTL_SOURCES); do \
	  $(VERIBLE) --flagfile=verible.flags --verify $$file > /dev/null 2>&1 \
	    || unformatted="$$unformatted $$file"; \
	done; \
	if [ -n "$$unformatted" ]; then echo "lint: run make format on:$$unformatted"; exit 1; fi

# The flags keep the aligned columns of the house style
format:
	$(VERIBLE) --flagfile=verible.flags --inplace $(RTL_SOURCES)

# ----------------------------------------------------------------------------
# Tests: cocotb on Verilator
# ----------------------------------------------------------------------------

# TESTS narrows the run to some files or test ids
test:
	$(PYTHON) -m pytest -q -ra -n $(TEST_JOBS) --dist loadgroup -m "not long" $(TESTS)

# Further random seeds, outside CI
test-long:
	$(PYTHON) -m pytest -q -ra -n $(TEST_JOBS) --dist loadgroup -m long dv/tests

# Three slots of 68 groups with 8 nulls and both streams at the full-band
# rate, outside CI because of its length
test-full-slot:
	$(PYTHON) -m pytest -q -ra -s dv/tests/top_null/full_slot.py

# ----------------------------------------------------------------------------
# Coverage: line, branch, toggle and cover points over the tests of make test
# ----------------------------------------------------------------------------

COV_BUILD   := $(BUILD)/coverage
COV_JOBS    ?= $(TEST_JOBS)
COV_REPORT  := $(COV_BUILD)/report
COVERAGE_TOOL ?= verilator_coverage

# A failing test fails the target, but only after the report is written, so
# that the figures of the run are kept
coverage:
	@command -v $(COVERAGE_TOOL) > /dev/null || { echo "coverage: $(COVERAGE_TOOL) not found"; exit 1; }
	rm -rf $(COV_BUILD)/coverage-data $(COV_REPORT) $(COV_BUILD)/sim/times.log
	@mkdir -p $(COV_REPORT)
	@uptime > $(COV_REPORT)/load.txt
	IVM_COVERAGE=1 IVM_BUILD_DIR=$(abspath $(COV_BUILD)) $(PYTHON) -m pytest -q -ra \
	  -n $(COV_JOBS) --dist loadgroup --durations=15 -m "not long" $(TESTS) \
	  > $(COV_REPORT)/pytest.log 2>&1; \
	  echo $$? > $(COV_REPORT)/pytest.status; uptime >> $(COV_REPORT)/load.txt
	@if grep -q 'slowest .* durations' $(COV_REPORT)/pytest.log; then \
	  sed -n '/slowest .* durations/,$$p' $(COV_REPORT)/pytest.log; \
	else tail -n 30 $(COV_REPORT)/pytest.log; fi
	@failed=0; \
	$(MAKE) --no-print-directory coverage-report || failed=1; \
	if [ "$$(cat $(COV_REPORT)/pytest.status)" != 0 ]; then \
	  echo "coverage: tests failed (pytest exit $$(cat $(COV_REPORT)/pytest.status)), see $(COV_REPORT)/pytest.log"; \
	  failed=1; \
	fi; \
	exit $$failed

# Run order of the test files, from the CPU times of the last coverage run
durations:
	$(PYTHON) dv/common/durations.py $(COV_BUILD)/sim/times.log dv/tests/durations.csv

# Merge and report the data of the last coverage run
coverage-report:
	@ls $(COV_BUILD)/coverage-data/*.dat > /dev/null 2>&1 || { echo "coverage: no coverage data"; exit 1; }
	@mkdir -p $(COV_REPORT)
	$(COVERAGE_TOOL) --write $(COV_REPORT)/merged.dat $(COV_BUILD)/coverage-data/*.dat
	@for type in line branch toggle; do \
	  $(COVERAGE_TOOL) --filter-type $$type --write-info $(COV_REPORT)/$$type.info \
	    $(COV_REPORT)/merged.dat || exit 1; \
	done
	$(PYTHON) dv/coverage/report.py --rtl rtl --covers dv/coverage --info $(COV_REPORT) \
	  --exclusions dv/coverage/exclusions.txt --out $(COV_REPORT)/summary.txt

# ----------------------------------------------------------------------------
# Accuracy: sweeps against float64, outside CI
# ----------------------------------------------------------------------------

accuracy:
	IVM_SWEEP=full $(PYTHON) -m pytest -q -ra dv/tests/engine/test_accuracy.py
	@echo "accuracy: reported points outside the stated class"
	@cat $(or $(IVM_BUILD_DIR),$(CURDIR)/build)/sim/accuracy_full_reported.txt

# The transaction model alone on 3,036 groups of the class, one process per job
accuracy-tail:
	IVM_TAIL_JOBS=$(TEST_JOBS) $(PYTHON) -m pytest -q -ra -s --tb=short dv/tests/engine/accuracy_tail.py

# ----------------------------------------------------------------------------
# Elaboration: Yosys reads the whole design
# ----------------------------------------------------------------------------

# read_slang flattens the design, so the latches of ivm_clock_gate are told
# apart by their source file rather than by their instance path. The reset
# nets are checked at the layout preset only, because the netlist of the full
# preset takes a minute to write and the reset wiring does not depend on it.
elab:
	@mkdir -p $(BUILD)/elab
	@for top in $(TOPS); do for preset in $(PRESETS); do \
	  if [ $$preset = FULL ]; then cfg="$(CFG_FULL)"; else cfg="$(CFG_LAYOUT)"; fi; \
	  log=$(BUILD)/elab/$${top}_$$preset; \
	  json=""; if [ $$preset = LAYOUT ]; then json="write_json $${log}.json"; fi; \
	  echo "elab: yosys $$top $$preset"; \
	  rm -f $${log}_latches.txt $${log}_gate_latches.txt $${log}.json; \
	  TMPDIR=/tmp $(YOSYS) -q -l $${log}_yosys.log \
	    -p "read_slang -D SYNTHESIS -F rtl/$$top.f --top $$top -G CFG=$$cfg; \
	        hierarchy -check -top $$top; proc; opt_clean; check; \
	        tee -o $${log}_latches.txt select -list t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr; \
	        tee -o $${log}_gate_latches.txt select -list t:\$$dlatch a:src=*ivm_clock_gate.sv:* %i; \
	        $$json" \
	    > /dev/null 2>&1; \
	  $(PYTHON) syn/elab_check.py $${log}_yosys.log $${log}_latches.txt \
	    $${log}_gate_latches.txt || exit 1; \
	  if [ $$preset = LAYOUT ]; then \
	    $(PYTHON) syn/reset_check.py $${log}.json || exit 1; rm -f $${log}.json; \
	  fi; \
	done; done

# ----------------------------------------------------------------------------
# Mutants: deliberate one-line faults on copies of rtl
# ----------------------------------------------------------------------------

MUTANT_JOBS ?= $(JOBS)
MUTANT_ROWS ?=

# Every row. MUTANT_ROWS narrows either target to some row ids.
mutants:
	MUTANT_JOBS=$(MUTANT_JOBS) $(PYTHON) dv/mutants/run.py --work $(BUILD)/mutants $(MUTANT_ROWS)

# The quick set of the ci column, for development
mutants-ci:
	MUTANT_JOBS=$(MUTANT_JOBS) $(PYTHON) dv/mutants/run.py --ci --work $(BUILD)/mutants $(MUTANT_ROWS)

# ----------------------------------------------------------------------------
# Formal: SymbiYosys proofs, bounded checks and covers
# ----------------------------------------------------------------------------

# Two tasks at a time. An undecided proof or an unreached cover fails.
formal:
	$(PYTHON) formal/run_formal.py $(BUILD)/formal

# ----------------------------------------------------------------------------
# Generated constant tables
# ----------------------------------------------------------------------------

tables:
	$(PYTHON) rtl/gen/gen_rsqrt_table.py > rtl/ivm_rsqrt_table.sv
	$(PYTHON) rtl/gen/ivm_apply_log_table.py
	$(VERIBLE) --flagfile=verible.flags --inplace rtl/ivm_rsqrt_table.sv rtl/ivm_apply_log_table.sv

clean:
	rm -rf $(BUILD)

# ----------------------------------------------------------------------------
# Synthesis and timing through the OpenROAD flow, outside CI
# ----------------------------------------------------------------------------

include syn/synth.mk
include syn/pnr.mk

# ----------------------------------------------------------------------------
# Gate-level test and reset check of a synthesized top, outside CI
# ----------------------------------------------------------------------------

include syn/gls.mk
