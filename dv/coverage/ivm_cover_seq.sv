// ============================================================================
// ivm_cover_seq.sv
// Cover points of bank swaps and late slots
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
    input logic       skip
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
    .skip         (skip_hit)
);
