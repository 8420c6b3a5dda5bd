# ============================================================================
# synth.mk
# Synthesis and slow-corner timing through the OpenROAD flow
# ============================================================================

OPENROAD    ?= openroad
SYN_WORK    := $(abspath $(or $(BUILD),build)/syn)
SYN_CONFIG  := $(abspath syn/config.mk)
SYN_CORES   ?= 4

# Full-size top level for make synth, and the units for make synth-units
SYN_PRESET  ?= FULL
UNIT_PRESET ?= LAYOUT
SYN_UNITS   := ivm_axil_cdc ivm_regs ivm_job_seq ivm_chan_ingest ivm_weight_store \
               ivm_apply_array ivm_vec_engine ivm_gram ivm_load ivm_solve ivm_weight_engine \
               ivm_axi_master ivm_top_weights

# Every unit that fits in memory at the full preset, and the repeated slices
# of the two arrays: one apply column with its uplink tree, the downlink
# output trees over all columns, and the vector engine slice of syn/slices.
# The handshake slice of syn/slices times the vector operation handshake of
# the weight engine, which no unit holds whole.
SYN_FULL_UNITS := ivm_axil_cdc ivm_regs ivm_job_seq ivm_chan_ingest ivm_power_mgr \
                  ivm_weight_store ivm_orth ivm_proj ivm_gram ivm_load ivm_chol ivm_solve \
                  ivm_rsqrt ivm_axi_master ivm_apply_front ivm_apply_loader ivm_apply_issue \
                  ivm_apply_scale ivm_apply_sinr ivm_apply_dl_out ivm_apply_ul_out \
                  ivm_apply_column ivm_vec_slice ivm_vop_issue_slice

# ABC hangs when TERM is unset and TMPDIR is long
SYN_TMP     ?= /tmp/ivm_syn
SYN_ENV     := TMPDIR=$(SYN_TMP) TERM=xterm

.PHONY: synth synth-units synth-full-units

synth:
	@$(MAKE) --no-print-directory synth-ivm_top PRESET=$(SYN_PRESET)
	@$(MAKE) --no-print-directory synth-ivm_top_weights PRESET=$(SYN_PRESET)

synth-units:
	@for unit in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory synth-$$unit PRESET=$(UNIT_PRESET) || exit 1; \
	done

synth-full-units:
	@for unit in $(SYN_FULL_UNITS); do \
	  $(MAKE) --no-print-directory synth-$$unit PRESET=FULL || exit 1; \
	done

# ----------------------------------------------------------------------------
# One design: the flow's synth step, then OpenSTA at the slow corner
# ----------------------------------------------------------------------------

synth-%: RUN_PRESET = $(or $(PRESET),$(SYN_PRESET))
synth-%:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYN_TMP)
	$(SYN_ENV) $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(SYN_CONFIG) WORK_HOME=$(SYN_WORK) NUM_CORES=$(SYN_CORES) \
	  UNIT=$* PRESET=$(RUN_PRESET) synth
	$(SYN_ENV) DESIGN_NAME=$* SDC_FILE=$(abspath syn/constraints.sdc) \
	  NETLIST=$(SYN_WORK)/results/asap7/$*/$(RUN_PRESET)/1_2_yosys.v \
	  REPORT_DIR=$(SYN_WORK)/timing/$*/$(RUN_PRESET) \
	  $(OPENROAD) -no_init -exit syn/timing.tcl \
	  > $(SYN_WORK)/timing_$*_$(RUN_PRESET).log 2>&1 \
	  || { tail -20 $(SYN_WORK)/timing_$*_$(RUN_PRESET).log; exit 1; }
	@cat $(SYN_WORK)/timing/$*/$(RUN_PRESET)/summary.txt
