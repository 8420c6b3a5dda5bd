// ============================================================================
// ivm_cover_seq.sv
// Cover points of bank swaps, late slots, expiry and commits
// ============================================================================

module ivm_cover_seq (
    input logic       clk,
    input logic       rst_n,
    input logic       swap,
    input logic       swap_dir,
    input logic [1:0] stream_valid,
    input logic [1:0] stream_bank,
    input logic       swap_bank,
    input logic       declare,
    input logic       fallback,
    input logic       join_late,
    input logic       join_fallback,
    input logic       late_abandon,
    input logic       skip,
    input logic       join_skip
);

  logic swap_dl;
  logic swap_ul;

  // A swap of a stream that has served no slot yet has no direction
  assign swap_dl = swap && (swap_dir == 1'b0) && stream_valid[0];
  assign swap_ul = swap && (swap_dir == 1'b1) && stream_valid[1];

  /* verilator lint_off SYNCASYNCNET */

  // --------------------------------------------------------------------------
  // Bank swaps
  // --------------------------------------------------------------------------

  swap_dl_bank_0_to_1:
  cover property (@(posedge clk) disable iff (!rst_n) swap_dl && !stream_bank[0] && swap_bank);
  swap_dl_bank_1_to_0:
  cover property (@(posedge clk) disable iff (!rst_n) swap_dl && stream_bank[0] && !swap_bank);
  swap_ul_bank_0_to_1:
  cover property (@(posedge clk) disable iff (!rst_n) swap_ul && !stream_bank[1] && swap_bank);
  swap_ul_bank_1_to_0:
  cover property (@(posedge clk) disable iff (!rst_n) swap_ul && stream_bank[1] && !swap_bank);

  // --------------------------------------------------------------------------
  // Late slots
  // --------------------------------------------------------------------------

  late_slot_fallback: cover property (@(posedge clk) disable iff (!rst_n) declare && fallback);
  late_slot_zeros: cover property (@(posedge clk) disable iff (!rst_n) declare && !fallback);
  late_slot_join_fallback:
  cover property (@(posedge clk) disable iff (!rst_n) join_late && join_fallback);
  late_slot_bank_abandoned: cover property (@(posedge clk) disable iff (!rst_n) late_abandon);
  skipped_slot_symbol: cover property (@(posedge clk) disable iff (!rst_n) skip);
  late_slot_join_skipped: cover property (@(posedge clk) disable iff (!rst_n) join_skip);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ivm_job_seq_stream ivm_cover_seq u_cover_seq (
    .clk          (clk),
    .rst_n        (rst_n),
    .swap         (swap),
    .swap_dir     (req_dir == DIR_UL),
    .stream_valid ({stream_q[1].valid, stream_q[0].valid}),
    .stream_bank  ({stream_q[1].bank, stream_q[0].bank}),
    .swap_bank    (complete_hit[1]),
    .declare      (declare),
    .fallback     (recent_kept),
    .join_late    (join_late),
    .join_fallback(fallback_ok),
    .late_abandon (declare && (writing_hit != '0)),
    .skip         (skip_hit),
    .join_skip    (join_late && skip_hit)
);

module ivm_cover_seq_expiry (
    input logic clk,
    input logic rst_n,
    input logic expire,
    input logic records,
    input logic open_slot
);

  /* verilator lint_off SYNCASYNCNET */

  // --------------------------------------------------------------------------
  // Slot record expiry
  // --------------------------------------------------------------------------

  expiry_records_held: cover property (@(posedge clk) disable iff (!rst_n) expire && records);
  expiry_open_slot: cover property (@(posedge clk) disable iff (!rst_n) expire && open_slot);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ivm_job_seq ivm_cover_seq_expiry u_cover_seq_expiry (
    .clk      (clk),
    .rst_n    (rst_n),
    .expire   (expire),
    .records  (stream_q[0].valid || stream_q[1].valid || recent_valid
               || late_q[0].valid || late_q[1].valid),
    .open_slot(open_valid_q)
);

module ivm_cover_seq_cal (
    input logic       clk,
    input logic       rst_n,
    input logic       take,
    input logic       alloc,
    input logic       alloc_bank,
    input logic [1:0] bank_abandon,
    input logic       commit_waits,
    input logic       issue
);

  // Banks last freed by abandonment rather than by release
  logic [1:0] abandoned_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abandoned_q <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (bank_abandon[b]) begin
          abandoned_q[b] <= 1'b1;
        end else if (alloc && (alloc_bank == 1'(b))) begin
          abandoned_q[b] <= 1'b0;
        end
      end
    end
  end

  /* verilator lint_off SYNCASYNCNET */

  // --------------------------------------------------------------------------
  // Commits
  // --------------------------------------------------------------------------

  commit_fresh_bank:
  cover property (@(posedge clk) disable iff (!rst_n) take && !abandoned_q[alloc_bank]);
  commit_reassigned_bank:
  cover property (@(posedge clk) disable iff (!rst_n) take && abandoned_q[alloc_bank]);
  commit_waits_mid_bank:
  cover property (@(posedge clk) disable iff (!rst_n) commit_waits && issue);
  /* verilator lint_on SYNCASYNCNET */

endmodule

module ivm_cover_seq_ingest (
    input logic clk,
    input logic rst_n,
    input logic take_passed
);

  /* verilator lint_off SYNCASYNCNET */
  commit_take_passed_on:
  cover property (@(posedge clk) disable iff (!rst_n) take_passed);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ivm_job_seq ivm_cover_seq_cal u_cover_seq_cal (
    .clk         (clk),
    .rst_n       (rst_n),
    .take        (cal_take),
    .alloc       (head_alloc),
    .alloc_bank  (free_bank),
    .bank_abandon({
      abandon && (bank_q[1].state == BANK_WRITING) && (bank_q[1].slot == abandon_slot),
      abandon && (bank_q[0].state == BANK_WRITING) && (bank_q[0].slot == abandon_slot)
    }),
    .commit_waits(cal_ctrl_i.commit && !cal_taken_q),
    .issue       (task_req_o.valid && task_rsp_i.ready)
);

bind ivm_chan_ingest_match ivm_cover_seq_ingest u_cover_seq_ingest (
    .clk        (clk),
    .rst_n      (rst_n),
    .take_passed(take_task && take_carry_q)
);
