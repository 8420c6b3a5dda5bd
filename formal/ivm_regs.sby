# ============================================================================
# ivm_regs.sby
# Error log, counters, queue-full push and calibration
# ============================================================================

[tasks]
prove_inline inline proof
prove_weights weights proof
cover_inline inline
cover_weights weights
cover_queue inline
cover_limits inline

[options]
proof: mode prove
proof: depth 5
proof: timeout 900
cover_inline: mode cover
cover_weights: mode cover
cover_queue: mode cover
cover_limits: mode cover
cover_inline: depth 12
cover_weights: depth 12
cover_queue: depth 40
cover_limits: depth 3

[engines]
smtbmc yices

[script]
prove_inline: read_slang -U SYNTHESIS -D FORMAL -G WEIGHTS_ONLY=0 ivm_pkg.sv ivm_fifo.sv ivm_job_seq_intake.sv ivm_regs_formal.sv ivm_regs_env.sv --top ivm_regs_env
cover_inline: read_slang -U SYNTHESIS -D FORMAL -G WEIGHTS_ONLY=0 ivm_pkg.sv ivm_fifo.sv ivm_job_seq_intake.sv ivm_regs_formal.sv ivm_regs_env.sv --top ivm_regs_env
weights: read_slang -U SYNTHESIS -D FORMAL -G WEIGHTS_ONLY=1 ivm_pkg.sv ivm_fifo.sv ivm_job_seq_intake.sv ivm_regs_formal.sv ivm_regs_env.sv --top ivm_regs_env
cover_queue: read_slang -U SYNTHESIS -D FORMAL -D QUEUE_COVER -G WEIGHTS_ONLY=0 ivm_pkg.sv ivm_fifo.sv ivm_job_seq_intake.sv ivm_regs_formal.sv ivm_regs_env.sv --top ivm_regs_env
cover_limits: read_slang -U SYNTHESIS -D FORMAL -D FREE_START -G WEIGHTS_ONLY=0 ivm_pkg.sv ivm_fifo.sv ivm_job_seq_intake.sv ivm_regs_formal.sv ivm_regs_env.sv --top ivm_regs_env
prep -top ivm_regs_env
proof: chformal -remove n:*queue_order*
cover_limits: chformal -assert2assume

[files]
../rtl/ivm_pkg.sv
../rtl/ivm_fifo.sv
../rtl/ivm_job_seq_intake.sv
../rtl/ivm_regs_cal.sv
../rtl/ivm_regs.sv
ivm_regs_formal.sv
ivm_regs_env.sv
