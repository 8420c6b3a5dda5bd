# ============================================================================
# ivm_fifo.sby
# Order of the descriptor queue FIFO
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: timeout 900
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -U SYNTHESIS -D FORMAL ivm_fifo.sv ivm_fifo_env.sv --top ivm_fifo_env
prep -top ivm_fifo_env

[files]
../rtl/ivm_fifo.sv
ivm_fifo_env.sv
