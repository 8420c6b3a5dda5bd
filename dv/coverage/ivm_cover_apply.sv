// ============================================================================
// ivm_cover_apply.sv
// Cover points of the apply passes and a reset in mid-slot
// ============================================================================

module ivm_cover_apply
  import ivm_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       side_valid,
    input logic [3:0] side_rank,
    input logic       decode,
    input logic [4:0] num_layer,
    input logic [1:0] num_pass,
    input logic [1:0] open
);

  // --------------------------------------------------------------------------
  // Layers and nulls of each group against its passes
  // --------------------------------------------------------------------------

  // The rank is read with the side entry, and the pass count is registered
  // in the cycle after decode
  logic [3:0] rank_q;
  logic       sample_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rank_q   <= '0;
      sample_q <= 1'b0;
    end else begin
      if (side_valid) begin
        rank_q <= side_rank;
      end
      sample_q <= decode;
    end
  end

  // The pass count is ceil(layers / columns), so a layer bin meets only the
  // pass bins that the two presets allow
  covergroup cg_group @(posedge clk);
    option.per_instance = 0;
    layers: coverpoint num_layer iff (sample_q) {
      bins l01 = {1}; bins l02 = {2}; bins l03 = {3}; bins l04 = {4};
      bins l05 = {5}; bins l06 = {6}; bins l07 = {7}; bins l08 = {8};
      bins l09 = {9}; bins l10 = {10}; bins l11 = {11}; bins l12 = {12};
      bins l13 = {13}; bins l14 = {14}; bins l15 = {15}; bins l16 = {16};
    }
    nulls: coverpoint rank_q iff (sample_q) {
      bins n0 = {0}; bins n1 = {1}; bins n2 = {2}; bins n3 = {3}; bins n4 = {4};
      bins n5 = {5}; bins n6 = {6}; bins n7 = {7}; bins n8 = {8};
    }
    passes: coverpoint num_pass iff (sample_q) {bins p1 = {1}; bins p2 = {2}; bins p3 = {3};}
    layers_x_passes: cross layers, passes;
    nulls_x_passes: cross nulls, passes;
  endgroup

  cg_group group = new;

  // --------------------------------------------------------------------------
  // Reset with both streams inside a symbol
  // --------------------------------------------------------------------------

  // Sampled without disable iff, because the reset itself is the event. The
  // first reset is left out, as random initial state can show both open.
  logic seen_reset;
  logic armed;

  initial begin
    seen_reset = 1'b0;
    armed      = 1'b0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      seen_reset <= 1'b1;
    end else if (seen_reset) begin
      armed <= 1'b1;
    end
  end

  reset_both_streams_open: cover property (@(posedge clk) armed && (open == 2'b11) ##1 !rst_n);

endmodule

bind ivm_apply_loader ivm_cover_apply u_cover_apply (
    .clk       (clk),
    .rst_n     (rst_n),
    .side_valid((state_q == LD_SIDE_RSP) && side_rd_rsp_i.valid),
    .side_rank (4'(side_rd_rsp_i.side.rank)),
    .decode    ((state_q == LD_DECODE) && !decode_zero),
    .num_layer (5'(layers_q)),
    .num_pass  (2'(next_num_pass)),
    .open      (open_q)
);
