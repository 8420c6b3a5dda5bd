ivm_pkg.sv
ivm_num_pkg.sv
ivm_ram_pkg.sv
ivm_apply_array.sv
ivm_apply_buffer.sv
ivm_apply_column.sv
ivm_apply_row_group.sv
ivm_apply_delay_line.sv
ivm_apply_dl_out.sv
ivm_apply_front.sv
ivm_apply_issue.sv
ivm_apply_loader.sv
ivm_apply_log_table.sv
ivm_apply_scale.sv
ivm_apply_sinr.sv
ivm_apply_tree.sv
ivm_apply_ul_out.sv
ivm_axil_cdc.sv
ivm_chan_ingest.sv
ivm_chan_ingest_buf.sv
ivm_chan_ingest_exp.sv
ivm_chan_ingest_match.sv
ivm_chol.sv
ivm_clock_gate.sv
ivm_fifo.sv
ivm_gram.sv
ivm_basis_coef.sv
ivm_ratio_cmp.sv
ivm_orth.sv
ivm_proj.sv
ivm_job_seq.sv
ivm_job_seq_bank.sv
ivm_job_seq_dispatch.sv
ivm_job_seq_err.sv
ivm_job_seq_intake.sv
ivm_job_seq_stream.sv
ivm_job_seq_symbol.sv
ivm_load.sv
ivm_ram_1r1w.sv
ivm_ram_1rw.sv
ivm_regs_cal.sv
ivm_regs.sv
ivm_reset_sync.sv
ivm_rsqrt.sv
ivm_rsqrt_table.sv
ivm_solve.sv
ivm_solve_gram.sv
ivm_solve_post.sv
ivm_solve_stream.sv
ivm_sync.sv
ivm_vec_adder_tree.sv
ivm_vec_engine.sv
ivm_vec_lane.sv
ivm_vec_max_tree.sv
ivm_vec_row_file.sv
ivm_weight_engine.sv
ivm_weight_store.sv
ivm_power_mgr.sv
ivm_core.sv
ivm_top.sv
