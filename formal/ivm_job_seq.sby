# ============================================================================
# ivm_job_seq.sby
# Job sequencer invariants by induction, both builds
# ============================================================================

[tasks]
prove_inline inline proof main
prove_late inline proof
prove_weights weights proof
cover_inline inline
cover_weights weights

[options]
proof: mode prove
proof: timeout 900
prove_inline: depth 3
prove_weights: depth 3
prove_late: depth 5
cover_inline: mode cover
cover_weights: mode cover
cover_inline: depth 30
cover_weights: depth 30

[engines]
proof: smtbmc yices
cover_inline: smtbmc yices
cover_weights: smtbmc yices

[script]
inline: read_slang -U SYNTHESIS -D FORMAL -G WEIGHTS_ONLY=0 ivm_pkg.sv ivm_fifo.sv ivm_job_seq_intake.sv ivm_job_seq_dispatch.sv ivm_job_seq_err.sv ivm_job_seq_symbol.sv ivm_job_seq_stream.sv ivm_job_seq_bank.sv ivm_job_seq.sv ivm_job_seq_env.sv --top ivm_job_seq_env
weights: read_slang -U SYNTHESIS -D FORMAL -G WEIGHTS_ONLY=1 ivm_pkg.sv ivm_fifo.sv ivm_job_seq_intake.sv ivm_job_seq_dispatch.sv ivm_job_seq_err.sv ivm_job_seq_symbol.sv ivm_job_seq_stream.sv ivm_job_seq_bank.sv ivm_job_seq.sv ivm_job_seq_env.sv --top ivm_job_seq_env
prep -top ivm_job_seq_env
proof: chformal -remove n:*queue_order*
main: chformal -remove n:*late_fallback*

[files]
../rtl/ivm_pkg.sv
../rtl/ivm_fifo.sv
../rtl/ivm_job_seq_intake.sv
../rtl/ivm_job_seq_dispatch.sv
../rtl/ivm_job_seq_err.sv
../rtl/ivm_job_seq_symbol.sv
../rtl/ivm_job_seq_stream.sv
../rtl/ivm_job_seq_bank.sv
../rtl/ivm_job_seq.sv
ivm_job_seq_env.sv
