// ============================================================================
// ivm_axi_master_pack.sv
// Record beat assembly and write data queue
// ============================================================================

module ivm_axi_master_pack
  import ivm_pkg::*;
#(
    parameter  ivm_cfg_t CFG           = CFG_FULL,
    parameter  type      axi_wdata_t   = ivm_pkg::ivm_axi_wdata_t,
    parameter  type      beat_t        = ivm_pkg::ivm_axim_beat_t,
    parameter  type      record_t      = ivm_pkg::ivm_axim_record_t,
    parameter  type      side_wr_t     = ivm_pkg::ivm_side_wr_t,
    parameter  type      ws_rd_rsp_t   = ivm_pkg::ivm_ws_rd_rsp_t,
    parameter  type      side_rd_rsp_t = ivm_pkg::ivm_side_rd_rsp_t,
    parameter  int       W_DEPTH       = 4,
    localparam int       W_LEVEL_W     = $clog2(W_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    /* verilator lint_off UNUSEDSIGNAL */
    // Only the bank, group and gains of the side write are kept
    input side_wr_t side_wr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Gain read, issued with the gain beat
    input logic               gain_read_i,
    input logic               gain_bank_i,
    input logic [GROUP_W-1:0] gain_group_i,

    // Beat at the data stage, with the reads it asked for
    input beat_t                      beat_i,
    input logic         [ SLOT_W-1:0] slot_i,
    input logic         [GROUP_W-1:0] group_i,
    input record_t                    record_i,
    input ws_rd_rsp_t                 ws_rd_rsp_i,
    input side_rd_rsp_t               side_rd_rsp_i,

    // Side fields of the current record
    output logic             muted_o,
    output logic [LAYER_W:0] layers_o,

    // Write data
    output logic                       w_valid_o,
    output axi_wdata_t                 w_o,
    input  logic                       w_ready_i,
    output logic       [W_LEVEL_W-1:0] w_level_o
);

  localparam int NUM_BANK = 2;
  localparam int GAIN_DEPTH = NUM_BANK * CFG.NUM_GROUP;
  localparam int GAIN_AW = $clog2(GAIN_DEPTH);
  localparam int WORDS = AXI_DATA_W / 32;

  localparam logic [GAIN_W-1:0] GAIN_ONE = GAIN_W'(1) << (GAIN_W - 1);

  // --------------------------------------------------------------------------
  // Gains of every written group
  // --------------------------------------------------------------------------

  // The weight store keeps only the sums of the gains, so each group's own
  // are kept here. The error field is formed again from the gain, except for
  // a group whose errors are all zero (ul_noise 0), which is flagged.
  logic [MAX_LAYER*GAIN_W-1:0] gain_rdata;
  logic [MAX_LAYER*GAIN_W-1:0] gain_rdata_q;

  function automatic logic [GAIN_AW-1:0] gain_addr(logic bank, logic [GROUP_W-1:0] group);
    return GAIN_AW'(bank ? CFG.NUM_GROUP : 0) + GAIN_AW'(group);
  endfunction

  ivm_ram_1r1w #(
      .WIDTH(MAX_LAYER * GAIN_W),
      .DEPTH(GAIN_DEPTH)
  ) u_gain_ram (
      .clk  (clk),
      .re   (gain_read_i),
      .raddr(gain_addr(gain_bank_i, gain_group_i)),
      .rdata(gain_rdata),
      .we   (side_wr_i.valid),
      .waddr(gain_addr(side_wr_i.bank, side_wr_i.group)),
      .wdata(side_wr_i.gain)
  );

  logic [GAIN_DEPTH-1:0] error_zero_q;
  logic                  error_zero_rdata;
  logic                  error_zero_rdata_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_zero_q <= '0;
    end else if (side_wr_i.valid) begin
      error_zero_q[gain_addr(side_wr_i.bank, side_wr_i.group)] <= (side_wr_i.error == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (gain_read_i) begin
      error_zero_rdata <= error_zero_q[gain_addr(gain_bank_i, gain_group_i)];
    end
  end

  // One more stage matches the read latency of the weight store
  always_ff @(posedge clk) begin
    gain_rdata_q       <= gain_rdata;
    error_zero_rdata_q <= error_zero_rdata;
  end

  // --------------------------------------------------------------------------
  // Side fields
  // --------------------------------------------------------------------------

  logic [    LAYER_W:0] side_layers;
  logic                 record_muted_q;
  logic [    LAYER_W:0] record_layers_q;
  logic [MAX_LAYER-1:0] record_collapsed_q;

  always_comb begin
    side_layers = '0;
    for (int user = 0; user < MAX_LAYER; user++) begin
      side_layers = side_layers + (LAYER_W + 1)'(side_rd_rsp_i.side.own_mask[user]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_muted_q     <= 1'b0;
      record_layers_q    <= '0;
      record_collapsed_q <= '0;
    end else if (beat_i.valid && (beat_i.kind == BEAT_SIDE)) begin
      record_muted_q     <= side_rd_rsp_i.side.muted;
      record_layers_q    <= side_layers;
      record_collapsed_q <= side_rd_rsp_i.side.collapsed;
    end
  end

  assign muted_o  = record_muted_q;
  assign layers_o = record_layers_q;

  logic [MAX_LAYER-1:0][GAIN_W-1:0] record_gain_q;
  logic                             record_error_zero_q;

  always_ff @(posedge clk) begin
    if (beat_i.valid && (beat_i.kind == BEAT_GAIN)) begin
      record_gain_q       <= gain_rdata_q;
      record_error_zero_q <= error_zero_rdata_q;
    end
  end

  // --------------------------------------------------------------------------
  // Beat data
  // --------------------------------------------------------------------------

  function automatic logic [31:0] weight_word(logic [WEIGHT_IQ_W-1:0] weight);
    logic [WEIGHT_W-1:0] re;
    logic [WEIGHT_W-1:0] im;
    re = weight[WEIGHT_W-1:0];
    im = weight[WEIGHT_IQ_W-1:WEIGHT_W];
    return {
      {(SAMPLE_W - WEIGHT_W) {im[WEIGHT_W-1]}}, im, {(SAMPLE_W - WEIGHT_W) {re[WEIGHT_W-1]}}, re
    };
  endfunction

  // Uplink exponents, four layers per word, then the calibration binding
  localparam int SIDE_UL_EXP_WORD = 5;
  localparam int SIDE_CAL_WORD = 9;

  logic [    WORDS-1:0][      31:0] beat_words;
  logic [MAX_LAYER-1:0][GAIN_W-1:0] gain_now;

  assign gain_now = gain_rdata_q;

  always_comb begin
    beat_words = '0;
    case (beat_i.kind)
      BEAT_SIDE: begin
        beat_words[0][7:0]             = slot_i;
        beat_words[0][14:8]            = group_i;
        beat_words[0][16]              = side_rd_rsp_i.side.muted;
        beat_words[0][28:24]           = side_layers;
        beat_words[1][15:0]            = side_rd_rsp_i.side.own_mask;
        beat_words[1][31:16]           = side_rd_rsp_i.side.collapsed;
        {beat_words[3], beat_words[2]} = side_rd_rsp_i.side.layer_map;
        beat_words[4][7:0]             = side_rd_rsp_i.side.dl_exp;
        beat_words[4][19:16]           = 4'(side_rd_rsp_i.side.rank);
        for (int layer = 0; layer < MAX_LAYER; layer++) begin
          beat_words[SIDE_UL_EXP_WORD+layer/4][8*(layer%4)+:8] = side_rd_rsp_i.side.ul_exp[layer];
        end
        beat_words[SIDE_CAL_WORD][CAL_COUNT_W-1:0] = side_rd_rsp_i.side.cal_count;
        beat_words[SIDE_CAL_WORD][CAL_COUNT_W]     = side_rd_rsp_i.side.cal_enable;
      end
      BEAT_GAIN: begin
        for (int layer = 0; layer < MAX_LAYER; layer++) begin
          beat_words[layer] = 32'(gain_now[layer]);
        end
      end
      BEAT_ERROR: begin
        for (int layer = 0; layer < MAX_LAYER; layer++) begin
          if (!record_muted_q && !record_error_zero_q
              && ((LAYER_W + 1)'(layer) < record_layers_q) && !record_collapsed_q[layer]) begin
            beat_words[layer] = 32'(GAIN_ONE - record_gain_q[layer]);
          end
        end
      end
      BEAT_WEIGHT: begin
        if (beat_i.read) begin
          for (int antenna = 0; antenna < WS_ANT_WORD; antenna++) begin
            beat_words[antenna] = weight_word(ws_rd_rsp_i.data[WEIGHT_IQ_W*antenna+:WEIGHT_IQ_W]);
          end
        end
      end
      BEAT_STATUS: begin
        beat_words[0][7:0] = record_i.slot;
        beat_words[0][9:8] = record_i.status;
        beat_words[0][19:16] = (record_i.status == AXIM_STATUS_OK) ? 4'd0
                             : (record_i.status == AXIM_STATUS_INCOMPLETE) ? 4'(ERR_DESC_REJECT)
                             : 4'(ERR_AXI);
        beat_words[0][31] = record_i.phase;
        beat_words[1] = 32'(record_i.groups);
        beat_words[2] = record_i.number;
        beat_words[3][15:0] = record_i.ring_index;
        beat_words[3][17:16] = record_i.resp;
        beat_words[4][15:0] = record_i.first_index;
        beat_words[4][31:16] = record_i.last_index;
        beat_words[5][15:0] = record_i.rejected;
        beat_words[5][31:16] = record_i.lost;
      end
      default: ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Write data queue
  // --------------------------------------------------------------------------

  axi_wdata_t w_in;
  logic       w_in_ready;

  always_comb begin
    w_in      = '0;
    w_in.data = beat_words;
    w_in.strb = '1;
    w_in.last = beat_i.last;
  end

  ivm_fifo #(
      .data_t(axi_wdata_t),
      .DEPTH (W_DEPTH)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_i.valid),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(w_valid_o),
      .out_ready(w_ready_i),
      .out_data (w_o),
      .level    (w_level_o)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // Room was counted when the beat was issued
  assert property (@(posedge clk) disable iff (!rst_n) beat_i.valid |-> w_in_ready);

  // Reads complete exactly when the beat reaches this stage
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_i.valid && beat_i.read && (beat_i.kind == BEAT_WEIGHT)
                   |-> ws_rd_rsp_i.valid);
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_i.valid && (beat_i.kind == BEAT_SIDE) |-> side_rd_rsp_i.valid);

  // A group read out of its bank has been written there
  assert property (@(posedge clk) disable iff (!rst_n)
                   beat_i.valid && (beat_i.kind == BEAT_SIDE) |-> side_rd_rsp_i.scheduled);

  assert property (@(posedge clk) disable iff (!rst_n)
                   w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));

  // The error field is the complement of the gain or zero throughout, so only
  // the gain and one flag are kept
  logic [LAYER_W:0] written_layers;

  always_comb begin
    written_layers = '0;
    for (int user = 0; user < MAX_LAYER; user++) begin
      written_layers = written_layers + (LAYER_W + 1)'(side_wr_i.side.own_mask[user]);
    end
  end

  for (genvar layer = 0; layer < MAX_LAYER; layer++) begin : g_error_assert
    assert property (@(posedge clk) disable iff (!rst_n)
                     side_wr_i.valid && (side_wr_i.error != '0) |-> side_wr_i.error[layer]
                         == ((!side_wr_i.side.muted && ((LAYER_W + 1)'(layer) < written_layers)
                              && !side_wr_i.side.collapsed[layer])
                             ? GAIN_ONE - side_wr_i.gain[layer] : '0));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
