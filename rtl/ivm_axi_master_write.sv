// ============================================================================
// ivm_axi_master_write.sv
// Record beats, write bursts and responses
// ============================================================================

module ivm_axi_master_write
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG           = CFG_FULL,
    parameter type      axi_addr_t    = ivm_pkg::ivm_axi_addr_t,
    parameter type      axi_wdata_t   = ivm_pkg::ivm_axi_wdata_t,
    parameter type      record_t      = ivm_pkg::ivm_axim_record_t,
    parameter type      ws_wr_t       = ivm_pkg::ivm_ws_wr_t,
    parameter type      side_wr_t     = ivm_pkg::ivm_side_wr_t,
    parameter type      ws_rd_req_t   = ivm_pkg::ivm_ws_rd_req_t,
    parameter type      ws_rd_rsp_t   = ivm_pkg::ivm_ws_rd_rsp_t,
    parameter type      side_rd_req_t = ivm_pkg::ivm_side_rd_req_t,
    parameter type      side_rd_rsp_t = ivm_pkg::ivm_side_rd_rsp_t
) (
    input logic clk,
    input logic rst_n,

    // Records to write
    input logic                     group_start_i,
    input logic                     group_bank_i,
    input logic    [    SLOT_W-1:0] group_slot_i,
    input logic    [   GROUP_W-1:0] group_i,
    input logic    [AXI_LINE_W-1:0] group_line_i,
    input logic                     status_start_i,
    input logic    [AXI_LINE_W-1:0] status_line_i,
    input record_t                  status_record_i,

    // Weight store
    /* verilator lint_off UNUSEDSIGNAL */
    // Only bank, direction, group and gain fields of the engine's writes are read
    input  ws_wr_t       ws_wr_i,
    input  side_wr_t     side_wr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ws_rd_req_t   ws_rd_req_o,
    input  ws_rd_rsp_t   ws_rd_rsp_i,
    output side_rd_req_t side_rd_req_o,
    input  side_rd_rsp_t side_rd_rsp_i,

    // Write channels
    output logic       aw_valid_o,
    output axi_addr_t  aw_o,
    input  logic       aw_ready_i,
    output logic       w_valid_o,
    output axi_wdata_t w_o,
    input  logic       w_ready_i,
    input  logic       b_valid_i,
    output logic       b_ready_o,

    // State and responses
    output logic               idle_o,
    output logic               group_busy_o,
    output logic               tag_full_o,
    output logic [        3:0] outstanding_o,
    output logic               burst_start_o,
    output logic               burst_bank_o,
    output logic               response_o,
    output logic               response_status_o,
    output logic               response_bank_o,
    output logic [GROUP_W-1:0] response_group_o,
    output logic               response_group_last_o
);

  // --------------------------------------------------------------------------
  // Record geometry
  // --------------------------------------------------------------------------

  localparam int QUARTERS = CFG.NUM_ANT / WS_ANT_WORD;
  localparam int DIR_BEATS = CFG.NUM_LAYER * QUARTERS;
  localparam int SIDE_BEATS = 4;
  localparam int RECORD_BEATS = SIDE_BEATS + 2 * DIR_BEATS;
  localparam int BEAT_W = $clog2(RECORD_BEATS + 1);
  localparam int BURST_W = $clog2(AXI_WRITE_BURST + 1);
  localparam int PAGE_W = $clog2(AXI_PAGE_BEATS + 1);
  localparam int OUTSTANDING_W = $clog2(AXI_WRITE_OUTSTANDING + 1);
  localparam int W_DEPTH = 4;
  localparam int W_LEVEL_W = $clog2(W_DEPTH + 1);

  typedef logic [AXI_LINE_W-1:0] line_t;

  typedef enum logic [1:0] {
    MODE_IDLE   = 2'd0,
    MODE_GROUP  = 2'd1,
    MODE_STATUS = 2'd2
  } mode_e;

  typedef struct packed {
    logic               status;
    logic               bank;
    logic [GROUP_W-1:0] group;
    logic               group_last;
  } tag_t;

  // --------------------------------------------------------------------------
  // Record state
  // --------------------------------------------------------------------------

  mode_e                             mode_q;
  logic                              cur_bank_q;
  logic           [      SLOT_W-1:0] cur_slot_q;
  logic           [     GROUP_W-1:0] cur_group_q;
  line_t                             line_q;
  logic           [      BEAT_W-1:0] beat_q;
  logic           [     BURST_W-1:0] burst_left_q;
  logic                              weight_dir_q;
  logic           [     LAYER_W-1:0] weight_layer_q;
  logic           [WS_QUARTER_W-1:0] weight_quarter_q;

  // Side fields of the current record, captured from the side read
  logic                              record_muted;
  logic           [       LAYER_W:0] record_layers;

  logic                              tag_full;

  // --------------------------------------------------------------------------
  // Beat issue
  // --------------------------------------------------------------------------

  logic           [   W_LEVEL_W-1:0] w_level;
  ivm_axim_beat_t                    stage1_q;
  ivm_axim_beat_t                    stage2_q;
  logic           [     W_LEVEL_W:0] w_committed;
  logic                              w_room;

  assign w_committed = (W_LEVEL_W + 1)'(w_level) + (W_LEVEL_W + 1)'(stage1_q.valid)
                     + (W_LEVEL_W + 1)'(stage2_q.valid);
  assign w_room = w_committed < (W_LEVEL_W + 1)'(W_DEPTH);

  ivm_axim_beat_e beat_kind;
  logic           beat_read;
  logic           layer_active;
  logic           read_conflict;

  assign layer_active = !record_muted && ((LAYER_W + 1)'(weight_layer_q) < record_layers);

  always_comb begin
    beat_kind = BEAT_WEIGHT;
    beat_read = layer_active;
    if (mode_q == MODE_STATUS) begin
      beat_kind = BEAT_STATUS;
      beat_read = 1'b0;
    end else begin
      case (beat_q)
        BEAT_W'(0): begin
          beat_kind = BEAT_SIDE;
          beat_read = 1'b1;
        end
        BEAT_W'(1): begin
          beat_kind = BEAT_GAIN;
          beat_read = 1'b1;
        end
        BEAT_W'(2): begin
          beat_kind = BEAT_ERROR;
          beat_read = 1'b0;
        end
        BEAT_W'(3): begin
          beat_kind = BEAT_ZERO;
          beat_read = 1'b0;
        end
        default: ;
      endcase
    end
  end

  // The weight and side macros are single-port and the engine's writes take
  // the port, so a read waits out any cycle in which the engine writes its macro
  always_comb begin
    read_conflict = 1'b0;
    if (beat_kind == BEAT_SIDE) begin
      read_conflict = side_wr_i.valid && (side_wr_i.bank == cur_bank_q);
    end else if ((beat_kind == BEAT_WEIGHT) && beat_read) begin
      read_conflict = ws_wr_i.valid && (ws_wr_i.bank == cur_bank_q)
                   && (ws_wr_i.dir == ivm_dir_e'(weight_dir_q));
    end
  end

  // Burst length at a burst start
  logic [BURST_W-1:0] burst_beats;
  logic [ BEAT_W-1:0] record_left;
  logic [ PAGE_W-1:0] page_left;

  assign record_left = BEAT_W'(RECORD_BEATS) - beat_q;
  assign page_left   = PAGE_W'(AXI_PAGE_BEATS) - PAGE_W'(line_q[$clog2(AXI_PAGE_BEATS)-1:0]);

  always_comb begin
    burst_beats = BURST_W'(AXI_WRITE_BURST);
    if (mode_q == MODE_STATUS) begin
      burst_beats = BURST_W'(1);
    end
    if (32'(record_left) < 32'(burst_beats)) begin
      burst_beats = BURST_W'(record_left);
    end
    if (32'(page_left) < 32'(burst_beats)) begin
      burst_beats = BURST_W'(page_left);
    end
  end

  logic               burst_start;
  logic               aw_room;
  logic               issue;
  logic               issue_last;
  logic               record_end;
  logic [BURST_W-1:0] burst_left_next;

  assign burst_start = (mode_q != MODE_IDLE) && (burst_left_q == '0);
  assign issue = (mode_q != MODE_IDLE) && w_room && !read_conflict
              && (!burst_start || (!tag_full && aw_room));
  assign burst_left_next = (burst_start ? burst_beats : burst_left_q) - 1'b1;
  assign issue_last = (burst_left_next == '0);
  assign record_end = (mode_q == MODE_STATUS) || (beat_q == BEAT_W'(RECORD_BEATS - 1));

  // --------------------------------------------------------------------------
  // Walk registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q           <= MODE_IDLE;
      cur_bank_q       <= 1'b0;
      cur_slot_q       <= '0;
      cur_group_q      <= '0;
      line_q           <= '0;
      beat_q           <= '0;
      burst_left_q     <= '0;
      weight_dir_q     <= 1'b0;
      weight_layer_q   <= '0;
      weight_quarter_q <= '0;
    end else begin
      // Record or status start
      if (group_start_i) begin
        mode_q      <= MODE_GROUP;
        cur_bank_q  <= group_bank_i;
        cur_slot_q  <= group_slot_i;
        cur_group_q <= group_i;
        line_q      <= group_line_i;
      end else if (status_start_i) begin
        mode_q <= MODE_STATUS;
        line_q <= status_line_i;
      end else if (issue) begin
        line_q       <= line_q + 1'b1;
        burst_left_q <= burst_left_next;
        if (record_end) begin
          mode_q <= MODE_IDLE;
        end
      end

      if ((mode_q == MODE_IDLE)) begin
        beat_q           <= '0;
        burst_left_q     <= '0;
        weight_dir_q     <= 1'b0;
        weight_layer_q   <= '0;
        weight_quarter_q <= '0;
      end else if (issue && (mode_q == MODE_GROUP)) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q >= BEAT_W'(SIDE_BEATS)) begin
          if (weight_quarter_q == WS_QUARTER_W'(QUARTERS - 1)) begin
            weight_quarter_q <= '0;
            if (weight_layer_q == LAYER_W'(CFG.NUM_LAYER - 1)) begin
              weight_layer_q <= '0;
              weight_dir_q   <= 1'b1;
            end else begin
              weight_layer_q <= weight_layer_q + 1'b1;
            end
          end else begin
            weight_quarter_q <= weight_quarter_q + 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reads
  // --------------------------------------------------------------------------

  logic do_read;

  assign do_read = issue && beat_read;

  always_comb begin
    ws_rd_req_o         = '0;
    ws_rd_req_o.valid   = do_read && (beat_kind == BEAT_WEIGHT);
    ws_rd_req_o.bank    = cur_bank_q;
    ws_rd_req_o.dir     = ivm_dir_e'(weight_dir_q);
    ws_rd_req_o.group   = cur_group_q;
    ws_rd_req_o.layer   = weight_layer_q;
    ws_rd_req_o.quarter = weight_quarter_q;

    side_rd_req_o       = '0;
    side_rd_req_o.valid = do_read && (beat_kind == BEAT_SIDE);
    side_rd_req_o.bank  = cur_bank_q;
    side_rd_req_o.group = cur_group_q;
  end

  logic gain_read;

  assign gain_read = do_read && (beat_kind == BEAT_GAIN);

  // --------------------------------------------------------------------------
  // Beat pipeline, matched to the read latency of the weight store
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_q <= '0;
      stage2_q <= '0;
    end else begin
      stage1_q.valid <= issue;
      stage1_q.kind  <= beat_kind;
      stage1_q.read  <= beat_read;
      stage1_q.last  <= issue_last;
      stage2_q       <= stage1_q;
    end
  end

  // --------------------------------------------------------------------------
  // Beat data
  // --------------------------------------------------------------------------

  ivm_axi_master_pack #(
      .CFG          (CFG),
      .axi_wdata_t  (axi_wdata_t),
      .beat_t       (ivm_axim_beat_t),
      .record_t     (record_t),
      .side_wr_t    (side_wr_t),
      .ws_rd_rsp_t  (ws_rd_rsp_t),
      .side_rd_rsp_t(side_rd_rsp_t),
      .W_DEPTH      (W_DEPTH)
  ) u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .side_wr_i    (side_wr_i),
      .gain_read_i  (gain_read),
      .gain_bank_i  (cur_bank_q),
      .gain_group_i (cur_group_q),
      .beat_i       (stage2_q),
      .slot_i       (cur_slot_q),
      .group_i      (cur_group_q),
      .record_i     (status_record_i),
      .ws_rd_rsp_i  (ws_rd_rsp_i),
      .side_rd_rsp_i(side_rd_rsp_i),
      .muted_o      (record_muted),
      .layers_o     (record_layers),
      .w_valid_o    (w_valid_o),
      .w_o          (w_o),
      .w_ready_i    (w_ready_i),
      .w_level_o    (w_level)
  );

  // --------------------------------------------------------------------------
  // Write address and response queues
  // --------------------------------------------------------------------------

  axi_addr_t       aw_in;
  logic            aw_push;
  logic      [1:0] aw_level;

  assign aw_push = issue && burst_start;
  assign aw_room = (aw_level < 2'd2);

  always_comb begin
    aw_in       = '0;
    aw_in.addr  = {line_q, AXI_BEAT_SHIFT'(0)};
    aw_in.len   = AXI_LEN_W'(burst_beats - 1'b1);
    aw_in.size  = 3'(AXI_BEAT_SHIFT);
    aw_in.burst = AXI_BURST_INCR;
    // Non-bufferable, so a write response comes from the final destination
    aw_in.cache = AXI_CACHE_WRITE;
  end

  logic aw_in_ready;

  ivm_fifo #(
      .data_t(axi_addr_t),
      .DEPTH (2)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_push),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(aw_valid_o),
      .out_ready(aw_ready_i),
      .out_data (aw_o),
      .level    (aw_level)
  );

  // One tag per burst from its address to its response. The tag queue level
  // is the outstanding count, and every ID is zero, so responses come in order.
  tag_t                     tag_in;
  tag_t                     tag_head;
  logic                     tag_valid;
  logic                     tag_in_ready;
  logic [OUTSTANDING_W-1:0] tag_level;
  logic                     response;

  always_comb begin
    tag_in            = '0;
    tag_in.status     = (mode_q == MODE_STATUS);
    tag_in.bank       = cur_bank_q;
    tag_in.group      = cur_group_q;
    tag_in.group_last = (32'(beat_q) + 32'(burst_beats) == RECORD_BEATS);
  end

  ivm_fifo #(
      .data_t(tag_t),
      .DEPTH (AXI_WRITE_OUTSTANDING)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_push),
      .in_ready (tag_in_ready),
      .in_data  (tag_in),
      .out_valid(tag_valid),
      .out_ready(b_valid_i),
      .out_data (tag_head),
      .level    (tag_level)
  );

  assign tag_full              = (tag_level == OUTSTANDING_W'(AXI_WRITE_OUTSTANDING));
  assign b_ready_o             = tag_valid;
  assign response              = b_valid_i && tag_valid;

  // --------------------------------------------------------------------------
  // State and responses
  // --------------------------------------------------------------------------

  assign idle_o                = (mode_q == MODE_IDLE);
  assign group_busy_o          = (mode_q == MODE_GROUP);
  assign tag_full_o            = tag_full;
  assign outstanding_o         = 4'(tag_level);
  assign burst_start_o         = aw_push && (mode_q == MODE_GROUP);
  assign burst_bank_o          = cur_bank_q;
  assign response_o            = response;
  assign response_status_o     = tag_head.status;
  assign response_bank_o       = tag_head.bank;
  assign response_group_o      = tag_head.group;
  assign response_group_last_o = tag_head.group_last;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (RECORD_BEATS >= SIDE_BEATS + 4)
    else $error("ivm_axi_master_write: records shorter than the read pipeline");
  end

  assert property (@(posedge clk) disable iff (!rst_n) aw_push |-> aw_in_ready && tag_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_i |-> tag_valid);

  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));

  // A record starts only from idle
  assert property (@(posedge clk) disable iff (!rst_n)
                   group_start_i || status_start_i |-> (mode_q == MODE_IDLE));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
