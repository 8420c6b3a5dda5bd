// ============================================================================
// ivm_job_seq_symbol.sv
// Symbol request stage, tags and answers
// ============================================================================

module ivm_job_seq_symbol
  import ivm_pkg::*;
#(
    parameter  type sym_req_t  = ivm_pkg::ivm_sym_req_t,
    parameter  type sym_rsp_t  = ivm_pkg::ivm_sym_rsp_t,
    parameter  type sym_end_t  = ivm_pkg::ivm_sym_end_t,
    parameter  int  NUM_BANK   = 2,
    parameter  int  NUM_DIR    = 2,
    parameter  int  TAG_DEPTH  = 4,
    localparam int  INFLIGHT_W = $clog2(TAG_DEPTH + 1)
) (
    input  logic                                                 clk,
    input  logic                                                 rst_n,
    input  sym_req_t                                             sym_req_i,
    output sym_rsp_t                                             sym_rsp_o,
    input  sym_end_t                                             sym_end_i,
    input  logic                                                 room_i,
    output sym_req_t                                             req_o,
    output logic                                                 fire_o,
    input  logic                                                 answer_bank_valid_i,
    input  logic                                                 answer_bank_i,
    input  logic                                                 answer_stale_i,
    output logic     [NUM_DIR-1:0]                               end_o,
    output logic     [NUM_DIR-1:0][  SLOT_W-1:0]                 end_slot_o,
    output logic     [NUM_DIR-1:0][NUM_BANK-1:0][INFLIGHT_W-1:0] inflight_o
);

  typedef struct packed {
    logic              bank_valid;
    logic              bank;
    logic [SLOT_W-1:0] slot;
  } tag_t;

  typedef logic [INFLIGHT_W-1:0] inflight_t;

  // --------------------------------------------------------------------------
  // Request register
  // --------------------------------------------------------------------------

  sym_req_t                               req_q;
  logic                                   fire;
  logic                                   take;

  logic     [NUM_DIR-1:0]                 tag_push;
  logic     [NUM_DIR-1:0]                 tag_ready;
  logic     [NUM_DIR-1:0]                 tag_valid;
  logic     [NUM_DIR-1:0]                 tag_pop;
  tag_t     [NUM_DIR-1:0]                 tag_out;
  tag_t                                   tag_in;
  logic     [NUM_DIR-1:0][INFLIGHT_W-1:0] tag_level;

  assign fire = req_q.valid && tag_ready[req_q.dir] && room_i;
  assign take = sym_req_i.valid && (!req_q.valid || fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else if (!req_q.valid || fire) begin
      req_q       <= sym_req_i;
      req_q.valid <= sym_req_i.valid;
    end
  end

  assign req_o             = req_q;
  assign fire_o            = fire;

  // --------------------------------------------------------------------------
  // Open symbols, one tag each
  // --------------------------------------------------------------------------

  assign tag_in.bank_valid = answer_bank_valid_i;
  assign tag_in.bank       = answer_bank_valid_i && answer_bank_i;
  assign tag_in.slot       = req_q.slot;

  for (genvar d = 0; d < NUM_DIR; d++) begin : g_tag
    ivm_fifo #(
        .data_t(tag_t),
        .DEPTH (TAG_DEPTH)
    ) u_tags (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (tag_push[d]),
        .in_ready (tag_ready[d]),
        .in_data  (tag_in),
        .out_valid(tag_valid[d]),
        .out_ready(tag_pop[d]),
        .out_data (tag_out[d]),
        .level    (tag_level[d])
    );

    assign tag_push[d]   = fire && (req_q.dir == ivm_dir_e'(d));
    assign tag_pop[d]    = sym_end_i.valid && (sym_end_i.dir == ivm_dir_e'(d)) && tag_valid[d];
    assign end_o[d]      = tag_pop[d];
    assign end_slot_o[d] = tag_out[d].slot;
  end

  // --------------------------------------------------------------------------
  // Symbols in flight per bank
  // --------------------------------------------------------------------------

  inflight_t [NUM_DIR-1:0][NUM_BANK-1:0] inflight_q;
  inflight_t [NUM_DIR-1:0][NUM_BANK-1:0] inflight_d;

  always_comb begin
    inflight_d = inflight_q;
    for (int d = 0; d < NUM_DIR; d++) begin
      if (tag_pop[d] && tag_out[d].bank_valid) begin
        inflight_d[d][tag_out[d].bank] = inflight_d[d][tag_out[d].bank] - 1'b1;
      end
    end
    if (fire && answer_bank_valid_i) begin
      inflight_d[req_q.dir][answer_bank_i] = inflight_d[req_q.dir][answer_bank_i] + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_d;
    end
  end

  assign inflight_o = inflight_q;

  // --------------------------------------------------------------------------
  // Answer
  // --------------------------------------------------------------------------

  sym_rsp_t rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q.valid      <= fire;
      rsp_q.bank_valid <= fire && answer_bank_valid_i;
      rsp_q.bank       <= fire && answer_bank_valid_i && answer_bank_i;
      rsp_q.stale      <= fire && answer_stale_i;
    end
  end

  always_comb begin
    sym_rsp_o       = rsp_q;
    sym_rsp_o.ready = take;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  for (genvar d = 0; d < NUM_DIR; d++) begin : g_assert
    // Every symbol end has an open symbol
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(sym_end_i.valid && (sym_end_i.dir == ivm_dir_e'(d))) || tag_valid[d]);

    // Symbols in flight on a bank are a part of the open tags
    assert property (@(posedge clk) disable iff (!rst_n)
                     int'(inflight_q[d][0]) + int'(inflight_q[d][1]) <= int'(tag_level[d]));
  end

  // The apply array holds a request until it is taken
`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n)
                   sym_req_i.valid && !sym_rsp_o.ready |=> $stable(
      sym_req_i
  ));
`endif
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
