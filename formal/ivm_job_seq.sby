# ============================================================================
# ivm_job_seq.sby
# Bounded check of the job sequencer invariants
# ============================================================================

[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D SYNTHESIS ivm_pkg.sv ivm_fifo.sv ivm_job_seq_intake.sv ivm_job_seq_dispatch.sv ivm_job_seq_err.sv ivm_job_seq_symbol.sv ivm_job_seq_stream.sv ivm_job_seq_bank.sv ivm_job_seq.sv ivm_job_seq_props.sv --top ivm_job_seq_props
prep -top ivm_job_seq_props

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
ivm_job_seq_props.sv
