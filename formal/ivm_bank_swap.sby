# ============================================================================
# ivm_bank_swap.sby
# Bank properties of the weight store and the apply loader
# ============================================================================

[tasks]
prove_store store
bmc_store store
prove_loader loader
cover_store store
cover_loader loader

[options]
prove_store: mode prove
prove_loader: mode prove
prove_store: timeout 600
prove_loader: timeout 600
bmc_store: mode bmc
bmc_store: depth 8
cover_store: mode cover
cover_store: depth 12
cover_loader: mode cover
cover_loader: depth 30

[engines]
prove_store: abc pdr
prove_loader: abc pdr
bmc_store: smtbmc yices
cover_store: smtbmc yices
cover_loader: smtbmc yices

[script]
store: read_slang -U SYNTHESIS -D FORMAL ivm_pkg.sv ivm_ram_1rw_formal.sv ivm_weight_store.sv ivm_weight_store_env.sv --top ivm_weight_store_env
loader: read_slang -U SYNTHESIS -D FORMAL ivm_pkg.sv ivm_apply_loader.sv ivm_apply_loader_env.sv --top ivm_apply_loader_env
store: prep -top ivm_weight_store_env
loader: prep -top ivm_apply_loader_env
prove_store: chformal -remove n:*gain_carry* n:*error_carry* n:*sum_bound* n:*free_read*
bmc_store: chformal -remove n:*sum_bound* n:*free_read*

[files]
../rtl/ivm_pkg.sv
../rtl/ivm_weight_store.sv
../rtl/ivm_apply_loader.sv
ivm_ram_1rw_formal.sv
ivm_weight_store_env.sv
ivm_apply_loader_env.sv
