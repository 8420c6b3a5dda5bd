// ============================================================================
// ivm_job_seq.sv
// Job sequencer, bank ownership and symbol swap
// ============================================================================

module ivm_job_seq
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG             = CFG_FULL,
    parameter type      ctrl_t          = ivm_pkg::ivm_ctrl_t,
    parameter type      desc_push_t     = ivm_pkg::ivm_desc_push_t,
    parameter type      desc_push_rsp_t = ivm_pkg::ivm_desc_push_rsp_t,
    parameter type      task_req_t      = ivm_pkg::ivm_task_req_t,
    parameter type      task_rsp_t      = ivm_pkg::ivm_task_rsp_t,
    parameter type      abandon_t       = ivm_pkg::ivm_abandon_t,
    parameter type      bank_ctrl_t     = ivm_pkg::ivm_bank_ctrl_t,
    parameter type      group_done_t    = ivm_pkg::ivm_group_done_t,
    parameter type      sym_req_t       = ivm_pkg::ivm_sym_req_t,
    parameter type      sym_rsp_t       = ivm_pkg::ivm_sym_rsp_t,
    parameter type      sym_end_t       = ivm_pkg::ivm_sym_end_t,
    parameter type      seq_status_t    = ivm_pkg::ivm_seq_status_t
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  ctrl_t                ctrl_i,
    input  desc_push_t           desc_push_i,
    output desc_push_rsp_t       desc_push_rsp_o,
    output task_req_t            task_req_o,
    input  task_rsp_t            task_rsp_i,
    output abandon_t             abandon_o,
    output bank_ctrl_t     [1:0] bank_ctrl_o,
    input  group_done_t          group_done_i,
    input  sym_req_t             sym_req_i,
    output sym_rsp_t             sym_rsp_o,
    input  sym_end_t             sym_end_i,
    output seq_status_t          status_o
);

  // --------------------------------------------------------------------------
  // Sizes and types
  // --------------------------------------------------------------------------

  localparam int NUM_BANK    = 2;
  localparam int NUM_DIR     = 2;
  localparam int NUM_LATE    = 2;
  localparam int PENDING_W   = GROUP_W + 1;
  localparam int TAG_DEPTH   = 4;
  localparam int TAG_LEVEL_W = $clog2(TAG_DEPTH + 1);

  // Error sources in ascending code order
  localparam int EVT_LATE   = 0;
  localparam int EVT_REJECT = 1;
  localparam int EVT_STALE  = 2;
  localparam int EVT_COUNT  = 3;
  localparam int NUM_EVT    = 4;

  typedef logic [SYMBOL_CNT_W-1:0] symbols_t;
  typedef symbols_t [NUM_DIR-1:0] counts_t;

  typedef struct packed {
    ivm_bank_state_e      state;
    logic [SLOT_W-1:0]    slot;
    logic                 closed;
    logic                 count_known;
    counts_t              count;
    logic [PENDING_W-1:0] pending;
  } bank_t;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic              bank_valid;
    logic              bank;
    logic              count_known;
    symbols_t          count;
    symbols_t          started;
    symbols_t          completed;
  } stream_t;

  typedef struct packed {
    logic              valid;
    logic [SLOT_W-1:0] slot;
    logic              fallback_valid;
    logic              fallback_bank;
    logic [SLOT_W-1:0] fallback_slot;
    logic              count_known;
    counts_t           count;
  } late_t;

  typedef struct packed {
    logic              bank_valid;
    logic              bank;
    logic [SLOT_W-1:0] slot;
  } tag_t;

  typedef logic [TAG_LEVEL_W-1:0] inflight_t;

  // The stream has started this slot or a later one
  function automatic logic reached(logic stream_valid, logic [SLOT_W-1:0] stream_slot,
                                   logic [SLOT_W-1:0] slot);
    return stream_valid && !slot_later(slot, stream_slot);
  endfunction

  function automatic symbols_t increment(symbols_t value);
    return (&value) ? value : value + 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  bank_t     [NUM_BANK-1:0]               bank_q;
  bank_t     [NUM_BANK-1:0]               bank_d;
  stream_t   [NUM_DIR-1:0]                stream_q;
  stream_t   [NUM_DIR-1:0]                stream_d;
  late_t     [NUM_LATE-1:0]               late_q;
  late_t     [NUM_LATE-1:0]               late_d;
  inflight_t [NUM_DIR-1:0][NUM_BANK-1:0]  inflight_q;
  inflight_t [NUM_DIR-1:0][NUM_BANK-1:0]  inflight_d;

  logic              recent_valid_q;
  logic              recent_valid_d;
  logic              recent_bank_q;
  logic              recent_bank_d;
  logic [SLOT_W-1:0] recent_slot_q;
  logic [SLOT_W-1:0] recent_slot_d;

  logic               open_valid_q;
  logic               open_valid_d;
  logic [SLOT_W-1:0]  open_slot_q;
  logic [SLOT_W-1:0]  open_slot_d;
  logic               open_bank_q;
  logic               open_bank_d;
  logic [GROUP_W-1:0] open_last_q;
  logic [GROUP_W-1:0] open_last_d;

  logic              last_valid_q;
  logic              last_valid_d;
  logic [SLOT_W-1:0] last_slot_q;
  logic [SLOT_W-1:0] last_slot_d;

  // --------------------------------------------------------------------------
  // Descriptor intake
  // --------------------------------------------------------------------------

  desc_push_t head;
  logic       head_fault;
  logic       head_take;

  ivm_job_seq_intake #(
      .CFG            (CFG),
      .desc_push_t    (desc_push_t),
      .desc_push_rsp_t(desc_push_rsp_t)
  ) u_intake (
      .clk            (clk),
      .rst_n          (rst_n),
      .desc_push_i    (desc_push_i),
      .desc_push_rsp_o(desc_push_rsp_o),
      .head_o         (head),
      .head_fault_o   (head_fault),
      .head_take_i    (head_take)
  );

  // --------------------------------------------------------------------------
  // Group dispatch
  // --------------------------------------------------------------------------

  task_req_t load;
  logic      load_ready;
  abandon_t  kill;
  logic      issue;
  logic      dispatch_busy;
  logic      dispatch_bank;

  ivm_job_seq_dispatch #(
      .task_req_t(task_req_t),
      .task_rsp_t(task_rsp_t),
      .abandon_t (abandon_t)
  ) u_dispatch (
      .clk              (clk),
      .rst_n            (rst_n),
      .load_i           (load),
      .load_last_group_i(head.desc.last_group),
      .load_ready_o     (load_ready),
      .kill_i           (kill),
      .task_req_o       (task_req_o),
      .task_rsp_i       (task_rsp_i),
      .issue_o          (issue),
      .busy_o           (dispatch_busy),
      .busy_bank_o      (dispatch_bank)
  );

  // --------------------------------------------------------------------------
  // Symbol request stage
  // --------------------------------------------------------------------------

  sym_req_t req_q;
  logic     req_fire;
  logic     req_take;
  logic     err_room;

  logic      [NUM_DIR-1:0] tag_push;
  logic      [NUM_DIR-1:0] tag_ready;
  logic      [NUM_DIR-1:0] tag_valid;
  logic      [NUM_DIR-1:0] tag_pop;
  tag_t      [NUM_DIR-1:0] tag_out;
  tag_t                    tag_in;

  logic [NUM_DIR-1:0][TAG_LEVEL_W-1:0] unused_tag_level;

  assign req_fire = req_q.valid && tag_ready[req_q.dir] && err_room;
  assign req_take = sym_req_i.valid && (!req_q.valid || req_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_q <= '0;
    end else if (!req_q.valid || req_fire) begin
      req_q       <= sym_req_i;
      req_q.valid <= sym_req_i.valid;
    end
  end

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
        .level    (unused_tag_level[d])
    );

    assign tag_push[d] = req_fire && (req_q.dir == ivm_dir_e'(d));
    assign tag_pop[d]  = sym_end_i.valid && (sym_end_i.dir == ivm_dir_e'(d)) && tag_valid[d];
  end

  // --------------------------------------------------------------------------
  // Stream positions
  // --------------------------------------------------------------------------

  logic [NUM_DIR-1:0]                head_reached;
  logic [NUM_BANK-1:0][NUM_DIR-1:0]  bank_reached;
  logic [NUM_LATE-1:0][NUM_DIR-1:0]  late_reached;

  always_comb begin
    for (int d = 0; d < NUM_DIR; d++) begin
      head_reached[d] = reached(stream_q[d].valid, stream_q[d].slot, head.desc.slot);
      for (int b = 0; b < NUM_BANK; b++) begin
        bank_reached[b][d] = reached(stream_q[d].valid, stream_q[d].slot, bank_q[b].slot);
      end
      for (int i = 0; i < NUM_LATE; i++) begin
        late_reached[i][d] = reached(stream_q[d].valid, stream_q[d].slot, late_q[i].slot);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Head decision
  // --------------------------------------------------------------------------

  logic head_same_open;
  logic head_held;
  logic head_order_ok;
  logic head_range_ok;
  logic head_started;
  logic head_accept;
  logic head_go;
  logic head_new_slot;
  logic head_reject;
  logic head_commit;
  logic head_alloc;
  logic head_bank;
  logic free_valid;
  logic free_bank;

  counts_t head_counts;

  assign head_counts[DIR_DL] = head.desc.num_dl_symbols;
  assign head_counts[DIR_UL] = head.desc.num_ul_symbols;

  always_comb begin
    head_same_open = open_valid_q && (head.desc.slot == open_slot_q);
    head_order_ok  = !last_valid_q || slot_later(head.desc.slot, last_slot_q) || head_same_open;

    // A bank can still hold the slot number only after the numbers wrap.
    head_held = 1'b0;
    for (int b = 0; b < NUM_BANK; b++) begin
      head_held |= (bank_q[b].state != BANK_FREE) && (bank_q[b].slot == head.desc.slot);
    end
    head_order_ok &= head_same_open || !head_held;

    head_range_ok  = !head_same_open || (head.desc.first_group > open_last_q);
    head_started   = (head_reached != '0);
    head_accept    = !head_fault && head_order_ok && head_range_ok && !head_started;

    // Symbol decisions change the stream slots, so the head waits for them.
    head_go        = head.valid && ctrl_i.enable && !req_q.valid && err_room;

    free_valid     = (bank_q[0].state == BANK_FREE) || (bank_q[1].state == BANK_FREE);
    free_bank      = (bank_q[0].state != BANK_FREE);

    head_new_slot  = head_go && head_accept && !head_same_open;
    head_reject    = head_go && !head_accept;
    head_commit    = head_go && head_accept && load_ready && (head_same_open || free_valid);
    head_alloc     = head_commit && !head_same_open;
    head_bank      = head_same_open ? open_bank_q : free_bank;
    head_take      = head_reject || head_commit;
  end

  always_comb begin
    load                     = '0;
    load.valid               = head_commit;
    load.task_info.slot      = head.desc.slot;
    load.task_info.group     = head.desc.first_group;
    load.task_info.bank      = head_bank;
    load.task_info.own_mask  = head.desc.own_mask;
    load.task_info.null_mask = head.desc.null_mask;
    load.task_info.dl_reg    = head.desc.dl_reg;
    load.task_info.ul_noise  = head.desc.ul_noise;
    load.task_info.layer_map = head.desc.layer_map;
  end

  // --------------------------------------------------------------------------
  // Symbol decision
  // --------------------------------------------------------------------------

  ivm_dir_e          req_dir;
  logic [SLOT_W-1:0] req_slot;
  logic              req_new;
  logic              req_stale;
  logic [NUM_BANK-1:0] complete_hit;
  logic [NUM_BANK-1:0] writing_hit;
  logic [NUM_LATE-1:0] late_hit;
  logic              swap;
  logic              join_late;
  logic              declare;
  logic              late_alloc;
  logic              late_index;
  logic              excess;

  always_comb begin
    req_dir    = req_q.dir;
    req_slot   = req_q.slot;
    req_new    = !stream_q[req_dir].valid || slot_later(req_slot, stream_q[req_dir].slot);
    req_stale  = stream_q[req_dir].valid && slot_later(stream_q[req_dir].slot, req_slot);

    for (int b = 0; b < NUM_BANK; b++) begin
      complete_hit[b] = (bank_q[b].state == BANK_COMPLETE) && (bank_q[b].slot == req_slot);
      writing_hit[b]  = (bank_q[b].state == BANK_WRITING) && (bank_q[b].slot == req_slot);
    end
    for (int i = 0; i < NUM_LATE; i++) begin
      late_hit[i] = late_q[i].valid && (late_q[i].slot == req_slot);
    end

    swap      = req_fire && req_new && (complete_hit != '0);
    join_late = req_fire && req_new && (complete_hit == '0) && (late_hit != '0);
    declare   = req_fire && req_new && (complete_hit == '0) && (late_hit == '0);

    // Only a stream that has yet to reach the late slot needs its entry.
    late_alloc = declare && !reached(stream_q[!req_dir].valid, stream_q[!req_dir].slot, req_slot);

    // A full late table gives up its older slot.
    if (!late_q[0].valid) begin
      late_index = 1'b0;
    end else if (!late_q[1].valid) begin
      late_index = 1'b1;
    end else begin
      late_index = slot_later(late_q[0].slot, late_q[1].slot);
    end
  end

  assign kill.valid = declare;
  assign kill.slot  = req_slot;

  // --------------------------------------------------------------------------
  // Bank holds
  // --------------------------------------------------------------------------

  logic [NUM_BANK-1:0] hold;
  logic [NUM_BANK-1:0] release_bank;
  logic [NUM_BANK-1:0] complete_bank;

  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      // Latest complete slot started by either stream, kept for a late fallback
      hold[b] = recent_valid_q && (recent_bank_q == 1'(b));

      for (int d = 0; d < NUM_DIR; d++) begin
        // Current slot served from this bank and not yet completed
        hold[b] |= stream_q[d].bank_valid && (stream_q[d].bank == 1'(b))
            && !(stream_q[d].count_known && (stream_q[d].completed >= stream_q[d].count));

        // Symbols served from this bank still in the apply array
        hold[b] |= (inflight_q[d][b] != '0);

        // Bank slot not yet reached by a stream that carries symbols of it
        hold[b] |= !bank_reached[b][d] && !(bank_q[b].count_known && (bank_q[b].count[d] == '0));

        // Late slot served from this bank, not yet reached by a stream
        for (int i = 0; i < NUM_LATE; i++) begin
          hold[b] |= late_q[i].valid && late_q[i].fallback_valid
              && (late_q[i].fallback_bank == 1'(b))
              && !late_reached[i][d]
              && !(late_q[i].count_known && (late_q[i].count[d] == '0));
        end
      end

      release_bank[b]  = (bank_q[b].state == BANK_COMPLETE) && !hold[b];
      complete_bank[b] = (bank_q[b].state == BANK_WRITING) && bank_q[b].closed
          && (bank_q[b].pending == '0) && !(dispatch_busy && (dispatch_bank == 1'(b)));
    end
  end

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------

  logic group_done_hit;
  logic fallback_ok;
  logic rsp_bank_valid;

  always_comb begin
    bank_d         = bank_q;
    stream_d       = stream_q;
    late_d         = late_q;
    inflight_d     = inflight_q;
    recent_valid_d = recent_valid_q;
    recent_bank_d  = recent_bank_q;
    recent_slot_d  = recent_slot_q;
    open_valid_d   = open_valid_q;
    open_slot_d    = open_slot_q;
    open_bank_d    = open_bank_q;
    open_last_d    = open_last_q;
    last_valid_d   = last_valid_q;
    last_slot_d    = last_slot_q;
    fallback_ok    = 1'b0;

    // Groups dispatched and written back
    group_done_hit = group_done_i.valid
        && (bank_q[group_done_i.bank].state == BANK_WRITING)
        && (bank_q[group_done_i.bank].slot == group_done_i.slot)
        && (bank_q[group_done_i.bank].pending != '0);
    for (int b = 0; b < NUM_BANK; b++) begin
      if (issue && (task_req_o.task_info.bank == 1'(b))) begin
        bank_d[b].pending = bank_d[b].pending + 1'b1;
      end
      if (group_done_hit && (group_done_i.bank == 1'(b))) begin
        bank_d[b].pending = bank_d[b].pending - 1'b1;
      end
    end

    // Completion and release
    for (int b = 0; b < NUM_BANK; b++) begin
      if (complete_bank[b]) begin
        bank_d[b].state = BANK_COMPLETE;
      end
      if (release_bank[b]) begin
        bank_d[b].state = BANK_FREE;
      end
    end

    // Descriptor at the head. A later slot closes the open slot even while it
    // waits for a bank, so the open bank can complete in the meantime.
    if (head_new_slot && open_valid_q) begin
      bank_d[open_bank_q].closed = 1'b1;
      open_valid_d = 1'b0;
    end

    if (head_alloc) begin
      bank_d[free_bank] = '{
          state: BANK_WRITING,
          slot: head.desc.slot,
          closed: 1'b0,
          count_known: 1'b0,
          count: '0,
          pending: '0
      };
    end

    if (head_commit) begin
      open_valid_d = !head.desc.end_of_slot;
      open_slot_d  = head.desc.slot;
      open_bank_d  = head_bank;
      open_last_d  = head.desc.last_group;
      last_valid_d = 1'b1;
      last_slot_d  = head.desc.slot;
      if (head.desc.end_of_slot) begin
        bank_d[head_bank].closed      = 1'b1;
        bank_d[head_bank].count_known = 1'b1;
        bank_d[head_bank].count       = head_counts;
      end
    end

    // A rejected end-of-slot descriptor closes the open slot of its number and
    // gives its symbol counts to every place that holds that slot.
    if (head_reject && head.desc.end_of_slot) begin
      if (head_same_open) begin
        bank_d[open_bank_q].closed = 1'b1;
        open_valid_d = 1'b0;
      end
      for (int b = 0; b < NUM_BANK; b++) begin
        if ((bank_q[b].state != BANK_FREE) && (bank_q[b].slot == head.desc.slot)
            && !bank_q[b].count_known) begin
          bank_d[b].count_known = 1'b1;
          bank_d[b].count       = head_counts;
        end
      end
      for (int i = 0; i < NUM_LATE; i++) begin
        if (late_q[i].valid && (late_q[i].slot == head.desc.slot) && !late_q[i].count_known) begin
          late_d[i].count_known = 1'b1;
          late_d[i].count       = head_counts;
        end
      end
      for (int d = 0; d < NUM_DIR; d++) begin
        if (stream_q[d].valid && (stream_q[d].slot == head.desc.slot)
            && !stream_q[d].count_known) begin
          stream_d[d].count_known = 1'b1;
          stream_d[d].count       = head_counts[d];
        end
      end
    end

    // Late slots that both streams have reached
    for (int i = 0; i < NUM_LATE; i++) begin
      if (&late_reached[i]) begin
        late_d[i].valid = 1'b0;
      end
    end

    // Symbol ends
    for (int d = 0; d < NUM_DIR; d++) begin
      if (tag_pop[d]) begin
        if (tag_out[d].bank_valid) begin
          inflight_d[d][tag_out[d].bank] = inflight_d[d][tag_out[d].bank] - 1'b1;
        end
        if (stream_q[d].valid && (tag_out[d].slot == stream_q[d].slot)) begin
          stream_d[d].completed = increment(stream_q[d].completed);
        end
      end
    end

    // Symbol start
    if (req_fire && req_new) begin
      stream_d[req_dir] = '{
          valid: 1'b1,
          slot: req_slot,
          bank_valid: 1'b0,
          bank: 1'b0,
          count_known: 1'b0,
          count: '0,
          started: symbols_t'(1),
          completed: '0
      };
    end

    if (swap) begin
      stream_d[req_dir].bank_valid  = 1'b1;
      stream_d[req_dir].bank        = complete_hit[1];
      stream_d[req_dir].count_known = bank_q[complete_hit[1]].count_known;
      stream_d[req_dir].count       = bank_q[complete_hit[1]].count[req_dir];
      if ((!recent_valid_q || slot_later(req_slot, recent_slot_q))
          && !release_bank[complete_hit[1]]) begin
        recent_valid_d = 1'b1;
        recent_bank_d  = complete_hit[1];
        recent_slot_d  = req_slot;
      end
    end

    if (join_late) begin
      fallback_ok = late_q[late_hit[1]].fallback_valid
          && (bank_q[late_q[late_hit[1]].fallback_bank].state == BANK_COMPLETE)
          && (bank_q[late_q[late_hit[1]].fallback_bank].slot == late_q[late_hit[1]].fallback_slot);
      stream_d[req_dir].bank_valid  = fallback_ok;
      stream_d[req_dir].bank        = late_q[late_hit[1]].fallback_bank;
      stream_d[req_dir].count_known = late_q[late_hit[1]].count_known;
      stream_d[req_dir].count       = late_q[late_hit[1]].count[req_dir];
    end

    if (declare) begin
      stream_d[req_dir].bank_valid = recent_valid_q;
      stream_d[req_dir].bank       = recent_bank_q;

      // The bank being written for the late slot is abandoned.
      for (int b = 0; b < NUM_BANK; b++) begin
        if (writing_hit[b]) begin
          stream_d[req_dir].count_known = bank_q[b].count_known;
          stream_d[req_dir].count       = bank_q[b].count[req_dir];
          bank_d[b] = '{
              state: BANK_FREE,
              slot: bank_q[b].slot,
              closed: 1'b0,
              count_known: 1'b0,
              count: '0,
              pending: '0
          };
        end
      end
      if (open_valid_q && (open_slot_q == req_slot)) begin
        open_valid_d = 1'b0;
      end

      if (late_alloc) begin
        late_d[late_index] = '{
            valid: 1'b1,
            slot: req_slot,
            fallback_valid: recent_valid_q,
            fallback_bank: recent_bank_q,
            fallback_slot: recent_slot_q,
            count_known: (writing_hit != '0) && bank_q[writing_hit[1]].count_known,
            count: bank_q[writing_hit[1]].count
        };
      end
    end

    if (req_fire && !req_new && !req_stale) begin
      stream_d[req_dir].started = increment(stream_q[req_dir].started);
    end

    // A stream pointer never outlives its bank.
    for (int d = 0; d < NUM_DIR; d++) begin
      if (release_bank[stream_d[d].bank]) begin
        stream_d[d].bank_valid = 1'b0;
      end
    end

    if (req_new) begin
      excess = stream_d[req_dir].count_known && (stream_d[req_dir].count == '0);
    end else begin
      excess = stream_q[req_dir].count_known
          && (stream_q[req_dir].started >= stream_q[req_dir].count);
    end
    rsp_bank_valid = !req_stale && !excess && stream_d[req_dir].bank_valid;

    if (req_fire && rsp_bank_valid) begin
      inflight_d[req_dir][stream_d[req_dir].bank] =
          inflight_d[req_dir][stream_d[req_dir].bank] + 1'b1;
    end
  end

  assign tag_in.bank_valid = rsp_bank_valid;
  assign tag_in.bank       = rsp_bank_valid && stream_d[req_dir].bank;
  assign tag_in.slot       = req_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q         <= '0;
      stream_q       <= '0;
      late_q         <= '0;
      inflight_q     <= '0;
      recent_valid_q <= 1'b0;
      recent_bank_q  <= 1'b0;
      recent_slot_q  <= '0;
      open_valid_q   <= 1'b0;
      open_slot_q    <= '0;
      open_bank_q    <= 1'b0;
      open_last_q    <= '0;
      last_valid_q   <= 1'b0;
      last_slot_q    <= '0;
    end else begin
      bank_q         <= bank_d;
      stream_q       <= stream_d;
      late_q         <= late_d;
      inflight_q     <= inflight_d;
      recent_valid_q <= recent_valid_d;
      recent_bank_q  <= recent_bank_d;
      recent_slot_q  <= recent_slot_d;
      open_valid_q   <= open_valid_d;
      open_slot_q    <= open_slot_d;
      open_bank_q    <= open_bank_d;
      open_last_q    <= open_last_d;
      last_valid_q   <= last_valid_d;
      last_slot_q    <= last_slot_d;
    end
  end

  // --------------------------------------------------------------------------
  // Error events
  // --------------------------------------------------------------------------

  ivm_err_evt_t [NUM_EVT-1:0] evt;

  always_comb begin
    evt = '0;

    evt[EVT_LATE].valid   = declare;
    evt[EVT_LATE].code    = ERR_LATE_JOB;
    evt[EVT_LATE].slot    = req_slot;

    evt[EVT_REJECT].valid = head_reject;
    evt[EVT_REJECT].code  = ERR_DESC_REJECT;
    evt[EVT_REJECT].slot  = head.desc.slot;
    evt[EVT_REJECT].group = head.desc.first_group;

    evt[EVT_STALE].valid  = req_fire && req_stale;
    evt[EVT_STALE].code   = ERR_STALE_SLOT;
    evt[EVT_STALE].slot   = req_slot;

    evt[EVT_COUNT].valid  = req_fire && !req_stale && excess;
    evt[EVT_COUNT].code   = ERR_SYMBOL_COUNT;
    evt[EVT_COUNT].slot   = req_slot;
  end

  ivm_err_evt_t err;

  ivm_job_seq_err #(
      .err_evt_t (ivm_err_evt_t),
      .NUM_SOURCE(NUM_EVT),
      .DEPTH     (4),
      .ROOM      (2)
  ) u_err (
      .clk   (clk),
      .rst_n (rst_n),
      .evt_i (evt),
      .room_o(err_room),
      .err_o (err)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  logic [NUM_BANK-1:0] clear_q;
  logic                slot_ready_q;
  logic [NUM_DIR-1:0]  swap_q;
  logic                late_job_q;
  logic                desc_reject_q;
  abandon_t            abandon_q;
  sym_rsp_t            rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_q       <= '0;
      slot_ready_q  <= 1'b0;
      swap_q        <= '0;
      late_job_q    <= 1'b0;
      desc_reject_q <= 1'b0;
      abandon_q     <= '0;
      rsp_q         <= '0;
    end else begin
      for (int b = 0; b < NUM_BANK; b++) begin
        clear_q[b] <= head_alloc && (free_bank == 1'(b));
      end
      slot_ready_q <= ((bank_q[0].state == BANK_WRITING) && (bank_d[0].state == BANK_COMPLETE))
          || ((bank_q[1].state == BANK_WRITING) && (bank_d[1].state == BANK_COMPLETE));
      for (int d = 0; d < NUM_DIR; d++) begin
        swap_q[d] <= swap && (req_dir == ivm_dir_e'(d));
      end
      late_job_q       <= declare;
      desc_reject_q    <= head_reject;
      abandon_q.valid  <= declare;
      abandon_q.slot   <= req_slot;
      rsp_q.valid      <= req_fire;
      rsp_q.bank_valid <= req_fire && rsp_bank_valid;
      rsp_q.bank       <= req_fire && rsp_bank_valid && stream_d[req_dir].bank;
      rsp_q.stale      <= req_fire && req_stale;
    end
  end

  always_comb begin
    sym_rsp_o       = rsp_q;
    sym_rsp_o.ready = req_take;
  end

  assign abandon_o = abandon_q;

  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      bank_ctrl_o[b]       = '0;
      bank_ctrl_o[b].state = bank_q[b].state;
      bank_ctrl_o[b].slot  = bank_q[b].slot;
      bank_ctrl_o[b].clear = clear_q[b];
    end
  end

  always_comb begin
    status_o               = '0;
    status_o.err           = err;
    status_o.late_job      = late_job_q;
    status_o.desc_reject   = desc_reject_q;
    status_o.slot_ready    = slot_ready_q;
    status_o.dl_swap       = swap_q[DIR_DL];
    status_o.ul_swap       = swap_q[DIR_UL];
    status_o.queue_level   = desc_push_rsp_o.level;
    for (int b = 0; b < NUM_BANK; b++) begin
      status_o.bank_state[b] = bank_q[b].state;
      status_o.bank_slot[b]  = bank_q[b].slot;
    end
    status_o.dl_bank_valid = stream_q[DIR_DL].bank_valid;
    status_o.dl_bank       = stream_q[DIR_DL].bank;
    status_o.ul_bank_valid = stream_q[DIR_UL].bank_valid;
    status_o.ul_bank       = stream_q[DIR_UL].bank;
    status_o.dl_slot       = stream_q[DIR_DL].slot;
    status_o.ul_slot       = stream_q[DIR_UL].slot;
  end

  // --------------------------------------------------------------------------
  // Unused fields
  // --------------------------------------------------------------------------

  logic unused_inputs;
  assign unused_inputs = ^{ctrl_i, group_done_i.group};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  // Never two banks for one slot, so never two complete ones
  assert property (@(posedge clk) disable iff (!rst_n)
                   !((bank_q[0].state != BANK_FREE) && (bank_q[1].state != BANK_FREE)
                     && (bank_q[0].slot == bank_q[1].slot)));

  // A stream is served only from a complete bank
  for (genvar d = 0; d < NUM_DIR; d++) begin : g_stream_assert
    assert property (@(posedge clk) disable iff (!rst_n)
                     stream_q[d].bank_valid |-> bank_q[stream_q[d].bank].state == BANK_COMPLETE);

    // The serving bank never changes inside a slot, and a lost bank stays lost
    assert property (@(posedge clk) disable iff (!rst_n)
                     stream_q[d].valid && stream_q[d].bank_valid
                     |=> !stream_q[d].valid || (stream_q[d].slot != $past(stream_q[d].slot))
                     || !stream_q[d].bank_valid || (stream_q[d].bank == $past(stream_q[d].bank)));

    assert property (@(posedge clk) disable iff (!rst_n)
                     stream_q[d].valid && !stream_q[d].bank_valid
                     |=> (stream_q[d].slot != $past(stream_q[d].slot)) || !stream_q[d].bank_valid);

    assert property (@(posedge clk) disable iff (!rst_n)
                     sym_end_i.valid && (sym_end_i.dir == ivm_dir_e'(d)) |-> tag_valid[d]);
  end

  // The latest started complete slot stays in its bank
  assert property (@(posedge clk) disable iff (!rst_n)
                   recent_valid_q |-> (bank_q[recent_bank_q].state == BANK_COMPLETE)
                   && (bank_q[recent_bank_q].slot == recent_slot_q));

  // One response per request, in order, two cycles after acceptance
  assert property (@(posedge clk) disable iff (!rst_n) sym_rsp_o.ready |-> sym_req_i.valid);

  assert property (@(posedge clk) disable iff (!rst_n)
                   req_q.valid && !req_fire |=> req_q.valid && $stable(req_q));

  assert property (@(posedge clk) disable iff (!rst_n) sym_rsp_o.valid == $past(req_fire));

  assert property (@(posedge clk) disable iff (!rst_n)
                   sym_req_i.valid && !sym_rsp_o.ready |=> $stable(sym_req_i));

  // Tasks go only into the writing bank of their slot
  assert property (@(posedge clk) disable iff (!rst_n)
                   task_req_o.valid && task_rsp_i.ready
                   |-> (bank_q[task_req_o.task_info.bank].state == BANK_WRITING)
                   && (bank_q[task_req_o.task_info.bank].slot == task_req_o.task_info.slot));

  assert property (@(posedge clk) disable iff (!rst_n) head_alloc |-> free_valid);

  assert property (@(posedge clk) disable iff (!rst_n) !(head_take && req_q.valid));

  // A group comes back only for a group dispatched into its bank
  assert property (@(posedge clk) disable iff (!rst_n)
                   group_done_i.valid && (bank_q[group_done_i.bank].state == BANK_WRITING)
                   && (bank_q[group_done_i.bank].slot == group_done_i.slot)
                   |-> bank_q[group_done_i.bank].pending != '0);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
