// ============================================================================
// ivm_chan_ingest.sv
// Channel estimate checks, matching and group buffer
// ============================================================================

module ivm_chan_ingest
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG             = CFG_FULL,
    parameter type      ctrl_t          = ivm_pkg::ivm_ctrl_t,
    parameter type      task_req_t      = ivm_pkg::ivm_task_req_t,
    parameter type      task_rsp_t      = ivm_pkg::ivm_task_rsp_t,
    parameter type      abandon_t       = ivm_pkg::ivm_abandon_t,
    parameter type      group_req_t     = ivm_pkg::ivm_group_req_t,
    parameter type      group_rsp_t     = ivm_pkg::ivm_group_rsp_t,
    parameter type      buf_rd_req_t    = ivm_pkg::ivm_buf_rd_req_t,
    parameter type      buf_rd_rsp_t    = ivm_pkg::ivm_buf_rd_rsp_t,
    parameter type      buf_release_t   = ivm_pkg::ivm_buf_release_t,
    parameter type      ingest_status_t = ivm_pkg::ivm_ingest_status_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The ingest runs regardless of the control fields
    input  ctrl_t                            ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                             s_chan_tvalid,
    output logic                             s_chan_tready,
    input  logic           [CHAN_DATA_W-1:0] s_chan_tdata,
    input  logic           [CHAN_USER_W-1:0] s_chan_tuser,
    input  logic                             s_chan_tlast,
    input  task_req_t                        task_req_i,
    output task_rsp_t                        task_rsp_o,
    input  abandon_t                         abandon_i,
    output group_req_t                       group_req_o,
    input  group_rsp_t                       group_rsp_i,
    input  buf_rd_req_t                      buf_rd_req_i,
    output buf_rd_rsp_t                      buf_rd_rsp_o,
    input  buf_release_t                     buf_release_i,
    output ingest_status_t                   status_o
);

  // --------------------------------------------------------------------------
  // Sizes and types
  // --------------------------------------------------------------------------

  localparam int NUM_ENTRY = 4;
  localparam int BEATS_PER_ROW = CFG.NUM_ANT / CHAN_ANT_BEAT;
  localparam int NUM_COMPONENT = 2 * CHAN_ANT_BEAT;
  localparam int ROW_MASK_W = MAX_NULL + MAX_LAYER;
  localparam int BEAT_FIFO_DEPTH = 2;
  localparam int TASK_FIFO_DEPTH = 4;
  localparam int GROUP_FIFO_DEPTH = 8;

  typedef struct packed {
    logic                   last;
    logic [CHAN_USER_W-1:0] user;
    logic [CHAN_DATA_W-1:0] data;
  } beat_t;

  // --------------------------------------------------------------------------
  // Reset release
  // --------------------------------------------------------------------------

  // Ready rises on the second edge after the release, so a beat or task
  // offered in the first cycle after reset is refused
  logic [1:0] release_q;
  logic       running_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_q <= '0;
    end else begin
      release_q <= {release_q[0], 1'b1};
    end
  end

  assign running_q = release_q[1];

  // --------------------------------------------------------------------------
  // Input queues
  // --------------------------------------------------------------------------

  beat_t beat_in;
  logic  beat_in_ready;
  logic  beat_valid;
  beat_t beat;
  logic  beat_pop;

  // Full-scale negative components are limited to -32767 on arrival
  always_comb begin
    beat_in.last = s_chan_tlast;
    beat_in.user = s_chan_tuser;
    for (int i = 0; i < NUM_COMPONENT; i++) begin
      logic [SAMPLE_W-1:0] value;
      value = s_chan_tdata[SAMPLE_W*i+:SAMPLE_W];
      beat_in.data[SAMPLE_W*i+:SAMPLE_W] = (value == {1'b1, {(SAMPLE_W - 1) {1'b0}}}) ?
          {1'b1, {(SAMPLE_W - 2) {1'b0}}, 1'b1} : value;
    end
  end

  assign s_chan_tready = beat_in_ready && running_q;

  /* verilator lint_off PINCONNECTEMPTY */
  // Queue levels are unused
  ivm_fifo #(
      .data_t(beat_t),
      .DEPTH (BEAT_FIFO_DEPTH)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s_chan_tvalid && running_q),
      .in_ready (beat_in_ready),
      .in_data  (beat_in),
      .out_valid(beat_valid),
      .out_ready(beat_pop),
      .out_data (beat),
      .level    ()
  );

  logic      task_in_ready;
  logic      head_valid;
  ivm_task_t head;
  logic      head_pop;

  assign task_rsp_o.ready = task_in_ready && running_q;

  ivm_fifo #(
      .data_t(ivm_task_t),
      .DEPTH (TASK_FIFO_DEPTH)
  ) u_task_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (task_req_i.valid && running_q),
      .in_ready (task_in_ready),
      .in_data  (task_req_i.task_info),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .level    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // --------------------------------------------------------------------------
  // Group matching
  // --------------------------------------------------------------------------

  logic         [           2:0] used_q;
  logic         [           1:0] write_ptr_q;
  logic         [           1:0] release_ptr_q;
  logic                          used_full;
  logic                          group_in_ready;
  logic                          write_beat;
  logic                          write_first;
  logic         [CHAN_ROW_W-1:0] write_row;
  logic         [           1:0] write_beat_index;
  logic signed  [ ROW_EXP_W-1:0] write_row_exp;
  logic                          commit;
  logic                          push_group;
  ivm_task_t                     push_task;
  logic                          push_muted;
  ivm_err_evt_t                  err_event;

  ivm_chan_ingest_match #(
      .CFG       (CFG),
      .abandon_t (abandon_t),
      .TASK_DEPTH(TASK_FIFO_DEPTH)
  ) u_match (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .beat_valid_i           (beat_valid),
      .beat_user_i            (beat.user),
      .beat_last_i            (beat.last),
      .beat_pop_o             (beat_pop),
      .task_push_i            (task_req_i.valid && task_rsp_o.ready),
      .task_push_slot_i       (task_req_i.task_info.slot),
      .task_push_order_start_i(task_req_i.task_info.order_start),
      .head_valid_i           (head_valid),
      .head_i                 (head),
      .head_pop_o             (head_pop),
      .abandon_i              (abandon_i),
      .buffer_free_i          (!used_full),
      .group_ready_i          (group_in_ready),
      .write_valid_o          (write_beat),
      .write_first_o          (write_first),
      .write_row_o            (write_row),
      .write_beat_o           (write_beat_index),
      .write_row_exp_o        (write_row_exp),
      .commit_o               (commit),
      .push_valid_o           (push_group),
      .push_task_o            (push_task),
      .push_muted_o           (push_muted),
      .err_o                  (err_event)
  );

  ivm_group_t push_data;

  always_comb begin
    push_data           = '0;
    push_data.task_info = push_task;
    push_data.muted     = push_muted;
    push_data.buf_index = write_ptr_q;
  end

  // --------------------------------------------------------------------------
  // Buffer entries
  // --------------------------------------------------------------------------

  logic release_valid;

  assign release_valid = buf_release_i.valid;
  assign used_full     = (used_q == 3'(NUM_ENTRY));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q        <= '0;
      write_ptr_q   <= '0;
      release_ptr_q <= '0;
    end else begin
      if (commit) begin
        write_ptr_q <= write_ptr_q + 2'd1;
      end
      if (release_valid) begin
        release_ptr_q <= release_ptr_q + 2'd1;
      end
      if (commit && !release_valid) begin
        used_q <= used_q + 3'd1;
      end else if (!commit && release_valid) begin
        used_q <= used_q - 3'd1;
      end
    end
  end

  logic                                      fin_valid;
  logic        [             1:0]            fin_entry;
  logic signed [       EXP_W-1:0]            fin_exp;
  logic                                      null_valid;
  logic        [             1:0]            null_entry;
  logic        [      NULL_W-1:0]            null_index;
  logic signed [NULL_SHIFT_W-1:0]            null_shift;
  logic        [   NUM_ENTRY-1:0]            entry_ready;
  logic        [   NUM_ENTRY-1:0][EXP_W-1:0] entry_exp;

  ivm_chan_ingest_exp u_exp (
      .clk              (clk),
      .rst_n            (rst_n),
      .beat_valid_i     (write_beat),
      .beat_first_i     (write_first),
      .beat_last_i      (commit),
      .beat_neighbor_i  (32'(write_row) < MAX_NULL),
      .beat_row_start_i (write_beat_index == '0),
      .beat_row_end_i   (32'(write_beat_index) == BEATS_PER_ROW - 1),
      .beat_null_index_i(NULL_W'(write_row)),
      .beat_entry_i     (write_ptr_q),
      .beat_row_exp_i   (write_row_exp),
      .beat_data_i      (beat.data),
      .fin_valid_o      (fin_valid),
      .fin_entry_o      (fin_entry),
      .fin_exp_o        (fin_exp),
      .null_valid_o     (null_valid),
      .null_entry_o     (null_entry),
      .null_index_o     (null_index),
      .null_shift_o     (null_shift)
  );

  ivm_chan_ingest_buf #(
      .CFG         (CFG),
      .buf_rd_req_t(buf_rd_req_t),
      .buf_rd_rsp_t(buf_rd_rsp_t)
  ) u_buf (
      .clk            (clk),
      .rst_n          (rst_n),
      .wr_valid_i     (write_beat),
      .wr_entry_i     (write_ptr_q),
      .wr_row_i       (write_row),
      .wr_beat_i      (write_beat_index),
      .wr_row_exp_i   (write_row_exp),
      .wr_data_i      (beat.data),
      .fin_valid_i    (fin_valid),
      .fin_entry_i    (fin_entry),
      .fin_exp_i      (fin_exp),
      .null_valid_i   (null_valid),
      .null_entry_i   (null_entry),
      .null_index_i   (null_index),
      .null_shift_i   (null_shift),
      .release_valid_i(release_valid),
      .release_entry_i(buf_release_i.buf_index),
      .buf_rd_req_i   (buf_rd_req_i),
      .buf_rd_rsp_o   (buf_rd_rsp_o),
      .ready_o        (entry_ready),
      .group_exp_o    (entry_exp)
  );

  // --------------------------------------------------------------------------
  // Group hand-off
  // --------------------------------------------------------------------------

  logic       group_out_valid;
  ivm_group_t group_out;
  logic       group_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  // Queue level is unused
  ivm_fifo #(
      .data_t(ivm_group_t),
      .DEPTH (GROUP_FIFO_DEPTH)
  ) u_group_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push_group),
      .in_ready (group_in_ready),
      .in_data  (push_data),
      .out_valid(group_out_valid),
      .out_ready(group_req_o.valid && group_rsp_i.ready),
      .out_data (group_out),
      .level    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // A buffered group waits for its exponent, a few cycles after its tlast
  assign group_ready = group_out.muted || entry_ready[group_out.buf_index];

  always_comb begin
    group_req_o                      = '0;
    group_req_o.valid                = group_out_valid && group_ready;
    group_req_o.group_info           = group_out;
    group_req_o.group_info.group_exp = group_out.muted ? '0 : entry_exp[group_out.buf_index];
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------

  ivm_err_evt_t err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else begin
      err_q <= err_event;
    end
  end

  always_comb begin
    status_o           = '0;
    status_o.err       = err_q;
    status_o.malformed = err_q.valid;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) used_q <= 3'(NUM_ENTRY));

  assert property (@(posedge clk) disable iff (!rst_n)
                   release_valid |-> (used_q != '0) && (buf_release_i.buf_index == release_ptr_q));

  assert property (@(posedge clk) disable iff (!rst_n)
                   group_req_o.valid && !group_rsp_i.ready |=> group_req_o.valid);

  ivm_group_t offered_group;
  assign offered_group = group_req_o.group_info;

  assert property (@(posedge clk) disable iff (!rst_n)
                   group_req_o.valid && !group_rsp_i.ready |=> $stable(
      offered_group
  ));

  assert property (@(posedge clk) disable iff (!rst_n) !running_q |-> !s_chan_tready);

  // Entry scoreboard, kept apart from the counters above
  logic [ NUM_ENTRY-1:0]                 entry_held_q;
  logic [ NUM_ENTRY-1:0]                 entry_out_q;
  logic [ NUM_ENTRY-1:0][ROW_MASK_W-1:0] entry_rows_q;
  logic                                  handoff;
  logic                                  handoff_buffered;
  logic [ROW_MASK_W-1:0]                 handoff_rows;

  assign handoff          = group_req_o.valid && group_rsp_i.ready;
  assign handoff_buffered = handoff && !group_out.muted;

  always_comb begin
    handoff_rows = '0;
    for (int n = 0; n < CFG.NUM_NULL; n++) begin
      handoff_rows[n] = group_out.task_info.null_mask[n];
    end
    for (int u = 0; u < CFG.NUM_LAYER; u++) begin
      handoff_rows[MAX_NULL+u] = group_out.task_info.own_mask[u];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_held_q <= '0;
      entry_out_q  <= '0;
      entry_rows_q <= '0;
    end else begin
      if (write_beat && write_first) begin
        entry_rows_q[write_ptr_q] <= '0;
      end
      if (write_beat && (32'(write_beat_index) == BEATS_PER_ROW - 1)) begin
        entry_rows_q[write_ptr_q][write_row] <= 1'b1;
      end
      if (commit) begin
        entry_held_q[write_ptr_q] <= 1'b1;
      end
      if (handoff_buffered) begin
        entry_out_q[group_out.buf_index] <= 1'b1;
      end
      if (release_valid) begin
        entry_held_q[buf_release_i.buf_index] <= 1'b0;
        entry_out_q[buf_release_i.buf_index]  <= 1'b0;
      end
    end
  end

  // An entry holding an unreleased group is never written
  assert property (@(posedge clk) disable iff (!rst_n) write_beat |-> !entry_held_q[write_ptr_q]);

  // Only an entry handed to the engine is released
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_valid |-> entry_out_q[buf_release_i.buf_index]);

  // A buffered group leaves with every row of its masks written, exactly once
  assert property (@(posedge clk) disable iff (!rst_n)
                   handoff_buffered |-> entry_held_q[group_out.buf_index]
                   && !entry_out_q[group_out.buf_index]
                   && (entry_rows_q[group_out.buf_index] == handoff_rows));

  // Tasks arrive and groups leave in strictly increasing slot and group order,
  // which restarts at a task marked as an order start
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [GROUP_W-1:0] group;
  } task_key_t;

  logic      accepted_valid_q;
  task_key_t accepted_q;
  logic      left_valid_q;
  task_key_t left_q;

  function automatic logic task_after(logic [SLOT_W-1:0] later_slot,
                                      logic [GROUP_W-1:0] later_group, logic [SLOT_W-1:0] slot,
                                      logic [GROUP_W-1:0] group);
    return slot_later(later_slot, slot) || ((later_slot == slot) && (later_group > group));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_valid_q <= 1'b0;
      accepted_q       <= '0;
      left_valid_q     <= 1'b0;
      left_q           <= '0;
    end else begin
      if (task_req_i.valid && task_rsp_o.ready) begin
        accepted_valid_q <= 1'b1;
        accepted_q       <= '{slot: task_req_i.task_info.slot, group: task_req_i.task_info.group};
      end
      if (handoff) begin
        left_valid_q <= 1'b1;
        left_q       <= '{slot: group_out.task_info.slot, group: group_out.task_info.group};
      end
    end
  end

  logic task_in_order;
  logic group_out_order;

  assign task_in_order = task_after(
      task_req_i.task_info.slot, task_req_i.task_info.group, accepted_q.slot, accepted_q.group
  );
  assign group_out_order = task_after(
      group_out.task_info.slot, group_out.task_info.group, left_q.slot, left_q.group
  );

  assert property (@(posedge clk) disable iff (!rst_n)
                   task_req_i.valid && task_rsp_o.ready && accepted_valid_q
                   && !task_req_i.task_info.order_start |-> task_in_order);

  assert property (@(posedge clk) disable iff (!rst_n)
                   handoff && left_valid_q && !group_out.task_info.order_start |-> group_out_order);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
