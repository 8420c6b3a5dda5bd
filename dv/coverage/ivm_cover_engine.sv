// ============================================================================
// ivm_cover_engine.sv
// Cover points of the weight engine corner cases
// ============================================================================

module ivm_cover_engine
  import ivm_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 load_done,
    input logic                 proj_done,
    input logic                 front_empty,
    input logic                 front_nulling,
    input logic [MAX_LAYER-1:0] own_mask,
    input logic [ MAX_NULL-1:0] null_mask,
    input logic [MAX_LAYER-1:0] flagged,
    input logic                 orth_gated,
    input logic                 proj_gated,
    input logic                 rank_drop,
    input logic                 side_valid,
    input logic [MAX_LAYER-1:0] side_collapsed,
    input logic                 pivot_hit
);

  /* verilator lint_off SYNCASYNCNET */

  // --------------------------------------------------------------------------
  // Nulling path
  // --------------------------------------------------------------------------

  // Load hands an empty nulling set straight to gram, with the orth and proj
  // clocks off
  empty_null_set_gated: cover property (@(posedge clk) disable iff (!rst_n)
                                        load_done && !front_empty && !front_nulling
                                        && orth_gated && proj_gated);

  // Sixteen own rows and eight neighbor rows, one own row flagged as lying
  // in the neighbor span
  full_load_near_rank_deficiency: cover property (@(posedge clk) disable iff (!rst_n)
                                                  proj_done && ($countones(own_mask) == 16)
                                                  && ($countones(null_mask) == 8) && (flagged != '0));

  neighbor_rank_drop: cover property (@(posedge clk) disable iff (!rst_n) rank_drop);
  layer_collapse: cover property (@(posedge clk) disable iff (!rst_n)
                                  side_valid && (side_collapsed != '0));
  pivot_floor_hit: cover property (@(posedge clk) disable iff (!rst_n) pivot_hit);
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind ivm_weight_engine ivm_cover_engine u_cover_engine (
    .clk           (clk),
    .rst_n         (rst_n),
    .load_done     ((owner_q == OWNER_LOAD) && phase_done),
    .proj_done     ((owner_q == OWNER_PROJ) && phase_done),
    .front_empty   (front_empty),
    .front_nulling (front_nulling),
    .own_mask      (front_job_q.group_info.task_info.own_mask & LAYER_MASK),
    .null_mask     (front_job_q.group_info.task_info.null_mask & NULL_MASK),
    .flagged       (proj_flagged),
    .orth_gated    (!unit_clk_en_i[ENG_ORTH]),
    .proj_gated    (!unit_clk_en_i[ENG_PROJ]),
    .rank_drop     (orth_done && (orth_drops != '0)),
    .side_valid    (side_wr_o.valid),
    .side_collapsed(side_wr_o.side.collapsed),
    .pivot_hit     (pivot_hits != '0)
);
