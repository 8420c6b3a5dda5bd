// ============================================================================
// ivm_regs_cal.sv
// Calibration shadow table, commit control and status
// ============================================================================

module ivm_regs_cal
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG        = CFG_FULL,
    parameter type      reg_req_t  = ivm_pkg::ivm_reg_req_t,
    parameter type      cal_ctrl_t = ivm_pkg::ivm_cal_ctrl_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  reg_req_t                                     request_i,
    input  logic                                         take_i,
    input  logic                                         loaded_i,
    input  logic         [CAL_COUNT_W-1:0]               count_i,
    input  logic         [CAL_COUNT_W-1:0]               dl_count_i,
    input  logic         [CAL_COUNT_W-1:0]               ul_count_i,
    output logic                                         mapped_o,
    output logic         [AXIL_DATA_W-1:0]               read_data_o,
    output logic                                         defer_o,
    output logic                                         answer_o,
    output logic                                         refused_o,
    output ivm_err_evt_t                                 err_o,
    output cal_ctrl_t                                    cal_ctrl_o,
    output logic         [CFG.NUM_ANT-1:0][CAL_IQ_W-1:0] cal_table_o,
    output logic         [CAL_SHIFT_W-1:0]               cal_shift_o
);

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  typedef logic [AXIL_ADDR_W-1:0] addr_t;
  typedef logic [AXIL_DATA_W-1:0] word_t;

  localparam addr_t ADDR_CAL_CTRL = 12'h260;
  localparam addr_t ADDR_CAL_STATUS = 12'h264;
  localparam addr_t ADDR_CAL_COEF = 12'h300;

  localparam int WINDOW_WORDS = 64;
  localparam int INDEX_W = $clog2(WINDOW_WORDS);
  localparam int WINDOW_LSB = INDEX_W + 2;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [CAL_IQ_W-1:0] coef_t;
  typedef logic [2*CAL_W-1:0] power_t;

  // One bit per step of the table scale: power at most 2^26, 2^24, 2^22
  localparam int SCALE_STEPS = (1 << CAL_SHIFT_W) - 1;

  typedef logic [SCALE_STEPS-1:0] headroom_t;

  if (CFG.NUM_ANT > WINDOW_WORDS) begin : g_window_check
    $error("CAL_COEF window holds at most 64 antennas");
  end

  // --------------------------------------------------------------------------
  // Request decode
  // --------------------------------------------------------------------------

  addr_t  addr;
  index_t index;
  word_t  write_mask;
  logic   in_window;
  logic   write_ctrl;
  logic   write_window;

  assign addr  = {request_i.addr[AXIL_ADDR_W-1:2], 2'b00};
  assign index = addr[2+:INDEX_W];

  always_comb begin
    for (int lane = 0; lane < AXIL_DATA_W / 8; lane++) begin
      write_mask[8*lane+:8] = {8{request_i.wstrb[lane]}};
    end
  end

  assign in_window = (addr[AXIL_ADDR_W-1:WINDOW_LSB] == ADDR_CAL_COEF[AXIL_ADDR_W-1:WINDOW_LSB])
      && ({1'b0, index} < (INDEX_W + 1)'(CFG.NUM_ANT));

  assign write_ctrl = request_i.valid && request_i.write && (addr == ADDR_CAL_CTRL);
  assign write_window = request_i.valid && request_i.write && in_window;

  // --------------------------------------------------------------------------
  // Control and pending state
  // --------------------------------------------------------------------------

  logic pending_q;
  logic commit_q;
  logic enable_q;
  logic commit_enable_q;
  logic refuse_pending;
  logic accept_ctrl;
  logic commit;
  logic start_check;

  assign refuse_pending = (write_ctrl || write_window) && pending_q;
  assign accept_ctrl    = write_ctrl && !pending_q && request_i.wstrb[0];
  assign commit         = accept_ctrl && request_i.wdata[1];
  assign start_check    = write_window && !pending_q;

  // A loaded pulse before the take is ignored, so PENDING cannot fall while
  // the sequencer may still take the commit and the engine copy the table
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q       <= 1'b0;
      commit_q        <= 1'b0;
      enable_q        <= 1'b0;
      commit_enable_q <= 1'b0;
    end else begin
      if (accept_ctrl) begin
        enable_q <= request_i.wdata[0];
      end

      if (commit) begin
        commit_enable_q <= request_i.wdata[0];
      end

      if (commit) begin
        commit_q <= 1'b1;
      end else if (take_i) begin
        commit_q <= 1'b0;
      end

      if (commit) begin
        pending_q <= 1'b1;
      end else if (loaded_i && !commit_q) begin
        pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    cal_ctrl_o        = '0;
    cal_ctrl_o.enable = commit_enable_q;
    cal_ctrl_o.commit = commit_q;
  end

  // --------------------------------------------------------------------------
  // Shadow table
  // --------------------------------------------------------------------------

  coef_t [CFG.NUM_ANT-1:0] table_q;
  coef_t                   entry;

  always_comb begin
    entry = '0;
    for (int antenna = 0; antenna < CFG.NUM_ANT; antenna++) begin
      entry |= (index == index_t'(antenna)) ? table_q[antenna] : '0;
    end
  end

  // Range check pipeline
  logic                      merge_valid_q;
  index_t                    merge_index_q;
  coef_t                     merge_value_q;
  logic signed [  CAL_W-1:0] merge_re;
  logic signed [  CAL_W-1:0] merge_im;
  logic signed [2*CAL_W-1:0] square_re;
  logic signed [2*CAL_W-1:0] square_im;
  logic                      check_valid_q;
  index_t                    check_index_q;
  coef_t                     check_value_q;
  power_t                    check_power_q;
  logic                      out_of_range;

  assign merge_re  = merge_value_q[CAL_W-1:0];
  assign merge_im  = merge_value_q[CAL_IQ_W-1:CAL_W];
  assign square_re = (2 * CAL_W)'(merge_re) * (2 * CAL_W)'(merge_re);
  assign square_im = (2 * CAL_W)'(merge_im) * (2 * CAL_W)'(merge_im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_valid_q <= 1'b0;
      merge_index_q <= '0;
      merge_value_q <= '0;
      check_valid_q <= 1'b0;
      check_index_q <= '0;
      check_value_q <= '0;
      check_power_q <= '0;
    end else begin
      merge_valid_q <= start_check;
      check_valid_q <= merge_valid_q;
      if (start_check) begin
        merge_index_q <= index;
        merge_value_q <= (entry & ~write_mask) | (request_i.wdata & write_mask);
      end
      if (merge_valid_q) begin
        check_index_q <= merge_index_q;
        check_value_q <= merge_value_q;
        check_power_q <= power_t'(square_re) + power_t'(square_im);
      end
    end
  end

  assign out_of_range = check_power_q > CAL_MAG_LIMIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q <= {CFG.NUM_ANT{CAL_ONE}};
    end else if (check_valid_q && !out_of_range) begin
      table_q[check_index_q] <= check_value_q;
    end
  end

  assign cal_table_o = table_q;

  // --------------------------------------------------------------------------
  // Table scale
  // --------------------------------------------------------------------------

  headroom_t [CFG.NUM_ANT-1:0] headroom_q;
  headroom_t                   check_headroom;
  headroom_t                   table_headroom;
  logic      [CAL_SHIFT_W-1:0] table_shift;
  logic      [CAL_SHIFT_W-1:0] shift_q;

  always_comb begin
    for (int step = 1; step <= SCALE_STEPS; step++) begin
      check_headroom[step-1] = check_power_q <= (CAL_MAG_LIMIT >> (2 * step));
    end
  end

  // A reset entry of 1.0 has no headroom
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      headroom_q <= '0;
    end else if (check_valid_q && !out_of_range) begin
      headroom_q[check_index_q] <= check_headroom;
    end
  end

  always_comb begin
    table_headroom = '1;
    for (int antenna = 0; antenna < CFG.NUM_ANT; antenna++) begin
      table_headroom &= headroom_q[antenna];
    end
  end

  always_comb begin
    table_shift = '0;
    for (int step = 0; step < SCALE_STEPS; step++) begin
      table_shift += CAL_SHIFT_W'(table_headroom[step]);
    end
  end

  // The thermometer is counted into the shift a cycle after the entry is
  // written. The next request, and so any commit, comes a cycle later still.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_q <= '0;
    end else begin
      shift_q <= table_shift;
    end
  end

  assign cal_shift_o = shift_q;

  // --------------------------------------------------------------------------
  // Response and error event
  // --------------------------------------------------------------------------

  assign defer_o     = start_check;
  assign answer_o    = check_valid_q;
  assign refused_o   = refuse_pending || (check_valid_q && out_of_range);

  always_comb begin
    err_o       = '0;
    err_o.valid = refused_o;
    err_o.code  = refuse_pending ? ERR_CAL_PENDING : ERR_CAL_RANGE;
    if (refuse_pending) begin
      err_o.group = write_window ? GROUP_W'(index) : '0;
    end else begin
      err_o.group = GROUP_W'(check_index_q);
    end
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

  word_t status_value;

  always_comb begin
    status_value        = '0;
    status_value[0]     = pending_q;
    status_value[15:8]  = count_i;
    status_value[23:16] = dl_count_i;
    status_value[31:24] = ul_count_i;
  end

  always_comb begin
    mapped_o    = 1'b1;
    read_data_o = '0;
    if (addr == ADDR_CAL_CTRL) begin
      read_data_o[0] = enable_q;
    end else if (addr == ADDR_CAL_STATUS) begin
      read_data_o = status_value;
    end else if (in_window) begin
      read_data_o = entry;
    end else begin
      mapped_o = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // One access at a time, so nothing arrives while a window write is checked
  assert property (@(posedge clk) disable iff (!rst_n)
                   request_i.valid |-> !merge_valid_q && !check_valid_q);

  // The sequencer takes only a commit that is waiting, and the engine reports
  // a copy only of a commit that was taken
  assert property (@(posedge clk) disable iff (!rst_n) take_i |-> commit_q);

  assert property (@(posedge clk) disable iff (!rst_n) loaded_i |-> pending_q && !commit_q);

  // Commit and pending
  assert property (@(posedge clk) disable iff (!rst_n) commit_q |-> pending_q);

  assert property (@(posedge clk) disable iff (!rst_n) take_i |=> !cal_ctrl_o.commit);

  assert property (@(posedge clk) disable iff (!rst_n) $rose(commit_q) |-> $past(commit));

  assert property (@(posedge clk) disable iff (!rst_n) pending_q && !loaded_i |=> pending_q);

  assert property (@(posedge clk) disable iff (!rst_n) pending_q |=> $stable(table_q));

  assert property (@(posedge clk) disable iff (!rst_n) pending_q |=> $stable(shift_q));

  // The headroom bits of every entry form a thermometer
  for (genvar antenna = 0; antenna < CFG.NUM_ANT; antenna++) begin : g_headroom_check
    assert property (@(posedge clk) disable iff (!rst_n)
                     (headroom_q[antenna] & (headroom_q[antenna] + 1'b1)) == '0);
  end

  assert property (@(posedge clk) disable iff (!rst_n) answer_o |-> !request_i.valid);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
