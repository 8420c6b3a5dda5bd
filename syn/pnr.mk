# ============================================================================
# pnr.mk
# Layout of each unit through the OpenROAD flow
# ============================================================================

PNR_WORK    := $(abspath $(or $(BUILD),build)/pnr)
PNR_PRESET  ?= LAYOUT
PNR_CORES   ?= 4
PNR_PIECES  := syn/pnr_pieces.csv
PNR_UNITS   ?= $(shell awk -F, '$$2 == "yes" {print $$1}' $(PNR_PIECES))
PNR_TMP     ?= /tmp/ivm_pnr
PNR_ENV     := TMPDIR=$(PNR_TMP) TERM=xterm
PNR_FLOW     = $(PNR_ENV) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(PNR_WORK) NUM_CORES=$(PNR_CORES) \
               PRESET=$(PNR_PRESET)

.PHONY: pnr pnr-report

# Every unit is laid out even when one fails, and the summary then fails
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; \
	done; \
	$(MAKE) --no-print-directory pnr-report || status=1; \
	exit $$status

pnr-report:
	$(PYTHON) syn/pnr_report.py --work $(PNR_WORK) --preset $(PNR_PRESET) \
	  --pieces $(PNR_PIECES) $(PNR_UNITS)

# ----------------------------------------------------------------------------
# One unit: the whole flow, then per-corner figures from the routed design
# ----------------------------------------------------------------------------

pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_TMP)
	$(PNR_FLOW) UNIT=$* finish
	$(PNR_FLOW) UNIT=$* RUN_SCRIPT=$(abspath syn/pnr_corners.tcl) \
	  RUN_LOG_NAME_STEM=6_corners run > /dev/null
