// ============================================================================
// ivm_mutant_fields_env.sv
// Record write-out with lemmas on the record fields
// ============================================================================

module ivm_mutant_fields_env
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG = CFG_FULL
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              group_start_i,
    input  logic                              group_bank_i,
    input  logic             [    SLOT_W-1:0] group_slot_i,
    input  logic             [   GROUP_W-1:0] group_i,
    input  logic             [AXI_LINE_W-1:0] group_line_i,
    input  logic                              status_start_i,
    input  logic             [AXI_LINE_W-1:0] status_line_i,
    input  ivm_axim_record_t                  status_record_i,
    input  ivm_ws_wr_t                        ws_wr_i,
    input  ivm_side_wr_t                      side_wr_i,
    output ivm_ws_rd_req_t                    ws_rd_req_o,
    input  ivm_ws_rd_rsp_t                    ws_rd_rsp_i,
    output ivm_side_rd_req_t                  side_rd_req_o,
    input  ivm_side_rd_rsp_t                  side_rd_rsp_i,
    output logic                              aw_valid_o,
    output ivm_axi_addr_t                     aw_o,
    input  logic                              aw_ready_i,
    output logic                              w_valid_o,
    output ivm_axi_wdata_t                    w_o,
    input  logic                              w_ready_i,
    input  logic                              b_valid_i,
    output logic                              b_ready_o,
    output logic                              idle_o,
    output logic                              group_busy_o,
    output logic                              tag_full_o,
    output logic             [           3:0] outstanding_o,
    output logic                              burst_start_o,
    output logic                              burst_bank_o,
    output logic                              response_o,
    output logic                              response_status_o,
    output logic                              response_bank_o,
    output logic             [   GROUP_W-1:0] response_group_o,
    output logic                              response_group_last_o
);

  localparam int SIDE_BEATS = 4;

  ivm_mutant_write_env #(
      .CFG(CFG)
  ) u_env (
      .clk                  (clk),
      .rst_n                (rst_n),
      .group_start_i        (group_start_i),
      .group_bank_i         (group_bank_i),
      .group_slot_i         (group_slot_i),
      .group_i              (group_i),
      .group_line_i         (group_line_i),
      .status_start_i       (status_start_i),
      .status_line_i        (status_line_i),
      .status_record_i      (status_record_i),
      .ws_wr_i              (ws_wr_i),
      .side_wr_i            (side_wr_i),
      .ws_rd_req_o          (ws_rd_req_o),
      .ws_rd_rsp_i          (ws_rd_rsp_i),
      .side_rd_req_o        (side_rd_req_o),
      .side_rd_rsp_i        (side_rd_rsp_i),
      .aw_valid_o           (aw_valid_o),
      .aw_o                 (aw_o),
      .aw_ready_i           (aw_ready_i),
      .w_valid_o            (w_valid_o),
      .w_o                  (w_o),
      .w_ready_i            (w_ready_i),
      .b_valid_i            (b_valid_i),
      .b_ready_o            (b_ready_o),
      .idle_o               (idle_o),
      .group_busy_o         (group_busy_o),
      .tag_full_o           (tag_full_o),
      .outstanding_o        (outstanding_o),
      .burst_start_o        (burst_start_o),
      .burst_bank_o         (burst_bank_o),
      .response_o           (response_o),
      .response_status_o    (response_status_o),
      .response_bank_o      (response_bank_o),
      .response_group_o     (response_group_o),
      .response_group_last_o(response_group_last_o)
  );

  // --------------------------------------------------------------------------
  // Record fields against the held side answer
  // --------------------------------------------------------------------------

  // A side answer has come, and no beat but a side beat has reached the data
  // stage since. The fields may lag the answer only then.
  logic side_seen_q;
  logic pending_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_seen_q <= 1'b0;
      pending_q   <= 1'b0;
    end else if (side_rd_rsp_i.valid) begin
      side_seen_q <= 1'b1;
      pending_q   <= 1'b1;
    end else if (u_env.u_write.stage2_q.valid && (u_env.u_write.stage2_q.kind != BEAT_SIDE)) begin
      pending_q <= 1'b0;
    end
  end

  logic [LAYER_W:0] held_layers;

  always_comb begin
    held_layers = '0;
    for (int user = 0; user < MAX_LAYER; user++) begin
      held_layers = held_layers + (LAYER_W + 1)'(u_env.side_held_q.own_mask[user]);
    end
  end

  logic                 fields_held;
  ivm_axim_beat_t       stage1;
  ivm_axim_beat_t       stage2;
  logic           [4:0] beat;

  assign fields_held = (u_env.u_write.u_pack.record_muted_q == u_env.side_held_q.muted)
      && (u_env.u_write.u_pack.record_layers_q == held_layers)
      && (u_env.u_write.u_pack.record_collapsed_q == u_env.side_held_q.collapsed);
  assign stage1 = u_env.u_write.stage1_q;
  assign stage2 = u_env.u_write.stage2_q;
  assign beat = 5'(u_env.u_write.beat_q);

  // A record starts only while the write channel is idle
  assume property (@(posedge clk) !(group_start_i || status_start_i) || idle_o);

  // Side reads are the side beats of the pipeline
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_env.side_asked_q[0] == (stage1.valid && (stage1.kind == BEAT_SIDE)));
  assert property (@(posedge clk) disable iff (!rst_n)
                   u_env.side_asked_q[1] == (stage2.valid && (stage2.kind == BEAT_SIDE)));

  assert property (@(posedge clk) disable iff (!rst_n) side_seen_q || !pending_q);

  // Record modes
  assert property (@(posedge clk) disable iff (!rst_n) u_env.u_write.mode_q != 2'd3);
  assert property (@(posedge clk) disable iff (!rst_n) (u_env.u_write.mode_q != 2'd2)
                   || (beat == 5'd0));

  // Before the first answer only the first side beat is on its way
  assert property (@(posedge clk) disable iff (!rst_n) side_seen_q || (beat == 5'd0)
                   || ((beat <= 5'd3) && ((stage1.valid && (stage1.kind == BEAT_SIDE))
                                          || (stage2.valid && (stage2.kind == BEAT_SIDE)))));
  // The unchanged packer loads the fields with the side beat itself
`ifdef IVM_MUTANT_GATE
  assert property (@(posedge clk) disable iff (!rst_n) !side_seen_q || pending_q || fields_held);
`else
  assert property (@(posedge clk) disable iff (!rst_n) !side_seen_q || fields_held);
`endif

  // While the fields may lag, the record is between its side and gain beats
  assert property (@(posedge clk) disable iff (!rst_n) !pending_q
                   || ((u_env.u_write.mode_q == 2'd1) && (beat >= 5'd1) && (beat <= 5'd3)));
  assert property (@(posedge clk) disable iff (!rst_n) !pending_q
                   || (stage2.kind == BEAT_SIDE) || (stage2.kind == BEAT_GAIN));
  assert property (@(posedge clk) disable iff (!rst_n) !pending_q || !stage2.valid
                   || (stage2.kind == BEAT_GAIN));
  assert property (@(posedge clk) disable iff (!rst_n) !(pending_q && (beat == 5'd1))
                   || (!stage1.valid && !stage2.valid && (stage1.kind == BEAT_GAIN)));
  assert property (@(posedge clk) disable iff (!rst_n) !(pending_q && (beat == 5'd2))
                   || (stage1.valid && (stage1.kind == BEAT_GAIN) && !stage2.valid)
                   || (!stage1.valid && (stage1.kind == BEAT_ERROR) && stage2.valid));
  assert property (@(posedge clk) disable iff (!rst_n) !(pending_q && (beat == 5'd3))
                   || (stage1.valid && (stage1.kind == BEAT_ERROR) && stage2.valid));

endmodule
