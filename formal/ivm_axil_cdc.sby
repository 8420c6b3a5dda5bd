# ============================================================================
# ivm_axil_cdc.sby
# Register bridge under asynchronous bus resets
# ============================================================================

[tasks]
prove_access proof
prove_answer proof
bmc_fields
cover

[options]
proof: mode prove
proof: timeout 1800
bmc_fields: mode bmc
bmc_fields: depth 48
cover: mode cover
cover: depth 110
multiclock on

[engines]
proof: abc pdr
bmc_fields: smtbmc yices
cover: smtbmc yices

[script]
proof: read_slang -U SYNTHESIS -D FORMAL ivm_pkg.sv ivm_sync.sv ivm_reset_sync.sv ivm_axil_cdc_formal.sv ivm_axil_cdc_env.sv --top ivm_axil_cdc_env --best-effort-hierarchy
bmc_fields: read_slang -U SYNTHESIS -D FORMAL ivm_pkg.sv ivm_sync.sv ivm_reset_sync.sv ivm_axil_cdc_formal.sv ivm_axil_cdc_env.sv --top ivm_axil_cdc_env --best-effort-hierarchy
cover: read_slang -U SYNTHESIS -D FORMAL -D COVER ivm_pkg.sv ivm_sync.sv ivm_reset_sync.sv ivm_axil_cdc_formal.sv ivm_axil_cdc_env.sv --top ivm_axil_cdc_env --best-effort-hierarchy
read_verilog -formal ivm_axil_cdc_clocks.v
hierarchy -top ivm_axil_cdc_clocks
proc
select -set bridge ivm_axil_cdc$* ivm_sync$* ivm_reset_sync$*
select -assert-none @bridge t:$*ff* %i t:$dff t:$aldff %u %d
techmap -max_iter 1 -map ivm_late_sample.v @bridge
select -assert-min 1 @bridge t:$ff %i
prep -top ivm_axil_cdc_clocks
prove_access: chformal -remove n:*answer_* n:*ready_bound* n:*access_write* n:*access_read*
prove_answer: chformal -remove n:*access_*
bmc_fields: chformal -remove n:*answer_* n:*ready_bound* n:*access_single* n:*access_cut*
flatten
splitcells
opt_clean -purge

[files]
../rtl/ivm_pkg.sv
../rtl/ivm_sync.sv
../rtl/ivm_reset_sync.sv
../rtl/ivm_axil_cdc.sv
ivm_axil_cdc_formal.sv
ivm_axil_cdc_env.sv
ivm_axil_cdc_clocks.v
ivm_late_sample.v
