// ============================================================================
// ivm_solve_stream.sv
// Substitution program of one weight set
// ============================================================================

module ivm_solve_stream
  import ivm_pkg::*;
  import ivm_num_pkg::*;
#(
    parameter  ivm_cfg_t CFG    = CFG_FULL,
    parameter  bit       UPLINK = 1'b0,
    localparam int       TRI    = tri_size(CFG.NUM_LAYER),
    localparam int       TRI_AW = $clog2(TRI)
) (
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                                        start_i,
    input  logic        [  LAYER_W-1:0]                 last_layer_i,
    input  logic        [MAX_LAYER-1:0][ VEC_ROW_W-1:0] own_row_i,
    input  logic        [MAX_LAYER-1:0]                 peak_ready_i,
    input  logic        [MAX_LAYER-1:0][ROW_GAIN_W-1:0] gain_i,
    input  logic                                        fwd_rsp_i,
    input  logic                                        fwd_sat_i,
    input  logic                                        gained_i,
    input  logic                                        cal_enable_i,
    input  logic                                        cal_row_i,
    input  logic                                        cal_ready_i,
    input  logic                                        advance_i,
    output logic                                        busy_o,
    output logic                                        prescale_o,
    output logic                                        valid_o,
    output solve_step_t                                 step_o,
    output logic                                        fac_read_o,
    output logic        [   TRI_AW-1:0]                 fac_addr_o
);

  // --------------------------------------------------------------------------
  // Program
  // --------------------------------------------------------------------------

  typedef logic [LAYER_W-1:0] layer_t;
  typedef logic [VEC_ROW_W-1:0] row_t;
  typedef logic [TRI_AW-1:0] tri_addr_t;

  localparam int NL = CFG.NUM_LAYER;

  // The backward pass measures each finished row right after its scale: the
  // downlink its power, the uplink its gain and its own lane peak
  localparam int LAST_FILL = UPLINK ? 2 : 1;

  typedef enum logic [2:0] {
    STEP_PEAK     = 3'd0,
    STEP_PRESCALE = 3'd1,
    STEP_FWD      = 3'd2,
    STEP_CHECK    = 3'd3,
    STEP_RESCALE  = 3'd4,
    STEP_BWD      = 3'd5,
    STEP_END      = 3'd6
  } stream_phase_e;

  // Prescale and forward ops still waiting for their response
  localparam int FLIGHT_W = 5;

  function automatic tri_addr_t lower_index(layer_t row, layer_t col);
    tri_addr_t base;
    base = '0;
    for (int r = 0; r < NL; r++) begin
      if (row == layer_t'(r)) begin
        base = tri_addr_t'(lower_base(r));
      end
    end
    return base + tri_addr_t'(col);
  endfunction

  function automatic row_t work_row(layer_t layer);
    return (UPLINK ? row_t'(ROW_UL) : row_t'(ROW_DL)) + row_t'(layer);
  endfunction

  stream_phase_e                  phase_q;
  layer_t                         col_q;
  layer_t                         row_q;
  logic          [           1:0] fill_q;
  logic                           last_row;
  logic                           safe_q;
  logic                           sat_q;
  logic          [  FLIGHT_W-1:0] flight_q;
  logic                           fwd_issue;
  logic                           check_done;
  logic          [ROW_GAIN_W-1:0] row_gain;

  assign busy_o     = (phase_q != STEP_END);
  assign prescale_o = (phase_q == STEP_PRESCALE);
  assign last_row   = (row_q == last_layer_i);
  assign row_gain   = (UPLINK && !safe_q) ? gain_i[row_q] : '0;

  // The prescale of a row waits for its peak, and the check for the last
  // forward response of the set. A calibrated prescale also waits for the
  // copy of its table, which the copy rules of the weight engine make
  // finish earlier.
  logic calibrated;

  assign calibrated = !UPLINK && cal_enable_i;

  always_comb begin
    unique case (phase_q)
      STEP_PRESCALE:        valid_o = UPLINK ? peak_ready_i[row_q] : (!calibrated || cal_ready_i);
      STEP_CHECK, STEP_END: valid_o = 1'b0;
      default:              valid_o = 1'b1;
    endcase
  end

  // Result tags
  result_tag_t power_tag;
  result_tag_t fwd_tag;

  assign power_tag = '{read: 1'b0, kind: RESULT_LAYER_POWER, layer: col_q};
  assign fwd_tag   = UPLINK ? '{read: 1'b0, kind: RESULT_FWD, layer: row_q} : '0;

  always_comb begin
    step_o       = '0;
    step_o.set   = UPLINK;
    step_o.layer = row_q;
    fac_read_o   = 1'b0;
    fac_addr_o   = '0;
    unique case (phase_q)
      STEP_PEAK: begin
        step_o.op    = VOP_POWER;
        step_o.row_a = own_row_i[row_q];
        step_o.first = 1'b1;
        step_o.last  = 1'b1;
        step_o.tag   = VEC_TAG_W'(result_tag_t'{read: 1'b0, kind: RESULT_ROW_PEAK, layer: row_q});
      end
      STEP_PRESCALE: begin
        step_o.op    = VOP_SCALE;
        step_o.coef  = COEF_PRESCALE;
        step_o.row_a = own_row_i[row_q];
        step_o.row_b = work_row(row_q);
        step_o.tag   = VEC_TAG_W'(fwd_tag);
        step_o.gain  = row_gain;
        if (calibrated) begin
          step_o.op    = VOP_CMUL;
          step_o.coef  = COEF_CAL;
          step_o.row_b = row_t'(ROW_CAL) + row_t'(cal_row_i);
          step_o.row_w = work_row(row_q);
        end
      end
      STEP_FWD: begin
        step_o.row_a = work_row(col_q);
        step_o.row_b = work_row(row_q);
        step_o.tag   = VEC_TAG_W'(fwd_tag);
        step_o.gain  = row_gain;
        fac_read_o   = 1'b1;
        if (row_q == col_q) begin
          step_o.op   = VOP_SCALE;
          step_o.coef = COEF_FWD_SCALE;
          fac_addr_o  = lower_index(col_q, col_q);
        end else begin
          step_o.op   = VOP_UPDATE;
          step_o.coef = COEF_FWD_UPDATE;
          fac_addr_o  = lower_index(row_q, col_q);
        end
      end
      STEP_RESCALE: begin
        step_o.op    = VOP_SCALE;
        step_o.coef  = COEF_RESCALE;
        step_o.row_a = work_row(row_q);
        step_o.row_b = work_row(row_q);
      end
      STEP_BWD: begin
        step_o.row_a = work_row(col_q);
        step_o.row_b = work_row(row_q);
        if (fill_q == 2'd0) begin
          fac_read_o = 1'b1;
          if (row_q == col_q) begin
            step_o.op   = VOP_SCALE;
            step_o.coef = COEF_BWD_SCALE;
            fac_addr_o  = lower_index(col_q, col_q);
          end else begin
            step_o.op   = VOP_UPDATE;
            step_o.coef = COEF_BWD_UPDATE;
            fac_addr_o  = lower_index(col_q, row_q);
          end
        end else if (!UPLINK) begin
          step_o.op  = VOP_DOT;
          step_o.tag = VEC_TAG_W'(power_tag);
        end else if (fill_q == 2'd1) begin
          step_o.op    = VOP_DOT;
          step_o.row_b = own_row_i[col_q];
          step_o.tag   = VEC_TAG_W'(result_tag_t'{read: 1'b0, kind: RESULT_GAIN, layer: col_q});
        end else begin
          step_o.op    = VOP_POWER;
          step_o.first = 1'b1;
          step_o.last  = 1'b1;
          step_o.tag   = VEC_TAG_W'(result_tag_t'{read: 1'b0, kind: RESULT_UL_PEAK, layer: col_q});
        end
      end
      default: ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  // Uplink prescale and forward steps carry the forward tag, so the check
  // can count their responses
  assign fwd_issue  = UPLINK && advance_i && ((phase_q == STEP_PRESCALE) || (phase_q == STEP_FWD));
  assign check_done = (phase_q == STEP_CHECK) && (flight_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight_q <= '0;
      sat_q    <= 1'b0;
    end else begin
      flight_q <= flight_q + FLIGHT_W'(fwd_issue) - FLIGHT_W'(fwd_rsp_i);
      if (start_i || check_done) begin
        sat_q <= 1'b0;
      end else if (fwd_rsp_i && fwd_sat_i) begin
        sat_q <= 1'b1;
      end
    end
  end

  // A forward pass that clipped a lane with a row gain is run once more at
  // the set prescale
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= STEP_END;
      col_q   <= '0;
      row_q   <= '0;
      fill_q  <= '0;
      safe_q  <= 1'b0;
    end else if (start_i) begin
      phase_q <= UPLINK ? STEP_PEAK : STEP_PRESCALE;
      col_q   <= '0;
      row_q   <= '0;
      fill_q  <= '0;
      safe_q  <= 1'b0;
    end else if (check_done) begin
      row_q <= '0;
      if (sat_q && gained_i && !safe_q) begin
        phase_q <= STEP_PRESCALE;
        col_q   <= '0;
        safe_q  <= 1'b1;
      end else begin
        phase_q <= STEP_RESCALE;
      end
    end else if (advance_i) begin
      unique case (phase_q)
        STEP_PEAK: begin
          if (last_row) begin
            phase_q <= STEP_PRESCALE;
            row_q   <= '0;
          end else begin
            row_q <= row_q + 1'b1;
          end
        end
        STEP_PRESCALE: begin
          if (last_row) begin
            phase_q <= STEP_FWD;
            row_q   <= '0;
          end else begin
            row_q <= row_q + 1'b1;
          end
        end
        STEP_FWD: begin
          if (!last_row) begin
            row_q <= row_q + 1'b1;
          end else if (col_q == last_layer_i) begin
            phase_q <= UPLINK ? STEP_CHECK : STEP_RESCALE;
            row_q   <= '0;
          end else begin
            col_q <= col_q + 1'b1;
            row_q <= col_q + 1'b1;
          end
        end
        STEP_RESCALE: begin
          if (last_row) begin
            phase_q <= STEP_BWD;
          end else begin
            row_q <= row_q + 1'b1;
          end
        end
        STEP_BWD: begin
          if ((row_q == col_q) && (fill_q != 2'(LAST_FILL))) begin
            fill_q <= fill_q + 1'b1;
          end else begin
            fill_q <= '0;
            if (row_q != '0) begin
              row_q <= row_q - 1'b1;
            end else if (col_q == '0) begin
              phase_q <= STEP_END;
            end else begin
              col_q <= col_q - 1'b1;
              row_q <= col_q - 1'b1;
            end
          end
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) advance_i |-> valid_o);

  assert property (@(posedge clk) disable iff (!rst_n)
                   valid_o |-> (row_q <= last_layer_i) && (col_q <= last_layer_i));

  assert property (@(posedge clk) disable iff (!rst_n)
                   fill_q != '0 |-> (phase_q == STEP_BWD) && (row_q == col_q));

  assert property (@(posedge clk) disable iff (!rst_n) fwd_rsp_i |-> (flight_q != '0) || fwd_issue);

  assert property (@(posedge clk) disable iff (!rst_n) !(&flight_q));

  // One repeat at most
  assert property (@(posedge clk) disable iff (!rst_n)
                   check_done && safe_q |=> (phase_q == STEP_RESCALE));

  assert property (@(posedge clk) disable iff (!rst_n)
                   ((phase_q != STEP_PEAK) && (phase_q != STEP_CHECK)) || UPLINK);

  // Only the downlink prescale is calibrated
  if (UPLINK) begin : g_uplink_check
    assert property (@(posedge clk) disable iff (!rst_n) valid_o |-> (step_o.op != VOP_CMUL));
  end else begin : g_downlink_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     valid_o && (step_o.op == VOP_CMUL) |-> (phase_q == STEP_PRESCALE));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
