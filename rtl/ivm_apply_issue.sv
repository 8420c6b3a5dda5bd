// ============================================================================
// ivm_apply_issue.sv
// Pass sequencing and operand selection of the current group
// ============================================================================

module ivm_apply_issue
  import ivm_pkg::*;
#(
    parameter  ivm_cfg_t CFG       = CFG_FULL,
    localparam int       NUM_ANT   = CFG.NUM_ANT,
    localparam int       NUM_COL   = CFG.NUM_COLUMN,
    localparam int       NUM_PASS  = num_pass(CFG),
    localparam int       PASS_W    = (NUM_PASS > 1) ? $clog2(NUM_PASS) : 1,
    localparam int       NPASS_W   = $clog2(NUM_PASS + 1),
    localparam int       SHIFT_R_W = 6,
    localparam int       SHIFT_L_W = 5,
    localparam int       ANT_W     = NUM_ANT * IQ_W
) (
    input logic clk,
    input logic rst_n,

    // Shadow group context
    input  logic                                                next_valid,
    output logic                                                next_take,
    input  ivm_dir_e                                            next_dir,
    input  logic                                                next_zero,
    input  logic     [ NPASS_W-1:0]                             next_num_pass,
    input  logic     [NUM_PASS-1:0][NUM_COL-1:0]                next_col_active,
    input  logic     [NUM_PASS-1:0][NUM_COL-1:0][   LANE_W-1:0] next_lane,
    input  logic     [NUM_PASS-1:0][NUM_COL-1:0][SHIFT_R_W-1:0] next_shift_right,
    input  logic     [NUM_PASS-1:0][NUM_COL-1:0][SHIFT_L_W-1:0] next_shift_left,
    input  logic     [NUM_LANE-1:0]                             next_lane_active,

    // Buffered downlink subcarriers
    input  logic                    dl_valid,
    output logic                    dl_ready,
    input  logic [LAYER_DATA_W-1:0] dl_data,
    input  logic [LAYER_USER_W-1:0] dl_user,
    input  logic                    dl_last,
    input  logic                    dl_zero,

    // Buffered uplink subcarriers
    input  logic                    ul_valid,
    output logic                    ul_ready,
    input  logic [       ANT_W-1:0] ul_data,
    input  logic [LAYER_USER_W-1:0] ul_user,
    input  logic                    ul_last,
    input  logic                    ul_zero,

    // Output room, one subcarrier each
    input  logic [1:0] credit,
    output logic [1:0] issue_subcarrier,
    input  logic       sinr_done,

    // Weight copy
    output logic [NUM_COL-1:0] swap,

    // Operands of the pass in flight
    output logic     [NUM_COL-1:0]           op_valid,
    output ivm_dir_e                         op_dir,
    output logic     [ PASS_W-1:0]           op_pass,
    output logic     [NUM_COL-1:0][IQ_W-1:0] op_layer_sample,
    output logic     [NUM_ANT-1:0][IQ_W-1:0] op_ant_sample,

    // Control of the pass in flight
    output logic                                       pass_valid,
    output ivm_dir_e                                   pass_dir,
    output logic                                       pass_zero,
    output logic                                       pass_first,
    output logic                                       pass_last,
    output logic     [     NUM_COL-1:0]                pass_col_active,
    output logic     [     NUM_COL-1:0][   LANE_W-1:0] pass_lane,
    output logic     [     NUM_COL-1:0][SHIFT_R_W-1:0] pass_shift_right,
    output logic     [     NUM_COL-1:0][SHIFT_L_W-1:0] pass_shift_left,
    output logic     [LAYER_USER_W-1:0]                pass_user,
    output logic                                       pass_symbol_last,

    // Lanes of the open uplink symbol for its SINR
    input  logic                sinr_clear,
    output logic [NUM_LANE-1:0] sinr_lane_active
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  localparam int SC_W = $clog2(CFG.GROUP_SUBCARRIERS);

  typedef logic [SC_W-1:0] sc_t;
  typedef logic [PASS_W-1:0] pass_t;

  localparam sc_t SC_LAST = sc_t'(CFG.GROUP_SUBCARRIERS - 1);

  // --------------------------------------------------------------------------
  // Current group
  // --------------------------------------------------------------------------

  logic                                                    valid_q;
  ivm_dir_e                                                dir_q;
  logic                                                    zero_q;
  logic                                                    weights_pending_q;
  logic     [     NPASS_W-1:0]                             num_pass_q;
  logic     [    NUM_PASS-1:0][NUM_COL-1:0]                col_active_q;
  logic     [    NUM_PASS-1:0][NUM_COL-1:0][   LANE_W-1:0] lane_q;
  logic     [    NUM_PASS-1:0][NUM_COL-1:0][SHIFT_R_W-1:0] shift_right_q;
  logic     [    NUM_PASS-1:0][NUM_COL-1:0][SHIFT_L_W-1:0] shift_left_q;
  sc_t                                                     sc_q;
  pass_t                                                   pass_q;

  // --------------------------------------------------------------------------
  // Issue decision
  // --------------------------------------------------------------------------

  logic                                                    head_valid;
  logic                                                    head_last;
  logic                                                    head_zero;
  logic     [LAYER_USER_W-1:0]                             head_user;
  logic                                                    subcarrier_zero;
  logic                                                    first_pass;
  logic                                                    last_pass;
  logic                                                    issue;
  logic                                                    pop;
  logic                                                    group_end;

  always_comb begin
    if (dir_q == DIR_UL) begin
      head_valid = ul_valid;
      head_last  = ul_last;
      head_zero  = ul_zero;
      head_user  = ul_user;
    end else begin
      head_valid = dl_valid;
      head_last  = dl_last;
      head_zero  = dl_zero;
      head_user  = dl_user;
    end
  end

  assign subcarrier_zero = zero_q || head_zero;
  assign first_pass = (pass_q == '0);
  assign last_pass = subcarrier_zero || (NPASS_W'(pass_q) + 1'b1 == num_pass_q);

  // Output room is reserved by the first pass of a subcarrier. The uplink
  // tlast beat also waits for the SINR of its symbol.
  assign issue = valid_q && head_valid && (!first_pass || credit[dir_q])
              && !((dir_q == DIR_UL) && head_last && !sinr_done);

  assign pop = issue && last_pass;
  assign group_end = pop && (sc_q == SC_LAST);
  assign next_take = next_valid && (!valid_q || group_end);

  assign dl_ready = pop && (dir_q == DIR_DL);
  assign ul_ready = pop && (dir_q == DIR_UL);

  always_comb begin
    issue_subcarrier        = '0;
    issue_subcarrier[dir_q] = issue && first_pass;
  end

  always_comb begin
    swap = '0;
    if (issue && weights_pending_q) begin
      swap = col_active_q[0];
    end
  end

  // --------------------------------------------------------------------------
  // Group sequencing
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q           <= 1'b0;
      dir_q             <= DIR_DL;
      zero_q            <= 1'b1;
      weights_pending_q <= 1'b0;
      num_pass_q        <= NPASS_W'(1);
      sc_q              <= '0;
      pass_q            <= '0;
    end else begin
      if (issue) begin
        weights_pending_q <= 1'b0;
        pass_q            <= last_pass ? '0 : pass_q + 1'b1;
      end
      if (pop) begin
        sc_q <= (sc_q == SC_LAST) ? '0 : sc_q + 1'b1;
      end
      if (group_end) begin
        valid_q <= 1'b0;
      end
      if (next_take) begin
        valid_q           <= 1'b1;
        dir_q             <= next_dir;
        zero_q            <= next_zero;
        weights_pending_q <= !next_zero;
        num_pass_q        <= next_num_pass;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (next_take) begin
      col_active_q  <= next_col_active;
      lane_q        <= next_lane;
      shift_right_q <= next_shift_right;
      shift_left_q  <= next_shift_left;
    end
  end

  // --------------------------------------------------------------------------
  // SINR lanes
  // --------------------------------------------------------------------------

  // Every computed group of the symbol adds its lanes, so the groups of two
  // descriptors with different layer maps all report
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sinr_lane_active <= '0;
    end else if (sinr_clear) begin
      sinr_lane_active <= '0;
    end else if (next_take && (next_dir == DIR_UL) && !next_zero) begin
      sinr_lane_active <= sinr_lane_active | next_lane_active;
    end
  end

  // --------------------------------------------------------------------------
  // Operand registers
  // --------------------------------------------------------------------------

  logic [NUM_COL-1:0] active;

  assign active = subcarrier_zero ? '0 : col_active_q[pass_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid   <= '0;
      pass_valid <= 1'b0;
    end else begin
      op_valid   <= issue ? active : '0;
      pass_valid <= issue;
    end
  end

  // Idle operands are loaded with zero so the multipliers see no activity
  always_ff @(posedge clk) begin
    if (issue) begin
      op_dir  <= dir_q;
      op_pass <= pass_q;
      for (int c = 0; c < NUM_COL; c++) begin
        op_layer_sample[c] <= '0;
        if (active[c] && (dir_q == DIR_DL)) begin
          op_layer_sample[c] <= dl_data[lane_q[pass_q][c]*IQ_W+:IQ_W];
        end
      end
      if (first_pass) begin
        for (int a = 0; a < NUM_ANT; a++) begin
          op_ant_sample[a] <= ((dir_q == DIR_UL) && !subcarrier_zero) ? ul_data[a*IQ_W+:IQ_W] : '0;
        end
      end

      pass_dir         <= dir_q;
      pass_zero        <= subcarrier_zero;
      pass_first       <= first_pass;
      pass_last        <= last_pass;
      pass_col_active  <= active;
      pass_lane        <= lane_q[pass_q];
      pass_shift_right <= shift_right_q[pass_q];
      pass_shift_left  <= shift_left_q[pass_q];
      pass_user        <= head_user;
      pass_symbol_last <= head_last;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) valid_q |-> (int'(pass_q) < NUM_PASS));

  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_q && !zero_q |-> (num_pass_q != '0) && (int'(num_pass_q) <= NUM_PASS));

  // The head subcarrier stays in place until its last pass
  assert property (@(posedge clk) disable iff (!rst_n)
                   issue && !last_pass |=> head_valid && (pass_q != '0));

  // The tlast beat of a symbol is the last subcarrier of a group
  assert property (@(posedge clk) disable iff (!rst_n) pop && head_last |-> (sc_q == SC_LAST));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
