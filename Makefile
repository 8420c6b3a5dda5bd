# ============================================================================
# Makefile
# Lint, test and elaboration targets
# ============================================================================

PYTHON      ?= python3
BUILD       ?= build
TEST_JOBS   ?= 4
FILELIST    := rtl/ivm_top.f
TOP         := ivm_top

CFG_FULL    := 192'h000000400000001000000008000000440000000600000030
CFG_LAYOUT  := 192'h000000100000000400000008000000440000000200000030
PRESETS     := FULL LAYOUT

VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys

.PHONY: all ci lint test test-long elab mutants formal tables clean

all: ci

ci: lint test elab mutants

# ----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on each preset of the shipped build
# ----------------------------------------------------------------------------

lint:
	@mkdir -p $(BUILD)/lint
	@for preset in $(PRESETS); do \
	  if [ $$preset = FULL ]; then cfg="$(CFG_FULL)"; else cfg="$(CFG_LAYOUT)"; fi; \
	  echo "lint: verilator $$preset"; \
	  $(VERILATOR) --lint-only -Wall -Irtl -F $(FILELIST) --top-module $(TOP) \
	    "-GCFG=$$cfg" > $(BUILD)/lint/verilator_$$preset.log 2>&1 \
	    || { cat $(BUILD)/lint/verilator_$$preset.log; exit 1; }; \
	  echo "lint: slang $$preset"; \
	  $(SLANG) -F $(FILELIST) --top $(TOP) -G "CFG=$$cfg" \
	    > $(BUILD)/lint/slang_$$preset.log 2>&1 \
	    || { cat $(BUILD)/lint/slang_$$preset.log; exit 1; }; \
	  grep -q "0 errors, 0 warnings" $(BUILD)/lint/slang_$$preset.log \
	    || { cat $(BUILD)/lint/slang_$$preset.log; exit 1; }; \
	done

# ----------------------------------------------------------------------------
# Tests: cocotb on Verilator
# ----------------------------------------------------------------------------

test:
	$(PYTHON) -m pytest -q -ra -n $(TEST_JOBS) --dist loadfile -m "not long" dv/tests

# Further random seeds, outside CI
test-long:
	$(PYTHON) -m pytest -q -ra -n $(TEST_JOBS) --dist loadfile -m long dv/tests

# ----------------------------------------------------------------------------
# Elaboration: Yosys reads the whole design
# ----------------------------------------------------------------------------

elab:
	@mkdir -p $(BUILD)/elab
	@for preset in $(PRESETS); do \
	  if [ $$preset = FULL ]; then cfg="$(CFG_FULL)"; else cfg="$(CFG_LAYOUT)"; fi; \
	  echo "elab: yosys $$preset"; \
	  TMPDIR=/tmp $(YOSYS) -q -l $(BUILD)/elab/yosys_$$preset.log \
	    -p "read_slang -D SYNTHESIS -F $(FILELIST) --top $(TOP) -G CFG=$$cfg; \
	        hierarchy -check -top $(TOP); proc; opt_clean; check; \
	        tee -o $(BUILD)/elab/latches_$$preset.txt select -list t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr" \
	    > /dev/null 2>&1; \
	  $(PYTHON) syn/elab_check.py $(BUILD)/elab/yosys_$$preset.log \
	    $(BUILD)/elab/latches_$$preset.txt || exit 1; \
	done

# ----------------------------------------------------------------------------
# Mutants: deliberate one-line faults on copies of rtl
# ----------------------------------------------------------------------------

mutants:
	$(PYTHON) dv/mutants/run.py

# ----------------------------------------------------------------------------
# Formal: bounded proof of the job sequencer
# ----------------------------------------------------------------------------

formal:
	@mkdir -p $(BUILD)/formal
	cd formal && sby -f -d ../$(BUILD)/formal/job_seq ivm_job_seq.sby bmc

# ----------------------------------------------------------------------------
# Generated constant tables
# ----------------------------------------------------------------------------

tables:
	$(PYTHON) rtl/gen/gen_rsqrt_table.py > rtl/ivm_rsqrt_table.sv
	$(PYTHON) rtl/gen/ivm_apply_log_table.py

clean:
	rm -rf $(BUILD)

# ----------------------------------------------------------------------------
# Synthesis and timing through the OpenROAD flow, outside CI
# ----------------------------------------------------------------------------

include syn/synth.mk
