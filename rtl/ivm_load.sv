// ============================================================================
// ivm_load.sv
// Channel rows from the ingest buffer into the row file
// ============================================================================

module ivm_load
  import ivm_pkg::*;
  import ivm_num_pkg::*;
#(
    parameter ivm_cfg_t CFG           = CFG_FULL,
    parameter type      engine_job_t  = ivm_pkg::ivm_engine_job_t,
    parameter type      buf_rd_req_t  = ivm_pkg::ivm_buf_rd_req_t,
    parameter type      buf_rd_rsp_t  = ivm_pkg::ivm_buf_rd_rsp_t,
    parameter type      buf_release_t = ivm_pkg::ivm_buf_release_t,
    parameter type      vop_req_t     = ivm_pkg::ivm_vop_req_t,
    parameter type      vop_rsp_t     = ivm_pkg::ivm_vop_rsp_t
) (
    input  logic                                         clk,
    input  logic                                         rst_n,
    input  engine_job_t                                  job_i,
    output logic                                         job_ready_o,
    output logic                                         done_o,
    output buf_rd_req_t                                  buf_rd_req_o,
    input  buf_rd_rsp_t                                  buf_rd_rsp_i,
    output buf_release_t                                 buf_release_o,
    output vop_req_t                                     vop_req_o,
    // Write responses are only counted
    /* verilator lint_off UNUSEDSIGNAL */
    input  vop_rsp_t                                     vop_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // Calibration row copy
    input  logic         [CFG.NUM_ANT-1:0][CAL_IQ_W-1:0] cal_table_i,
    input  logic         [CAL_SHIFT_W-1:0]               cal_shift_i,
    input  logic                                         cal_hold_i,
    output vop_req_t                                     cal_req_o,
    input  logic                                         cal_accept_i,
    input  logic                                         cal_rsp_i,
    output logic                                         cal_issuing_o,
    output logic                                         cal_busy_o,
    output logic                                         cal_row_o,
    output logic         [CAL_COUNT_W-1:0]               cal_count_o,
    output logic                                         cal_loaded_o
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int BEATS = chan_beats_per_row(CFG);
  localparam int BEAT_W = 2;
  localparam int LATENCY = BUF_READ_LATENCY;
  localparam int FIFO_DEPTH = LATENCY + 3;
  localparam int LEVEL_W = $clog2(FIFO_DEPTH + 1);
  localparam int COUNT_W = $clog2(LATENCY + FIFO_DEPTH + 2);

  typedef logic [CHAN_ROWS-1:0] row_mask_t;
  typedef logic [COUNT_W-1:0] count_t;

  localparam row_mask_t NULL_ROWS = row_mask_t'((1 << CFG.NUM_NULL) - 1);
  localparam row_mask_t OWN_ROWS = row_mask_t'(((1 << CFG.NUM_LAYER) - 1) << MAX_NULL);
  localparam logic [BEAT_W-1:0] LAST_BEAT = BEAT_W'(BEATS - 1);

  // One row beat on its way to the row file
  typedef struct packed {
    logic [VEC_ROW_W-1:0] row;
    logic [1:0]           quarter;
    logic                 last;
  } beat_tag_t;

  typedef struct packed {
    beat_tag_t              tag;
    logic [CHAN_DATA_W-1:0] data;
  } beat_t;

  // --------------------------------------------------------------------------
  // Job state
  // --------------------------------------------------------------------------

  logic                   active_q;
  logic                   done_q;
  row_mask_t              rows_left_q;
  logic      [BEAT_W-1:0] beat_q;
  logic      [       1:0] buf_index_q;
  logic                   copy_q;

  logic                   job_accept;
  logic                   job_empty;
  row_mask_t              job_rows;

  assign job_ready_o = !active_q && !done_q;
  assign job_accept = job_i.valid && job_ready_o;
  assign job_rows    = ({job_i.group_info.task_info.own_mask, job_i.group_info.task_info.null_mask}
                        & (OWN_ROWS | NULL_ROWS));
  assign job_empty = job_i.group_info.muted || (job_rows == '0);

  // --------------------------------------------------------------------------
  // Row walk
  // --------------------------------------------------------------------------

  function automatic logic [CHAN_ROW_W-1:0] lowest_row(row_mask_t mask);
    lowest_row = '0;
    for (int r = CHAN_ROWS - 1; r >= 0; r--) begin
      if (mask[r]) begin
        lowest_row = CHAN_ROW_W'(r);
      end
    end
  endfunction

  logic      [CHAN_ROW_W-1:0] row;
  row_mask_t                  row_bit;
  logic                       last_beat;
  logic                       last_read;
  logic      [ VEC_ROW_W-1:0] target_row;
  logic      [ VEC_ROW_W-1:0] own_base;

  assign row = lowest_row(rows_left_q);
  assign row_bit = row_mask_t'(1) << row;
  assign last_beat = (beat_q == LAST_BEAT);
  assign last_read = last_beat && ((rows_left_q & ~row_bit) == '0);
  assign own_base = copy_q ? VEC_ROW_W'(ROW_OWN1) : VEC_ROW_W'(ROW_OWN0);
  assign target_row = (row < CHAN_ROW_W'(MAX_NULL))
                    ? VEC_ROW_W'(ROW_BASIS) + VEC_ROW_W'(row)
                    : own_base + VEC_ROW_W'(row - CHAN_ROW_W'(MAX_NULL));

  // --------------------------------------------------------------------------
  // Buffer reads
  // --------------------------------------------------------------------------

  // Reads are issued only while the beats already in flight and queued leave
  // room in the FIFO, because the buffer response cannot be held off.
  logic                    issue;
  logic      [  LATENCY:0] flight_valid_q;
  beat_tag_t [  LATENCY:0] flight_tag_q;
  logic      [LEVEL_W-1:0] fifo_level;
  count_t                  outstanding;

  always_comb begin
    outstanding = count_t'(fifo_level);
    for (int s = 0; s <= LATENCY; s++) begin
      outstanding = outstanding + count_t'(flight_valid_q[s]);
    end
  end

  assign issue = active_q && (rows_left_q != '0) && (outstanding < count_t'(FIFO_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_rd_req_o   <= '0;
      flight_valid_q <= '0;
      flight_tag_q   <= '0;
    end else begin
      buf_rd_req_o.valid <= issue;
      if (issue) begin
        buf_rd_req_o.buf_index <= buf_index_q;
        buf_rd_req_o.row       <= row;
        buf_rd_req_o.beat      <= beat_q;
      end

      flight_valid_q <= {flight_valid_q[LATENCY-1:0], issue};
      flight_tag_q <= {
        flight_tag_q[LATENCY-1:0],
        beat_tag_t'{row: target_row, quarter: beat_q, last: last_read}
      };
    end
  end

  // --------------------------------------------------------------------------
  // Job sequencing
  // --------------------------------------------------------------------------

  localparam int PENDING_W = 4;

  logic                 write_accept;
  logic                 write_last;
  logic                 last_sent_q;
  logic                 finish;
  logic [PENDING_W-1:0] pending_q;
  logic [PENDING_W-1:0] pending_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q    <= 1'b0;
      done_q      <= 1'b0;
      rows_left_q <= '0;
      beat_q      <= '0;
      buf_index_q <= '0;
      copy_q      <= 1'b0;
      last_sent_q <= 1'b0;
    end else begin
      done_q <= 1'b0;

      if (job_accept) begin
        buf_index_q <= job_i.group_info.buf_index;
        copy_q      <= job_i.copy;
        beat_q      <= '0;
        rows_left_q <= job_empty ? '0 : job_rows;
        active_q    <= !job_empty;
        done_q      <= job_empty;
      end

      if (issue) begin
        beat_q <= last_beat ? '0 : beat_q + 1'b1;
        if (last_beat) begin
          rows_left_q <= rows_left_q & ~row_bit;
        end
      end

      if (write_accept && write_last) begin
        last_sent_q <= 1'b1;
      end

      if (finish) begin
        active_q    <= 1'b0;
        last_sent_q <= 1'b0;
        done_q      <= 1'b1;
      end
    end
  end

  // The phase hands the engine on only after every write has answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_next;
    end
  end

  assign pending_next = pending_q + PENDING_W'(write_accept) - PENDING_W'(vop_rsp_i.valid);
  assign finish       = (last_sent_q || (write_accept && write_last)) && (pending_next == '0);

  assign done_o       = done_q;

  // --------------------------------------------------------------------------
  // Response FIFO
  // --------------------------------------------------------------------------

  logic  fifo_in_ready;
  logic  fifo_out_valid;
  beat_t fifo_in;
  beat_t fifo_out;

  assign fifo_in.tag  = flight_tag_q[LATENCY];
  assign fifo_in.data = buf_rd_rsp_i.data;

  ivm_fifo #(
      .data_t(beat_t),
      .DEPTH (FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (flight_valid_q[LATENCY]),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in),
      .out_valid(fifo_out_valid),
      .out_ready(vop_rsp_i.ready),
      .out_data (fifo_out),
      .level    (fifo_level)
  );

  // Buffer entry is free once its last beat has been read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_release_o <= '0;
    end else begin
      buf_release_o.valid <= flight_valid_q[LATENCY] && flight_tag_q[LATENCY].last;
      if (flight_valid_q[LATENCY] && flight_tag_q[LATENCY].last) begin
        buf_release_o.buf_index <= buf_index_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Row file writes
  // --------------------------------------------------------------------------

  assign write_accept = fifo_out_valid && vop_rsp_i.ready;
  assign write_last   = fifo_out.tag.last;

  always_comb begin
    vop_req_o         = '0;
    vop_req_o.valid   = fifo_out_valid;
    vop_req_o.op      = VOP_WRITE;
    vop_req_o.row_b   = fifo_out.tag.row;
    vop_req_o.quarter = fifo_out.tag.quarter;
    for (int lane = 0; lane < VEC_LANE_Q; lane++) begin
      vop_req_o.data[lane] = {
        {(VEC_ELEM_W - SAMPLE_W) {fifo_out.data[IQ_W*lane+IQ_W-1]}},
        fifo_out.data[IQ_W*lane+SAMPLE_W+:SAMPLE_W],
        {(VEC_ELEM_W - SAMPLE_W) {fifo_out.data[IQ_W*lane+SAMPLE_W-1]}},
        fifo_out.data[IQ_W*lane+:SAMPLE_W]
      };
    end
  end

  // --------------------------------------------------------------------------
  // Calibration row copy
  // --------------------------------------------------------------------------

  // The copy runs beside the phases. The weight engine offers its beats to
  // the vector engine only in cycles without an owner request, so it never
  // delays a row write or a solve.
  localparam int NUM_QUARTER = CFG.NUM_ANT / VEC_LANE_Q;
  localparam int QUARTER_COUNT_W = $clog2(NUM_QUARTER + 1);

  typedef logic [QUARTER_COUNT_W-1:0] quarter_count_t;

  logic                             cal_take;
  logic                             cal_busy_q;
  logic                             cal_row_q;
  logic           [CAL_COUNT_W-1:0] cal_count_q;
  quarter_count_t                   cal_sent_q;
  quarter_count_t                   cal_answered_q;
  logic                             cal_last_answer;

  assign cal_take        = job_accept && job_i.group_info.task_info.cal.take;
  assign cal_last_answer = cal_rsp_i && (cal_answered_q == quarter_count_t'(NUM_QUARTER - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_busy_q     <= 1'b0;
      cal_row_q      <= 1'b0;
      cal_count_q    <= '0;
      cal_sent_q     <= '0;
      cal_answered_q <= '0;
      cal_loaded_o   <= 1'b0;
    end else begin
      cal_loaded_o <= cal_last_answer;

      if (cal_take) begin
        cal_busy_q     <= 1'b1;
        cal_row_q      <= job_i.group_info.task_info.cal.row;
        cal_count_q    <= job_i.group_info.task_info.cal.count;
        cal_sent_q     <= '0;
        cal_answered_q <= '0;
      end else begin
        if (cal_accept_i) begin
          cal_sent_q <= cal_sent_q + 1'b1;
        end
        if (cal_rsp_i) begin
          cal_answered_q <= cal_answered_q + 1'b1;
        end
        if (cal_last_answer) begin
          cal_busy_q <= 1'b0;
        end
      end
    end
  end

  assign cal_issuing_o = cal_busy_q && (cal_sent_q != quarter_count_t'(NUM_QUARTER));
  // The load clock runs one cycle past the copy to clear the loaded pulse
  assign cal_busy_o    = cal_busy_q || cal_loaded_o;
  assign cal_row_o     = cal_row_q;
  assign cal_count_o   = cal_count_q;

  logic [           1:0]               cal_quarter;
  logic [VEC_LANE_Q-1:0][CAL_IQ_W-1:0] cal_slice;

  assign cal_quarter = 2'(cal_sent_q);

  always_comb begin
    cal_slice = cal_table_i[0+:VEC_LANE_Q];
    for (int q = 1; q < NUM_QUARTER; q++) begin
      if (cal_quarter == 2'(q)) begin
        cal_slice = cal_table_i[q*VEC_LANE_Q+:VEC_LANE_Q];
      end
    end
  end

  // Each Q2.14 part goes up by the table scale and then two bits more into
  // the 18-bit lane, so 1.0 at scale 0 reads 2^16. The registers pick the
  // scale so that every part times 2^cal_shift_i fits 16 bits.
  logic [VEC_LANE_Q-1:0][CAL_W-1:0] cal_re;
  logic [VEC_LANE_Q-1:0][CAL_W-1:0] cal_im;

  always_comb begin
    for (int lane = 0; lane < VEC_LANE_Q; lane++) begin
      cal_re[lane] = cal_slice[lane][0+:CAL_W] << cal_shift_i;
      cal_im[lane] = cal_slice[lane][CAL_W+:CAL_W] << cal_shift_i;
    end
  end

  always_comb begin
    cal_req_o         = '0;
    cal_req_o.valid   = cal_issuing_o && !cal_hold_i;
    cal_req_o.op      = VOP_WRITE;
    cal_req_o.row_b   = VEC_ROW_W'(ROW_CAL) + VEC_ROW_W'(cal_row_q);
    cal_req_o.quarter = cal_quarter;
    cal_req_o.tag     = CAL_COPY_TAG;
    for (int lane = 0; lane < VEC_LANE_Q; lane++) begin
      cal_req_o.data[lane] = {cal_im[lane], CAL_ROW_UP'(0), cal_re[lane], CAL_ROW_UP'(0)};
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // Buffer responses arrive on schedule and always find room
  assert property (@(posedge clk) disable iff (!rst_n) flight_valid_q[LATENCY] |-> fifo_in_ready);

  assert property (@(posedge clk) disable iff (!rst_n)
                   flight_valid_q[LATENCY] |-> buf_rd_rsp_i.valid);

  assert property (@(posedge clk) disable iff (!rst_n)
                   buf_rd_rsp_i.valid |-> flight_valid_q[LATENCY]);

  // No new job while one is running
  assert property (@(posedge clk) disable iff (!rst_n) job_accept |-> !active_q);

  assert property (@(posedge clk) disable iff (!rst_n) vop_rsp_i.valid |-> (pending_q != '0));

  // Writes only for a running job
  assert property (@(posedge clk) disable iff (!rst_n) vop_req_o.valid |-> active_q);

  // Held write stays stable until accepted
  assert property (@(posedge clk) disable iff (!rst_n)
                   vop_req_o.valid && !vop_rsp_i.ready |=> vop_req_o.valid && $stable(
      vop_req_o
  ));

  assert property (@(posedge clk) disable iff (!rst_n) buf_release_o.valid |-> !buf_rd_req_o.valid);

  // One copy at a time, because the registers refuse a commit until the
  // previous copy is loaded
  assert property (@(posedge clk) disable iff (!rst_n) cal_take |-> !cal_busy_q);

  assert property (@(posedge clk) disable iff (!rst_n) cal_accept_i |-> cal_req_o.valid);

  assert property (@(posedge clk) disable iff (!rst_n) cal_rsp_i |-> cal_answered_q < cal_sent_q);

  // Own row writes carry tag 0, so they never pass for a copy beat
  assert property (@(posedge clk) disable iff (!rst_n) vop_req_o.valid |-> (vop_req_o.tag == '0));

  // The table holds still from the take until it is loaded
  assert property (@(posedge clk) disable iff (!rst_n) cal_busy_q && !cal_take |=> $stable(
      cal_table_i
  ) && $stable(
      cal_shift_i
  ) || !cal_busy_q);

  // The scaled parts keep their sign and every bit
  logic [VEC_LANE_Q-1:0] cal_scale_exact;

  always_comb begin
    for (int lane = 0; lane < VEC_LANE_Q; lane++) begin
      cal_scale_exact[lane] = (($signed(cal_re[lane]) >>> cal_shift_i) ==
                               $signed(cal_slice[lane][0+:CAL_W])) &&
          (($signed(cal_im[lane]) >>> cal_shift_i) == $signed(cal_slice[lane][CAL_W+:CAL_W]));
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) cal_req_o.valid |-> &cal_scale_exact);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
