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

  localparam int NUM_ENTRY        = 4;
  localparam int BEATS_PER_ROW    = CFG.NUM_ANT / CHAN_ANT_BEAT;
  localparam int NUM_COMPONENT    = 2 * CHAN_ANT_BEAT;
  localparam int ROW_MASK_W       = MAX_NULL + MAX_LAYER;
  localparam int BEAT_FIFO_DEPTH  = 2;
  localparam int TASK_FIFO_DEPTH  = 4;
  localparam int GROUP_FIFO_DEPTH = 8;

  typedef logic [ROW_MASK_W-1:0] row_mask_t;
  typedef logic [CHAN_ROW_W-1:0] row_t;

  typedef struct packed {
    logic [4:0]                  reserved;
    logic                        group_start;
    logic signed [ROW_EXP_W-1:0] row_exp;
    logic [3:0]                  row;
    logic                        neighbor;
    logic [GROUP_W-1:0]          group;
    logic [SLOT_W-1:0]           slot;
  } chan_user_t;

  typedef struct packed {
    logic                   last;
    chan_user_t             user;
    logic [CHAN_DATA_W-1:0] data;
  } beat_t;

  typedef enum logic [1:0] {
    ST_IDLE  = 2'd0,
    ST_RECV  = 2'd1,
    ST_DRAIN = 2'd2
  } rx_state_e;

  // Active rows of a task, neighbor rows in bits 0 to 7, own rows above
  function automatic row_mask_t task_rows(logic [MAX_NULL-1:0] null_mask,
                                          logic [MAX_LAYER-1:0] own_mask);
    row_mask_t rows;
    rows = '0;
    for (int n = 0; n < CFG.NUM_NULL; n++) begin
      rows[n] = null_mask[n];
    end
    for (int u = 0; u < CFG.NUM_LAYER; u++) begin
      rows[MAX_NULL+u] = own_mask[u];
    end
    return rows;
  endfunction

  function automatic row_t lowest_row(row_mask_t rows);
    row_t row;
    row = '0;
    for (int index = ROW_MASK_W - 1; index >= 0; index--) begin
      if (rows[index]) begin
        row = row_t'(index);
      end
    end
    return row;
  endfunction

  // Group start is the only bit allowed to differ inside a row
  function automatic chan_user_t row_key(chan_user_t user);
    chan_user_t key;
    key             = user;
    key.group_start = 1'b0;
    return key;
  endfunction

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
    beat_in.user = chan_user_t'(s_chan_tuser);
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
  // Abandoned slot
  // --------------------------------------------------------------------------

  logic              abandon_valid_q;
  logic [SLOT_W-1:0] abandon_slot_q;
  logic              abandon_clear;

  function automatic logic slot_abandoned(logic [SLOT_W-1:0] slot, logic mark_valid,
                                          logic [SLOT_W-1:0] mark_slot, logic pulse_valid,
                                          logic [SLOT_W-1:0] pulse_slot);
    return (mark_valid && (slot == mark_slot)) || (pulse_valid && (slot == pulse_slot));
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abandon_valid_q <= 1'b0;
      abandon_slot_q  <= '0;
    end else if (abandon_i.valid) begin
      abandon_valid_q <= 1'b1;
      abandon_slot_q  <= abandon_i.slot;
    end else if (abandon_clear) begin
      abandon_valid_q <= 1'b0;
    end
  end

  logic head_dead;
  logic head_live;
  logic arrival_dead;

  assign head_dead    = head_valid
      && slot_abandoned(head.slot, abandon_valid_q, abandon_slot_q, abandon_i.valid,
                        abandon_i.slot);
  assign head_live    = head_valid && !head_dead;
  assign arrival_dead = slot_abandoned(beat.user.slot, abandon_valid_q, abandon_slot_q,
                                       abandon_i.valid, abandon_i.slot);

  // --------------------------------------------------------------------------
  // Row checks
  // --------------------------------------------------------------------------

  rx_state_e                state_q;
  ivm_task_t                current_q;
  row_mask_t                remaining_q;
  logic       [        1:0] beat_count_q;
  chan_user_t               row_user_q;

  logic                     at_start;
  logic       [ SLOT_W-1:0] check_slot;
  logic       [GROUP_W-1:0] check_group;
  row_mask_t                check_rows;
  logic       [        1:0] check_beat;
  row_t                     expected_row;
  row_t                     beat_row;
  row_mask_t                rest_rows;
  logic                     first_of_row;
  logic                     last_of_row;
  logic                     final_beat;
  logic                     ids_ok;
  logic                     row_ok;
  logic                     beat_ok;

  assign at_start    = (state_q == ST_IDLE);
  assign check_slot  = at_start ? head.slot : current_q.slot;
  assign check_group = at_start ? head.group : current_q.group;
  assign check_rows  = at_start ? task_rows(head.null_mask, head.own_mask) : remaining_q;
  assign check_beat  = at_start ? 2'd0 : beat_count_q;

  assign expected_row = lowest_row(check_rows);
  assign beat_row     = beat.user.neighbor ? row_t'(beat.user.row[2:0])
                                           : row_t'(MAX_NULL) + row_t'(beat.user.row);
  assign rest_rows    = check_rows & ~(row_mask_t'(1) << expected_row);
  assign first_of_row = (check_beat == 2'd0);
  assign last_of_row  = (32'(check_beat) == BEATS_PER_ROW - 1);
  assign final_beat   = last_of_row && (rest_rows == '0);

  assign ids_ok = (beat.user.slot == check_slot) && (beat.user.group == check_group);

  always_comb begin
    if (first_of_row) begin
      row_ok = (check_rows != '0) && !(beat.user.neighbor && beat.user.row[3])
          && (beat_row == expected_row);
    end else begin
      row_ok = (row_key(beat.user) == row_key(row_user_q));
    end
  end

  assign beat_ok = ids_ok && row_ok && (!beat.last || final_beat);

  // --------------------------------------------------------------------------
  // Matching
  // --------------------------------------------------------------------------

  logic same_slot;
  logic slot_ahead;
  logic arrival_equal;
  logic arrival_later;

  assign same_slot     = (beat.user.slot == head.slot);
  assign slot_ahead    = slot_later(beat.user.slot, head.slot);
  assign arrival_equal = same_slot && (beat.user.group == head.group);
  assign arrival_later = slot_ahead || (same_slot && (beat.user.group > head.group));

  // --------------------------------------------------------------------------
  // Receive control
  // --------------------------------------------------------------------------

  logic [2:0] used_q;
  logic [1:0] write_ptr_q;
  logic [1:0] release_ptr_q;
  logic       group_in_ready;
  logic       buffer_free;
  logic       commit_ready;

  assign buffer_free  = (used_q != 3'(NUM_ENTRY));
  assign commit_ready = !beat.last || group_in_ready;

  rx_state_e     state_next;
  logic          take_beat;
  logic          take_task;
  logic          write_beat;
  logic          write_first;
  logic          commit;
  logic          mute;
  ivm_task_t     mute_task;
  ivm_err_code_e mute_code;
  logic          drain_error;

  always_comb begin
    state_next    = state_q;
    take_beat     = 1'b0;
    take_task     = 1'b0;
    write_beat    = 1'b0;
    write_first   = 1'b0;
    commit        = 1'b0;
    mute          = 1'b0;
    mute_task     = current_q;
    mute_code     = ERR_GROUP_MALFORMED;
    drain_error   = 1'b0;
    abandon_clear = 1'b0;

    unique case (state_q)
      ST_IDLE: begin
        mute_task = head;
        if (beat_valid && !beat.user.group_start) begin
          take_beat = 1'b1;
        end else if (beat_valid && arrival_dead) begin
          take_beat  = 1'b1;
          state_next = beat.last ? ST_IDLE : ST_DRAIN;
        end else if (beat_valid && head_live && arrival_equal) begin
          // Matched group, checked from its first beat on
          if (buffer_free && (beat_ok ? commit_ready : group_in_ready)) begin
            take_beat     = 1'b1;
            take_task     = 1'b1;
            abandon_clear = abandon_valid_q && slot_later(head.slot, abandon_slot_q);
            if (beat_ok) begin
              write_beat  = 1'b1;
              write_first = 1'b1;
              commit      = beat.last;
              state_next  = beat.last ? ST_IDLE : ST_RECV;
            end else begin
              mute       = 1'b1;
              state_next = beat.last ? ST_IDLE : ST_DRAIN;
            end
          end
        end else if (beat_valid && head_live && arrival_later) begin
          // Expected group overtaken, written as muted
          if (group_in_ready) begin
            take_task = 1'b1;
            mute      = 1'b1;
            mute_code = ERR_GROUP_ORDER;
          end
        end else if (beat_valid && head_live) begin
          take_beat   = 1'b1;
          drain_error = 1'b1;
          state_next  = beat.last ? ST_IDLE : ST_DRAIN;
        end
      end

      ST_RECV: begin
        if (abandon_i.valid && (abandon_i.slot == current_q.slot)) begin
          state_next = ST_DRAIN;
        end else if (beat_valid && beat.user.group_start) begin
          // Missing tlast, the start beat stays queued and opens the next group
          if (group_in_ready) begin
            mute       = 1'b1;
            state_next = ST_IDLE;
          end
        end else if (beat_valid && beat_ok) begin
          if (commit_ready) begin
            take_beat  = 1'b1;
            write_beat = 1'b1;
            commit     = beat.last;
            state_next = beat.last ? ST_IDLE : ST_RECV;
          end
        end else if (beat_valid) begin
          if (group_in_ready) begin
            take_beat  = 1'b1;
            mute       = 1'b1;
            state_next = beat.last ? ST_IDLE : ST_DRAIN;
          end
        end
      end

      ST_DRAIN: begin
        if (beat_valid && beat.user.group_start) begin
          state_next = ST_IDLE;
        end else if (beat_valid) begin
          take_beat  = 1'b1;
          state_next = beat.last ? ST_IDLE : ST_DRAIN;
        end
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Group push and error event
  // --------------------------------------------------------------------------

  logic         push_group;
  ivm_group_t   push_data;
  ivm_err_evt_t err_event;

  always_comb begin
    push_group          = commit || mute;
    push_data           = '0;
    push_data.task_info = at_start ? head : current_q;
    push_data.muted     = mute;
    push_data.buf_index = write_ptr_q;
    if (mute) begin
      push_data.task_info = mute_task;
    end

    err_event = '0;
    if (mute) begin
      err_event.valid = 1'b1;
      err_event.code  = mute_code;
      err_event.slot  = mute_task.slot;
      err_event.group = mute_task.group;
    end else if (drain_error) begin
      err_event.valid = 1'b1;
      err_event.code  = ERR_GROUP_ORDER;
      err_event.slot  = beat.user.slot;
      err_event.group = beat.user.group;
    end
  end

  assign beat_pop = take_beat;
  assign head_pop = take_task || head_dead;

  // --------------------------------------------------------------------------
  // Row state
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= ST_IDLE;
      remaining_q  <= '0;
      beat_count_q <= '0;
    end else begin
      state_q <= state_next;
      if (write_beat) begin
        remaining_q  <= last_of_row ? rest_rows : check_rows;
        beat_count_q <= last_of_row ? 2'd0 : check_beat + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take_task && write_first) begin
      current_q <= head;
    end
    if (write_beat && first_of_row) begin
      row_user_q <= beat.user;
    end
  end

  // --------------------------------------------------------------------------
  // Buffer entries
  // --------------------------------------------------------------------------

  logic release_valid;
  assign release_valid = buf_release_i.valid;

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

  logic                                   fin_valid;
  logic        [          1:0]            fin_entry;
  logic signed [    EXP_W-1:0]            fin_exp;
  logic        [NUM_ENTRY-1:0]            entry_ready;
  logic        [NUM_ENTRY-1:0][EXP_W-1:0] entry_exp;

  ivm_chan_ingest_exp u_exp (
      .clk           (clk),
      .rst_n         (rst_n),
      .beat_valid_i  (write_beat),
      .beat_first_i  (write_first),
      .beat_last_i   (commit),
      .beat_entry_i  (write_ptr_q),
      .beat_row_exp_i(beat.user.row_exp),
      .beat_data_i   (beat.data),
      .fin_valid_o   (fin_valid),
      .fin_entry_o   (fin_entry),
      .fin_exp_o     (fin_exp)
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
      .wr_row_i       (expected_row),
      .wr_beat_i      (check_beat),
      .wr_row_exp_i   (beat.user.row_exp),
      .wr_data_i      (beat.data),
      .fin_valid_i    (fin_valid),
      .fin_entry_i    (fin_entry),
      .fin_exp_i      (fin_exp),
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
  assert property (@(posedge clk) disable iff (!rst_n) push_group |-> group_in_ready);

  assert property (@(posedge clk) disable iff (!rst_n) commit |-> buffer_free);

  assert property (@(posedge clk) disable iff (!rst_n) used_q <= 3'(NUM_ENTRY));

  assert property (@(posedge clk) disable iff (!rst_n)
                   release_valid |-> (used_q != '0) && (buf_release_i.buf_index == release_ptr_q));

  assert property (@(posedge clk) disable iff (!rst_n) write_beat |-> (used_q != 3'(NUM_ENTRY)));

  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid);

  assert property (@(posedge clk) disable iff (!rst_n) beat_pop |-> beat_valid);

  assert property (@(posedge clk) disable iff (!rst_n) take_task |-> head_live);

  assert property (@(posedge clk) disable iff (!rst_n)
                   group_req_o.valid && !group_rsp_i.ready |=> group_req_o.valid);

  ivm_group_t offered_group;
  assign offered_group = group_req_o.group_info;

  assert property (@(posedge clk) disable iff (!rst_n)
                   group_req_o.valid && !group_rsp_i.ready |=> $stable(offered_group));

  assert property (@(posedge clk) disable iff (!rst_n) !running_q |-> !s_chan_tready);

  assert property (@(posedge clk) disable iff (!rst_n) commit |-> write_beat && beat.last);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({commit, err_event.valid}));

  // Stalls and rare paths
  cover property (@(posedge clk) disable iff (!rst_n)
                  at_start && beat_valid && head_live && arrival_equal && !buffer_free);

  cover property (@(posedge clk) disable iff (!rst_n) beat_valid && !group_in_ready);

  cover property (@(posedge clk) disable iff (!rst_n)
                  (state_q == ST_RECV) && abandon_i.valid && (abandon_i.slot == current_q.slot));

  cover property (@(posedge clk) disable iff (!rst_n)
                  (state_q == ST_DRAIN) && beat_valid && beat.user.group_start);

  cover property (@(posedge clk) disable iff (!rst_n) head_dead);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
