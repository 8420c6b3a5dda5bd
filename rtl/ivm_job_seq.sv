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
    parameter type      seq_status_t    = ivm_pkg::ivm_seq_status_t,
    parameter type      bank_release_t  = ivm_pkg::ivm_bank_release_t,
    /* verilator lint_off UNUSEDPARAM */
    parameter bit       WEIGHTS_ONLY    = 1'b0
    /* verilator lint_on UNUSEDPARAM */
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
    /* verilator lint_off UNUSEDSIGNAL */
    input  bank_release_t        bank_release_i,
    /* verilator lint_on UNUSEDSIGNAL */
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
  localparam int INFLIGHT_W  = $clog2(TAG_DEPTH + 1);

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

  typedef logic [INFLIGHT_W-1:0] inflight_t;

  // The stream has started this slot or a later one
  function automatic logic reached(logic stream_valid, logic [SLOT_W-1:0] stream_slot,
                                   logic [SLOT_W-1:0] slot);
    return stream_valid && !slot_later(slot, stream_slot);
  endfunction

  function automatic symbols_t increment(symbols_t value);
    return (&value) ? value : value + 1'b1;
  endfunction

  // Slot 64 or more behind, or 65 or more ahead of, the newest slot begun
  function automatic logic slot_outside(logic [SLOT_W-1:0] newest, logic [SLOT_W-1:0] slot);
    logic [SLOT_W-1:0] distance;
    distance = newest - slot;
    return distance[SLOT_W-1] ^ distance[SLOT_W-2];
  endfunction

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  bank_t     [NUM_BANK-1:0]               bank_q;
  stream_t   [NUM_DIR-1:0]                stream_q;
  stream_t   [NUM_DIR-1:0]                stream_d;
  late_t     [NUM_LATE-1:0]               late_q;
  late_t     [NUM_LATE-1:0]               late_d;
  inflight_t [NUM_DIR-1:0][NUM_BANK-1:0]  inflight;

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

  logic              newest_valid_q;
  logic              newest_valid_d;
  logic [SLOT_W-1:0] newest_slot_q;
  logic [SLOT_W-1:0] newest_slot_d;

  // Slot that a stream finished on a declared count of zero without starting it
  logic [NUM_DIR-1:0]             skipped_valid_q;
  logic [NUM_DIR-1:0]             skipped_valid_d;
  logic [NUM_DIR-1:0][SLOT_W-1:0] skipped_slot_q;
  logic [NUM_DIR-1:0][SLOT_W-1:0] skipped_slot_d;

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

  sym_req_t                       req_q;
  logic                           req_fire;
  logic                           err_room;
  logic                           rsp_bank_valid;
  logic                           rsp_bank;
  logic                           req_stale;
  logic [NUM_DIR-1:0]             sym_done;
  logic [NUM_DIR-1:0][SLOT_W-1:0] sym_done_slot;

  ivm_job_seq_symbol #(
      .sym_req_t(sym_req_t),
      .sym_rsp_t(sym_rsp_t),
      .sym_end_t(sym_end_t),
      .NUM_BANK (NUM_BANK),
      .NUM_DIR  (NUM_DIR),
      .TAG_DEPTH(TAG_DEPTH)
  ) u_symbol (
      .clk                (clk),
      .rst_n              (rst_n),
      .sym_req_i          (sym_req_i),
      .sym_rsp_o          (sym_rsp_o),
      .sym_end_i          (sym_end_i),
      .room_i             (err_room),
      .req_o              (req_q),
      .fire_o             (req_fire),
      .answer_bank_valid_i(rsp_bank_valid),
      .answer_bank_i      (rsp_bank),
      .answer_stale_i     (req_stale),
      .end_o              (sym_done),
      .end_slot_o         (sym_done_slot),
      .inflight_o         (inflight)
  );

  // --------------------------------------------------------------------------
  // Stream positions
  // --------------------------------------------------------------------------

  logic [NUM_DIR-1:0]                head_reached;
  logic [NUM_LATE-1:0][NUM_DIR-1:0]  late_reached;

  always_comb begin
    for (int d = 0; d < NUM_DIR; d++) begin
      head_reached[d] = reached(stream_q[d].valid, stream_q[d].slot, head.desc.slot);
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
  logic head_close;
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

    head_reject    = head_go && !head_accept;
    head_commit    = head_go && head_accept && load_ready && (head_same_open || free_valid);
    head_alloc     = head_commit && !head_same_open;
    head_bank      = head_same_open ? open_bank_q : free_bank;
    head_take      = head_reject || head_commit;

    // A later slot closes the open slot even while it waits for a bank, so the
    // open bank can complete in the meantime.
    head_close     = open_valid_q && ((head_go && head_accept && !head_same_open)
        || (head_reject && head.desc.end_of_slot && head_same_open));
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
  logic [NUM_BANK-1:0] complete_hit;
  logic [NUM_BANK-1:0] writing_hit;
  logic [NUM_LATE-1:0] late_hit;
  logic              swap;
  logic              join_late;
  logic              declare;
  logic              late_alloc;
  logic              late_index;
  logic              skip_hit;
  logic              excess;

  logic                recent_kept;
  logic [NUM_LATE-1:0] late_kept;
  logic [NUM_DIR-1:0]  skipped_kept;

  always_comb begin
    req_dir    = req_q.dir;
    req_slot   = req_q.slot;
    req_new    = !stream_q[req_dir].valid || slot_later(req_slot, stream_q[req_dir].slot);
    req_stale  = stream_q[req_dir].valid && slot_later(stream_q[req_dir].slot, req_slot);

    // Newest slot begun on either stream
    newest_valid_d = newest_valid_q;
    newest_slot_d  = newest_slot_q;
    if (req_fire && req_new && (!newest_valid_q || slot_later(req_slot, newest_slot_q))) begin
      newest_valid_d = 1'b1;
      newest_slot_d  = req_slot;
    end

    // Records that a new slot pushes out of the window are not used for it.
    // Stream records need no such filter, because no request of either stream
    // can meet one before it is dropped at the end of this cycle.
    recent_kept = recent_valid_q
        && !(newest_valid_d && slot_outside(newest_slot_d, recent_slot_q));
    for (int i = 0; i < NUM_LATE; i++) begin
      late_kept[i] = late_q[i].valid
          && !(newest_valid_d && slot_outside(newest_slot_d, late_q[i].slot));
    end
    for (int d = 0; d < NUM_DIR; d++) begin
      skipped_kept[d] = skipped_valid_q[d]
          && !(newest_valid_d && slot_outside(newest_slot_d, skipped_slot_q[d]));
    end

    for (int b = 0; b < NUM_BANK; b++) begin
      complete_hit[b] = (bank_q[b].state == BANK_COMPLETE) && (bank_q[b].slot == req_slot);
      writing_hit[b]  = (bank_q[b].state == BANK_WRITING) && (bank_q[b].slot == req_slot);
    end
    for (int i = 0; i < NUM_LATE; i++) begin
      late_hit[i] = late_kept[i] && (late_q[i].slot == req_slot);
    end

    swap      = req_fire && req_new && (complete_hit != '0);
    join_late = req_fire && req_new && (complete_hit == '0) && (late_hit != '0);
    declare   = req_fire && req_new && (complete_hit == '0) && (late_hit == '0);

    skip_hit  = req_fire && req_new && skipped_kept[req_dir]
        && (skipped_slot_q[req_dir] == req_slot);

    // Only a stream that has yet to reach the late slot needs its entry.
    late_alloc = declare && !reached(stream_q[!req_dir].valid, stream_q[!req_dir].slot, req_slot);

    // A full late table gives up its older slot.
    if (!late_kept[0]) begin
      late_index = 1'b0;
    end else if (!late_kept[1]) begin
      late_index = 1'b1;
    end else begin
      late_index = slot_later(late_q[0].slot, late_q[1].slot);
    end
  end

  assign kill.valid = declare;
  assign kill.slot  = req_slot;

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------

  logic [NUM_BANK-1:0]              release_bank;
  logic [NUM_BANK-1:0][NUM_DIR-1:0] bank_unreached;
  logic                             slot_ready;

  ivm_job_seq_bank #(
      .NUM_BANK    (NUM_BANK),
      .NUM_DIR     (NUM_DIR),
      .NUM_LATE    (NUM_LATE),
      .INFLIGHT_W  (INFLIGHT_W),
      .bank_t      (bank_t),
      .stream_t    (stream_t),
      .late_t      (late_t),
      .counts_t    (counts_t),
      .bank_ctrl_t (bank_ctrl_t),
      .group_done_t(group_done_t)
  ) u_bank (
      .clk            (clk),
      .rst_n          (rst_n),
      .issue_i        (issue),
      .issue_bank_i   (task_req_o.task_info.bank),
      .dispatch_busy_i(dispatch_busy),
      .dispatch_bank_i(dispatch_bank),
      .group_done_i   (group_done_i),
      .alloc_i        (head_alloc),
      .alloc_bank_i   (free_bank),
      .close_i        (head_close),
      .close_bank_i   (open_bank_q),
      .end_i          (head_commit && head.desc.end_of_slot),
      .end_bank_i     (head_bank),
      .late_end_i     (head_reject && head.desc.end_of_slot),
      .desc_slot_i    (head.desc.slot),
      .desc_counts_i  (head_counts),
      .abandon_i      (declare),
      .abandon_slot_i (req_slot),
      .stream_i       (stream_q),
      .late_i         (late_q),
      .inflight_i     (inflight),
      .recent_valid_i (recent_valid_q),
      .recent_bank_i  (recent_bank_q),
      .newest_valid_i (newest_valid_q),
      .newest_slot_i  (newest_slot_q),
      .bank_o         (bank_q),
      .bank_ctrl_o    (bank_ctrl_o),
      .slot_ready_o   (slot_ready),
      .release_o      (release_bank),
      .unreached_o    (bank_unreached)
  );

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------

  logic fallback_ok;

  always_comb begin
    stream_d       = stream_q;
    late_d         = late_q;
    recent_valid_d = recent_kept;
    recent_bank_d  = recent_bank_q;
    recent_slot_d  = recent_slot_q;
    open_valid_d   = open_valid_q;
    open_slot_d    = open_slot_q;
    open_bank_d    = open_bank_q;
    open_last_d    = open_last_q;
    last_valid_d   = last_valid_q;
    last_slot_d    = last_slot_q;
    skipped_valid_d = skipped_kept;
    skipped_slot_d  = skipped_slot_q;
    fallback_ok     = 1'b0;

    // Slot records outside the window are dropped before the serial
    // comparison can turn them round. A record written later in this block
    // outside the window is dropped in the next cycle.
    for (int i = 0; i < NUM_LATE; i++) begin
      late_d[i].valid = late_kept[i];
    end
    if (newest_valid_d) begin
      for (int d = 0; d < NUM_DIR; d++) begin
        if (slot_outside(newest_slot_d, stream_q[d].slot)) begin
          stream_d[d].valid      = 1'b0;
          stream_d[d].bank_valid = 1'b0;
        end
      end
      if (slot_outside(newest_slot_d, last_slot_q)) begin
        last_valid_d = 1'b0;
      end
    end

    // A stream released from a slot by a count of zero remembers it, so that
    // a stray symbol of that slot is still counted as excess.
    for (int b = 0; b < NUM_BANK; b++) begin
      for (int d = 0; d < NUM_DIR; d++) begin
        if (release_bank[b] && bank_unreached[b][d]) begin
          skipped_valid_d[d] = 1'b1;
          skipped_slot_d[d]  = bank_q[b].slot;
        end
      end
    end

    // Descriptor at the head
    if (head_close) begin
      open_valid_d = 1'b0;
    end

    if (head_commit) begin
      open_valid_d = !head.desc.end_of_slot;
      open_slot_d  = head.desc.slot;
      open_bank_d  = head_bank;
      open_last_d  = head.desc.last_group;
      last_valid_d = 1'b1;
      last_slot_d  = head.desc.slot;
    end

    // Counts of a rejected end-of-slot descriptor
    if (head_reject && head.desc.end_of_slot) begin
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
      if (sym_done[d]) begin
        if (stream_q[d].valid && (sym_done_slot[d] == stream_q[d].slot)) begin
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
      if ((!recent_kept || slot_later(req_slot, recent_slot_q))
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
      stream_d[req_dir].bank_valid = recent_kept;
      stream_d[req_dir].bank       = recent_bank_q;

      // The bank being written for the late slot is abandoned.
      for (int b = 0; b < NUM_BANK; b++) begin
        if (writing_hit[b]) begin
          stream_d[req_dir].count_known = bank_q[b].count_known;
          stream_d[req_dir].count       = bank_q[b].count[req_dir];
        end
      end
      if (open_valid_q && (open_slot_q == req_slot)) begin
        open_valid_d = 1'b0;
      end

      if (late_alloc) begin
        late_d[late_index] = '{
            valid: 1'b1,
            slot: req_slot,
            fallback_valid: recent_kept,
            fallback_bank: recent_bank_q,
            fallback_slot: recent_slot_q,
            count_known: (writing_hit != '0) && bank_q[writing_hit[1]].count_known,
            count: bank_q[writing_hit[1]].count
        };
      end
    end

    if (skip_hit) begin
      stream_d[req_dir].count_known = 1'b1;
      stream_d[req_dir].count       = '0;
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
    rsp_bank       = stream_d[req_dir].bank;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_q       <= '0;
      late_q         <= '0;
      recent_valid_q <= 1'b0;
      recent_bank_q  <= 1'b0;
      recent_slot_q  <= '0;
      open_valid_q   <= 1'b0;
      open_slot_q    <= '0;
      open_bank_q    <= 1'b0;
      open_last_q    <= '0;
      last_valid_q   <= 1'b0;
      last_slot_q    <= '0;
      newest_valid_q <= 1'b0;
      newest_slot_q  <= '0;
      skipped_valid_q <= '0;
      skipped_slot_q  <= '0;
    end else begin
      stream_q       <= stream_d;
      late_q         <= late_d;
      recent_valid_q <= recent_valid_d;
      recent_bank_q  <= recent_bank_d;
      recent_slot_q  <= recent_slot_d;
      open_valid_q   <= open_valid_d;
      open_slot_q    <= open_slot_d;
      open_bank_q    <= open_bank_d;
      open_last_q    <= open_last_d;
      last_valid_q   <= last_valid_d;
      last_slot_q    <= last_slot_d;
      newest_valid_q <= newest_valid_d;
      newest_slot_q  <= newest_slot_d;
      skipped_valid_q <= skipped_valid_d;
      skipped_slot_q  <= skipped_slot_d;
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

  logic [NUM_DIR-1:0]  swap_q;
  logic                late_job_q;
  logic                desc_reject_q;
  abandon_t            abandon_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_q        <= '0;
      late_job_q    <= 1'b0;
      desc_reject_q <= 1'b0;
      abandon_q     <= '0;
    end else begin
      for (int d = 0; d < NUM_DIR; d++) begin
        swap_q[d] <= swap && (req_dir == ivm_dir_e'(d));
      end
      late_job_q      <= declare;
      desc_reject_q   <= head_reject;
      abandon_q.valid <= declare;
      abandon_q.slot  <= req_slot;
    end
  end

  assign abandon_o = abandon_q;

  always_comb begin
    status_o               = '0;
    status_o.err           = err;
    status_o.late_job      = late_job_q;
    status_o.desc_reject   = desc_reject_q;
    status_o.slot_ready    = slot_ready;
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
  assign unused_inputs = ^ctrl_i;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  // A free or writing bank, including one just released or cleared, has no
  // symbol in flight and no stream pointer naming it
  for (genvar b = 0; b < NUM_BANK; b++) begin : g_bank_assert
    for (genvar d = 0; d < NUM_DIR; d++) begin : g_dir
      assert property (@(posedge clk) disable iff (!rst_n)
                       bank_q[b].state != BANK_COMPLETE
                       |-> (inflight[d][b] == '0)
                       && !(stream_q[d].bank_valid && (stream_q[d].bank == 1'(b))));
    end
  end

  for (genvar d = 0; d < NUM_DIR; d++) begin : g_stream_assert
    // No stream is past the newest slot
    assert property (@(posedge clk) disable iff (!rst_n)
                     stream_q[d].valid
                     |-> newest_valid_q && !slot_later(stream_q[d].slot, newest_slot_q));

    // Records outside the window last one cycle at most
    assert property (@(posedge clk) disable iff (!rst_n)
                     newest_valid_q
                     && stream_q[d].valid && slot_outside(newest_slot_q, stream_q[d].slot)
                     |=> !stream_q[d].valid || (stream_q[d].slot != $past(stream_q[d].slot)));

    assert property (@(posedge clk) disable iff (!rst_n)
                     newest_valid_q
                     && skipped_valid_q[d] && slot_outside(newest_slot_q, skipped_slot_q[d])
                     |=> !skipped_valid_q[d] || (skipped_slot_q[d] != $past(skipped_slot_q[d])));

    // The serving bank never changes inside a slot, and a lost bank stays lost
    assert property (@(posedge clk) disable iff (!rst_n)
                     stream_q[d].valid && stream_q[d].bank_valid
                     |=> !stream_q[d].valid || (stream_q[d].slot != $past(stream_q[d].slot))
                     || !stream_q[d].bank_valid || (stream_q[d].bank == $past(stream_q[d].bank)));

    assert property (@(posedge clk) disable iff (!rst_n)
                     stream_q[d].valid && !stream_q[d].bank_valid
                     |=> (stream_q[d].slot != $past(stream_q[d].slot)) || !stream_q[d].bank_valid);
  end

  // The latest started complete slot stays in its bank
  assert property (@(posedge clk) disable iff (!rst_n)
                   recent_valid_q |-> (bank_q[recent_bank_q].state == BANK_COMPLETE)
                   && (bank_q[recent_bank_q].slot == recent_slot_q));

  for (genvar i = 0; i < NUM_LATE; i++) begin : g_late_assert
    assert property (@(posedge clk) disable iff (!rst_n)
                     newest_valid_q
                     && late_q[i].valid && slot_outside(newest_slot_q, late_q[i].slot)
                     |=> !late_q[i].valid || (late_q[i].slot != $past(late_q[i].slot)));
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   newest_valid_q
                   && recent_valid_q && slot_outside(newest_slot_q, recent_slot_q)
                   |=> !recent_valid_q || (recent_slot_q != $past(recent_slot_q)));

  assert property (@(posedge clk) disable iff (!rst_n)
                   newest_valid_q
                   && last_valid_q && slot_outside(newest_slot_q, last_slot_q)
                   |=> !last_valid_q || (last_slot_q != $past(last_slot_q)));

  // A symbol is given only a complete bank that stays for it
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_fire && rsp_bank_valid
                   |-> (bank_q[rsp_bank].state == BANK_COMPLETE) && !release_bank[rsp_bank]);

  // Tasks go only into the writing bank of their slot
  assert property (@(posedge clk) disable iff (!rst_n)
                   task_req_o.valid && task_rsp_i.ready
                   |-> (bank_q[task_req_o.task_info.bank].state == BANK_WRITING)
                   && (bank_q[task_req_o.task_info.bank].slot == task_req_o.task_info.slot));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
