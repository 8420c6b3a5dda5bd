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
    parameter type      desc_take_t     = ivm_pkg::ivm_desc_take_t,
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
    parameter type      cal_ctrl_t      = ivm_pkg::ivm_cal_ctrl_t,
    parameter bit       WEIGHTS_ONLY    = 1'b0
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  ctrl_t                ctrl_i,
    input  cal_ctrl_t            cal_ctrl_i,
    input  desc_push_t           desc_push_i,
    output desc_push_rsp_t       desc_push_rsp_o,
    output desc_take_t           desc_take_o,
    output task_req_t            task_req_o,
    input  task_rsp_t            task_rsp_i,
    output abandon_t             abandon_o,
    output bank_ctrl_t     [1:0] bank_ctrl_o,
    input  group_done_t          group_done_i,
    input  sym_req_t             sym_req_i,
    output sym_rsp_t             sym_rsp_o,
    input  sym_end_t             sym_end_i,
    input  bank_release_t        bank_release_i,
    output seq_status_t          status_o
);

  // --------------------------------------------------------------------------
  // Sizes and types
  // --------------------------------------------------------------------------

  localparam int NUM_BANK = 2;
  localparam int NUM_DIR = 2;
  localparam int NUM_LATE = 2;
  localparam int PENDING_W = GROUP_W + 1;
  localparam int TAG_DEPTH = 4;
  localparam int INFLIGHT_W = $clog2(TAG_DEPTH + 1);

  // Error sources in ascending code order
  localparam int EVT_LATE = 0;
  localparam int EVT_REJECT = 1;
  localparam int EVT_STALE = 2;
  localparam int EVT_COUNT = 3;
  localparam int NUM_EVT = 4;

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
    logic               valid;
    logic [SLOT_W-1:0]  slot;
    logic               fallback_valid;
    logic               fallback_bank;
    logic [SLOT_W-1:0]  fallback_slot;
    logic               count_known;
    counts_t            count;
    logic [NUM_DIR-1:0] passed;
  } late_t;

  typedef logic [INFLIGHT_W-1:0] inflight_t;

  // The stream has started this slot or a later one
  function automatic logic reached(logic stream_valid, logic [SLOT_W-1:0] stream_slot,
                                   logic [SLOT_W-1:0] slot);
    return stream_valid && !slot_later(slot, stream_slot);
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

  bank_t      [  NUM_BANK-1:0]               bank_q;
  stream_t    [   NUM_DIR-1:0]               stream_q;
  late_t      [  NUM_LATE-1:0]               late_q;
  inflight_t  [   NUM_DIR-1:0][NUM_BANK-1:0] inflight;

  logic                                      open_valid_q;
  logic                                      open_valid_d;
  logic       [    SLOT_W-1:0]               open_slot_q;
  logic       [    SLOT_W-1:0]               open_slot_d;
  logic                                      open_bank_q;
  logic                                      open_bank_d;
  logic       [   GROUP_W-1:0]               open_last_q;
  logic       [   GROUP_W-1:0]               open_last_d;

  logic                                      last_valid_q;
  logic                                      last_valid_d;
  logic       [    SLOT_W-1:0]               last_slot_q;
  logic       [    SLOT_W-1:0]               last_slot_d;

  // --------------------------------------------------------------------------
  // Descriptor intake
  // --------------------------------------------------------------------------

  desc_push_t                                head;
  logic                                      head_fault;
  logic                                      head_take;

  logic       [DESC_SEQ_W-1:0]               head_seq;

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
      .head_seq_o     (head_seq),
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

  // The weights-only build has no streams, so no symbol is ever decided and
  // no slot is declared late there.
  sym_req_t sym_req;
  sym_end_t sym_end;

  assign sym_req = WEIGHTS_ONLY ? '0 : sym_req_i;
  assign sym_end = WEIGHTS_ONLY ? '0 : sym_end_i;

  sym_req_t                           req_q;
  logic                               req_fire;
  logic                               err_room;
  logic                               rsp_bank_valid;
  logic                               rsp_bank;
  logic                               req_stale;
  logic     [NUM_DIR-1:0]             sym_done;
  logic     [NUM_DIR-1:0][SLOT_W-1:0] sym_done_slot;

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
      .sym_req_i          (sym_req),
      .sym_rsp_o          (sym_rsp_o),
      .sym_end_i          (sym_end),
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
  // Slot record expiry
  // --------------------------------------------------------------------------

  typedef logic [SLOT_TIMEOUT_W-1:0] idle_t;

  logic expire_q;
  logic expire;

  // The count runs one cycle ahead of the idle time, so that the compare
  // ends in expire_q and the record drop starts from a flop. A decision in
  // the cycle of the expiry cancels it.
  if (WEIGHTS_ONLY) begin : g_no_expiry
    assign expire_q = 1'b0;
  end else begin : g_expiry
    idle_t ahead_q;
    logic  restart;

    assign restart = req_fire || expire_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ahead_q  <= idle_t'(1);
        expire_q <= 1'b0;
      end else begin
        if (restart) begin
          ahead_q <= idle_t'(2);
        end else if (ahead_q != '1) begin
          ahead_q <= ahead_q + 1'b1;
        end
        expire_q <= (ctrl_i.slot_timeout != '0) && (restart ?
            (ctrl_i.slot_timeout == idle_t'(1)) : (ahead_q >= ctrl_i.slot_timeout));
      end
    end
  end

  assign expire = expire_q && !req_fire;

  // The first expiry after a symbol decision starts a pause. It ends what
  // was posted before the pause and no stream has started: the banks, the
  // open slot and the queued descriptors. Slot numbers cannot tell a pause
  // of 256 + k slots from one of k, so nothing of it is kept for after.
  logic fresh_q;
  logic purge;

  assign purge = expire && fresh_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fresh_q <= 1'b0;
    end else if (req_fire) begin
      fresh_q <= 1'b1;
    end else if (expire) begin
      fresh_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Stream positions
  // --------------------------------------------------------------------------

  logic [NUM_DIR-1:0] head_reached;

  always_comb begin
    for (int d = 0; d < NUM_DIR; d++) begin
      head_reached[d] = reached(stream_q[d].valid, stream_q[d].slot, head.desc.slot);
    end
  end

  // --------------------------------------------------------------------------
  // Head decision
  // --------------------------------------------------------------------------

  logic    [NUM_BANK-1:0] bank_started;
  logic                   head_unordered;
  logic    [  SLOT_W-1:0] head_ahead;
  logic                   head_same_open;
  logic                   head_held;
  logic                   head_held_started;
  logic                   head_order_ok;
  logic                   head_range_ok;
  logic                   head_started;
  logic                   head_accept;
  logic                   head_go;
  logic                   head_close;
  logic                   head_reject;
  logic                   head_commit;
  logic                   head_alloc;
  logic                   head_pause;
  logic                   head_stale;
  logic                   head_discard;
  logic                   head_bank;
  logic                   free_valid;
  logic                   free_bank;

  counts_t                head_counts;

  assign head_counts[DIR_DL] = head.desc.num_dl_symbols;
  assign head_counts[DIR_UL] = head.desc.num_ul_symbols;

  always_comb begin
    // With no earlier slot to compare with, a descriptor of the open slot
    // continues it only when its groups follow on. Otherwise it begins a new
    // slot of that number, and a bank holding the number is dropped. A slot
    // 64 or more after the last accepted one follows a pause just as well.
    head_ahead = head.desc.slot - last_slot_q;
    head_unordered = !WEIGHTS_ONLY
        && (!last_valid_q || ((head_ahead >= SLOT_W'(64)) && (head_ahead < SLOT_W'(128))));
    head_same_open = open_valid_q && (head.desc.slot == open_slot_q)
        && (!head_unordered || (head.desc.first_group > open_last_q));
    head_order_ok = !last_valid_q || slot_later(head.desc.slot, last_slot_q) || head_same_open;

    // A bank can still hold the slot number only after the numbers wrap.
    head_held = 1'b0;
    head_held_started = 1'b0;
    for (int b = 0; b < NUM_BANK; b++) begin
      head_held |= (bank_q[b].state != BANK_FREE) && (bank_q[b].slot == head.desc.slot);
      head_held_started |= (bank_q[b].state != BANK_FREE) && (bank_q[b].slot == head.desc.slot)
          && bank_started[b];
    end
    head_order_ok &= head_same_open || !head_held || (head_unordered && !head_held_started);

    head_range_ok = !head_same_open || (head.desc.first_group > open_last_q);
    head_started = (head_reached != '0);
    head_accept = !head_fault && head_order_ok && head_range_ok && !head_started;

    // Symbol decisions change the stream slots, so the head waits for them,
    // and for the start of a pause. A descriptor queued at the start of a
    // pause is discarded unchecked, whether or not the block is enabled.
    head_pause = expire_q && fresh_q;
    head_discard = head.valid && head_stale && !req_q.valid && !head_pause;
    head_go = head.valid && !head_stale && ctrl_i.enable && !req_q.valid && err_room && !head_pause;

    free_valid = (bank_q[0].state == BANK_FREE) || (bank_q[1].state == BANK_FREE);
    free_bank = (bank_q[0].state != BANK_FREE);

    head_reject = head_go && !head_accept;
    head_commit = head_go && head_accept && load_ready
        && (head_same_open || (free_valid && !head_held));
    head_alloc = head_commit && !head_same_open;
    head_bank = head_same_open ? open_bank_q : free_bank;
    head_take = head_reject || head_commit || head_discard;

    // A later slot closes the open slot even while it waits for a bank, so the
    // open bank can complete in the meantime.
    head_close     = open_valid_q && ((head_go && head_accept && !head_same_open)
        || (head_reject && head.desc.end_of_slot && head_same_open));
  end

  // A new slot compared with no earlier slot drops the banks that no stream
  // has started, except those of the 63 slots before it, which software can
  // have posted ahead of the streams. The others were accepted before it, so
  // their numbers date from before a jump of the streams or were never
  // carried. The start of a pause drops every such bank. The bank unit keeps
  // the banks that a stream has started.
  logic [NUM_BANK-1:0] bank_drop;

  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      logic [SLOT_W-1:0] ahead;
      ahead = head.desc.slot - bank_q[b].slot;
      bank_drop[b] = purge || (head_unordered && head_go && head_accept && !head_same_open
          && (bank_q[b].state != BANK_FREE) && !((ahead != '0) && (ahead < SLOT_W'(64))));
    end
  end

  // Descriptors queued at the start of a pause, the head included. No
  // descriptor is taken in that cycle, so the level counts them exactly.
  logic [DESC_LEVEL_W-1:0] stale_q;

  assign head_stale = (stale_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stale_q <= '0;
    end else if (purge) begin
      stale_q <= desc_push_rsp_o.level;
    end else if (head_discard) begin
      stale_q <= stale_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Calibration binding
  // --------------------------------------------------------------------------

  ivm_cal_bind_t                cal_q;
  ivm_cal_bind_t                cal_next;
  ivm_cal_bind_t [NUM_BANK-1:0] bank_cal_q;
  ivm_cal_bind_t                load_cal;
  logic                         cal_take;
  logic                         cal_take_q;
  logic                         cal_taken_q;

  // The register file drops the commit some cycles after the take pulse, so
  // a commit once taken is ignored until it has fallen.
  assign cal_take = head_alloc && cal_ctrl_i.commit && !cal_taken_q;

  always_comb begin
    cal_next = cal_q;
    if (cal_take) begin
      cal_next.row    = !cal_q.row;
      cal_next.enable = cal_ctrl_i.enable;
      cal_next.count  = cal_q.count + 1'b1;
    end

    load_cal      = head_alloc ? cal_next : bank_cal_q[head_bank];
    load_cal.take = cal_take;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_q       <= '0;
      bank_cal_q  <= '0;
      cal_take_q  <= 1'b0;
      cal_taken_q <= 1'b0;
    end else begin
      cal_q      <= cal_next;
      cal_take_q <= cal_take;
      if (cal_take) begin
        cal_taken_q <= 1'b1;
      end else if (!cal_ctrl_i.commit) begin
        cal_taken_q <= 1'b0;
      end
      if (head_alloc) begin
        bank_cal_q[free_bank] <= cal_next;
      end
    end
  end

  always_comb begin
    load                       = '0;
    load.valid                 = head_commit;
    load.task_info.slot        = head.desc.slot;
    load.task_info.group       = head.desc.first_group;
    load.task_info.bank        = head_bank;
    load.task_info.own_mask    = head.desc.own_mask;
    load.task_info.null_mask   = head.desc.null_mask;
    load.task_info.dl_reg      = head.desc.dl_reg;
    load.task_info.ul_noise    = head.desc.ul_noise;
    load.task_info.layer_map   = head.desc.layer_map;
    // No earlier slot was compared with, so the ingest restarts its order here
    load.task_info.order_start = !last_valid_q;
    load.task_info.cal         = load_cal;
  end

  // --------------------------------------------------------------------------
  // Stream slots and symbol decision
  // --------------------------------------------------------------------------

  logic     [NUM_BANK-1:0]              release_bank;
  logic     [NUM_BANK-1:0]              bank_expired;
  logic     [NUM_BANK-1:0][NUM_DIR-1:0] bank_unreached;
  logic     [NUM_BANK-1:0]              bank_passed;
  logic                                 passed_go;
  logic                                 passed_bank;
  logic                                 abandon;
  logic     [  SLOT_W-1:0]              abandon_slot;
  logic                                 slot_ready;
  ivm_dir_e                             req_dir;
  logic     [  SLOT_W-1:0]              req_slot;
  logic                                 swap;
  logic                                 declare;
  logic                                 excess;
  logic                                 recent_valid;
  logic                                 recent_bank;
  logic                                 newest_valid_q;
  logic     [  SLOT_W-1:0]              newest_slot_q;
  logic                                 newest_valid_d;
  logic     [  SLOT_W-1:0]              newest_slot_d;

  assign req_dir  = req_q.dir;
  assign req_slot = req_q.slot;

  ivm_job_seq_stream #(
      .NUM_BANK(NUM_BANK),
      .NUM_DIR (NUM_DIR),
      .NUM_LATE(NUM_LATE),
      .bank_t  (bank_t),
      .stream_t(stream_t),
      .late_t  (late_t),
      .counts_t(counts_t)
  ) u_stream (
      .clk                (clk),
      .rst_n              (rst_n),
      .req_dir_i          (req_dir),
      .req_slot_i         (req_slot),
      .fire_i             (req_fire),
      .expire_i           (expire),
      .end_i              (sym_done),
      .end_slot_i         (sym_done_slot),
      .bank_i             (bank_q),
      .release_i          (release_bank),
      .expired_i          (bank_expired),
      .unreached_i        (bank_unreached),
      .late_end_i         (head_reject && head.desc.end_of_slot),
      .late_end_slot_i    (head.desc.slot),
      .late_end_counts_i  (head_counts),
      .stream_o           (stream_q),
      .late_o             (late_q),
      .recent_valid_o     (recent_valid),
      .recent_bank_o      (recent_bank),
      .newest_valid_o     (newest_valid_q),
      .newest_slot_o      (newest_slot_q),
      .newest_valid_next_o(newest_valid_d),
      .newest_slot_next_o (newest_slot_d),
      .swap_o             (swap),
      .declare_o          (declare),
      .stale_o            (req_stale),
      .excess_o           (excess),
      .answer_bank_valid_o(rsp_bank_valid),
      .answer_bank_o      (rsp_bank)
  );

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------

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
      .group_done_t(group_done_t),
      .WEIGHTS_ONLY(WEIGHTS_ONLY)
  ) u_bank (
      .clk               (clk),
      .rst_n             (rst_n),
      .issue_i           (issue),
      .issue_bank_i      (task_req_o.task_info.bank),
      .dispatch_busy_i   (dispatch_busy),
      .dispatch_bank_i   (dispatch_bank),
      .group_done_i      (group_done_i),
      .alloc_i           (head_alloc),
      .alloc_bank_i      (free_bank),
      .close_i           (head_close),
      .close_bank_i      (open_bank_q),
      .end_i             (head_commit && head.desc.end_of_slot),
      .end_bank_i        (head_bank),
      .late_end_i        (head_reject && head.desc.end_of_slot),
      .desc_slot_i       (head.desc.slot),
      .desc_counts_i     (head_counts),
      .abandon_i         (abandon && !head_discard),
      .abandon_slot_i    (abandon_slot),
      .drop_i            (bank_drop),
      .expire_i          (expire),
      .stream_i          (stream_q),
      .late_i            (late_q),
      .inflight_i        (inflight),
      .recent_valid_i    (recent_valid),
      .recent_bank_i     (recent_bank),
      .newest_valid_i    (newest_valid_q),
      .newest_slot_i     (newest_slot_q),
      .writes_done_i     (WEIGHTS_ONLY && bank_release_i.valid),
      .writes_done_bank_i(bank_release_i.bank),
      .bank_o            (bank_q),
      .bank_ctrl_o       (bank_ctrl_o),
      .slot_ready_o      (slot_ready),
      .release_o         (release_bank),
      .expired_o         (bank_expired),
      .unreached_o       (bank_unreached),
      .passed_o          (bank_passed),
      .started_o         (bank_started)
  );

  // --------------------------------------------------------------------------
  // Abandoned slots
  // --------------------------------------------------------------------------

  // A late slot and a descriptor going to dispatch go first, and a passed
  // bank waits for them, so a withdrawn task never meets a new one. A
  // discarded descriptor names its slot, so that its estimates are drained.
  assign passed_go = !declare && !head_commit && !head_discard && (bank_passed != '0);
  assign passed_bank = !bank_passed[0];
  assign abandon = declare || head_discard || passed_go;
  assign abandon_slot = declare ? req_slot : (head_discard ? head.desc.slot :
      bank_q[passed_bank].slot);

  assign kill.valid = abandon;
  assign kill.renew = 1'b0;
  assign kill.expire = 1'b0;
  assign kill.slot = abandon_slot;
  assign kill.forget = 1'b0;
  assign kill.forget_slot = '0;

  // --------------------------------------------------------------------------
  // Open slot and last accepted slot
  // --------------------------------------------------------------------------

  always_comb begin
    open_valid_d = open_valid_q;
    open_slot_d  = open_slot_q;
    open_bank_d  = open_bank_q;
    open_last_d  = open_last_q;
    last_valid_d = last_valid_q;
    last_slot_d  = last_slot_q;

    // A record written in this cycle outside the window is dropped in the next.
    if (newest_valid_d && slot_outside(newest_slot_d, last_slot_q)) begin
      last_valid_d = 1'b0;
    end

    if (head_close) begin
      open_valid_d = 1'b0;
    end

    // No stream moves the window in the weights-only build, so the last
    // accepted slot is forgotten once its status record has been answered.
    if (WEIGHTS_ONLY && bank_release_i.valid && last_valid_q
        && (bank_q[bank_release_i.bank].slot == last_slot_q)) begin
      last_valid_d = 1'b0;
    end

    if (head_commit) begin
      open_valid_d = !head.desc.end_of_slot;
      open_slot_d  = head.desc.slot;
      open_bank_d  = head_bank;
      open_last_d  = head.desc.last_group;
      last_valid_d = 1'b1;
      last_slot_d  = head.desc.slot;
    end

    // An abandoned slot is closed with its bank
    if (abandon && open_valid_q && (open_slot_q == abandon_slot)) begin
      open_valid_d = 1'b0;
    end

    // An expiry forgets the last accepted slot even while it is open, because
    // the serial order means nothing across a pause. The start of a pause
    // closes the open slot, whose bank it drops. A later expiry leaves it
    // open, so a further descriptor of it is still accepted.
    if (expire && !head_commit) begin
      last_valid_d = 1'b0;
    end
    if (purge) begin
      open_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= 1'b0;
      open_slot_q  <= '0;
      open_bank_q  <= 1'b0;
      open_last_q  <= '0;
      last_valid_q <= 1'b0;
      last_slot_q  <= '0;
    end else begin
      open_valid_q <= open_valid_d;
      open_slot_q  <= open_slot_d;
      open_bank_q  <= open_bank_d;
      open_last_q  <= open_last_d;
      last_valid_q <= last_valid_d;
      last_slot_q  <= last_slot_d;
    end
  end


  // --------------------------------------------------------------------------
  // Error events
  // --------------------------------------------------------------------------

  ivm_err_evt_t [NUM_EVT-1:0] evt;

  always_comb begin
    evt                   = '0;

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

  // Reject reasons in the order of the acceptance checks
  ivm_take_e take_outcome;

  always_comb begin
    if (head_discard) begin
      take_outcome = TAKE_DISCARDED;
    end else if (head_fault) begin
      take_outcome = TAKE_FIELD;
    end else if (!head_order_ok) begin
      take_outcome = TAKE_SLOT_ORDER;
    end else if (!head_range_ok) begin
      take_outcome = TAKE_GROUP_ORDER;
    end else if (head_started) begin
      take_outcome = TAKE_STARTED;
    end else begin
      take_outcome = TAKE_ACCEPTED;
    end
  end

  // A pushed descriptor of a slot that neither stream has reached can be
  // accepted anew, so the ingest stops draining the estimates of that slot
  // that software sends after the push.
  logic push_fresh;

  always_comb begin
    push_fresh = !WEIGHTS_ONLY && desc_push_i.valid && desc_push_rsp_o.ready;
    for (int d = 0; d < NUM_DIR; d++) begin
      push_fresh &= !reached(stream_q[d].valid, stream_q[d].slot, desc_push_i.desc.slot);
    end
  end

  logic       [NUM_DIR-1:0] swap_q;
  logic                     late_job_q;
  logic                     desc_reject_q;
  abandon_t                 abandon_q;
  desc_take_t               take_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      swap_q        <= '0;
      late_job_q    <= 1'b0;
      desc_reject_q <= 1'b0;
      abandon_q     <= '0;
      take_q        <= '0;
    end else begin
      for (int d = 0; d < NUM_DIR; d++) begin
        swap_q[d] <= swap && (req_dir == ivm_dir_e'(d));
      end
      late_job_q       <= declare;
      desc_reject_q    <= head_reject;
      abandon_q.valid  <= abandon;
      abandon_q.renew  <= !WEIGHTS_ONLY && head_alloc;
      abandon_q.expire <= expire;
      abandon_q.slot   <= abandon ? abandon_slot : head.desc.slot;
      abandon_q.forget <= push_fresh;
      if (push_fresh) begin
        abandon_q.forget_slot <= desc_push_i.desc.slot;
      end
      take_q.valid   <= head_take;
      take_q.outcome <= take_outcome;
      take_q.seq     <= head_seq;
    end
  end

  assign abandon_o   = abandon_q;
  assign desc_take_o = take_q;

  logic [NUM_DIR-1:0][CAL_COUNT_W-1:0] stream_cal_count;

  always_comb begin
    status_o             = '0;
    status_o.err         = err;
    status_o.late_job    = late_job_q;
    status_o.desc_reject = desc_reject_q;
    status_o.slot_ready  = slot_ready;
    status_o.dl_swap     = swap_q[DIR_DL];
    status_o.ul_swap     = swap_q[DIR_UL];
    status_o.queue_level = desc_push_rsp_o.level;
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
    status_o.cal_take      = cal_take_q;
    status_o.cal_count     = cal_q.count;
    for (int d = 0; d < NUM_DIR; d++) begin
      stream_cal_count[d] = stream_q[d].bank_valid ? bank_cal_q[stream_q[d].bank].count : '0;
    end
    status_o.dl_cal_count = stream_cal_count[DIR_DL];
    status_o.ul_cal_count = stream_cal_count[DIR_UL];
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
                       (bank_q[b].state == BANK_COMPLETE)
                       || ((inflight[d][b] == '0)
                           && !(stream_q[d].bank_valid && (stream_q[d].bank == 1'(b)))));
    end
  end

  // A response names a complete bank
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(sym_rsp_o.valid && sym_rsp_o.bank_valid)
                   || (bank_q[sym_rsp_o.bank].state == BANK_COMPLETE));

  // A passed bank is abandoned while it is still being written
  assert property (@(posedge clk) disable iff (!rst_n)
                   !passed_go || (bank_q[passed_bank].state == BANK_WRITING));

  // The last accepted slot is forgotten as it leaves the window
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(newest_valid_d && last_valid_d && slot_outside(
      newest_slot_d, last_slot_d
  )) || head_commit);

  // An expiry forgets the last accepted slot, unless a descriptor is accepted
  // in its cycle, and no descriptor is taken at the start of a pause
  assert property (@(posedge clk) disable iff (!rst_n) !(expire && last_valid_d) || head_commit);

  assert property (@(posedge clk) disable iff (!rst_n) !purge || !head_take);

  // The start of a pause leaves no open slot, and the descriptors queued at
  // it are discarded before any other is taken. A discard leaves a dropped
  // bank of its slot to be abandoned in its own turn.
  assert property (@(posedge clk) disable iff (!rst_n) !purge || !open_valid_d);

  assert property (@(posedge clk) disable iff (!rst_n) stale_q <= desc_push_rsp_o.level);

  assert property (@(posedge clk) disable iff (!rst_n)
                   !(head_stale && head.valid) || !(head_commit || head_reject));

  // A discarded descriptor names its slot in an abandon
  assert property (@(posedge clk) disable iff (!rst_n)
                   !head_discard || (abandon && (abandon_slot == head.desc.slot)));

  // No stream swaps to a dropped bank
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(swap && ((u_stream.complete_hit & u_bank.drop_q) != '0)));

  // An abandon and a renew never come together, and a renew names the slot
  // given a bank
  assert property (@(posedge clk) disable iff (!rst_n) !(abandon && head_alloc));

  assert property (@(posedge clk) disable iff (!rst_n) !abandon_o.renew || !abandon_o.valid);

  assert property (@(posedge clk) disable iff (!rst_n)
                   !abandon_o.renew
                   || ((bank_q[0].state == BANK_WRITING) && (bank_q[0].slot == abandon_o.slot))
                   || ((bank_q[1].state == BANK_WRITING) && (bank_q[1].slot == abandon_o.slot)));

  assert property (@(posedge clk) disable iff (!rst_n)
                   !(open_valid_q && last_valid_q) || (open_slot_q == last_slot_q));

  // The open slot is being written into its bank, and so is the slot of a
  // task waiting for dispatch
  assert property (@(posedge clk) disable iff (!rst_n)
                   !open_valid_q || ((bank_q[open_bank_q].state == BANK_WRITING)
                                     && (bank_q[open_bank_q].slot == open_slot_q)
                                     && !bank_q[open_bank_q].closed));

  assert property (@(posedge clk) disable iff (!rst_n)
                   !task_req_o.valid
                   || ((bank_q[task_req_o.task_info.bank].state == BANK_WRITING)
                       && (bank_q[task_req_o.task_info.bank].slot == task_req_o.task_info.slot)));

  // Every pushed descriptor gets exactly one take response
  logic [DESC_SEQ_W-1:0] pushed_q;
  logic [DESC_SEQ_W-1:0] answered_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q   <= '0;
      answered_q <= '0;
    end else begin
      pushed_q   <= pushed_q + DESC_SEQ_W'(desc_push_i.valid && desc_push_rsp_o.ready);
      answered_q <= answered_q + DESC_SEQ_W'(desc_take_o.valid);
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   DESC_SEQ_W'(pushed_q - answered_q)
                   == DESC_SEQ_W'(desc_push_rsp_o.level) + DESC_SEQ_W'(desc_take_o.valid));

  // Exactly the committed descriptors are reported accepted
  assert property (@(posedge clk) disable iff (!rst_n)
                   !head_take || ((take_outcome == TAKE_ACCEPTED) == head_commit));

  // Tasks go only into the writing bank of their slot
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(task_req_o.valid && task_rsp_i.ready)
                   || ((bank_q[task_req_o.task_info.bank].state == BANK_WRITING)
                       && (bank_q[task_req_o.task_info.bank].slot == task_req_o.task_info.slot)));

  // No task of a slot in the cycle in which that slot is abandoned
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(abandon_o.valid && task_req_o.valid
                     && (task_req_o.task_info.slot == abandon_o.slot)));

  // Each descriptor taken from the head gets exactly one outcome
  assert property (@(posedge clk) disable iff (!rst_n)
                   (head_take == (head_commit || head_reject || head_discard))
                   && ($countones(
      {head_commit, head_reject, head_discard}
  ) <= 1) && (!head_take || head.valid));

  // A late slot raises its error
  assert property (@(posedge clk) disable iff (!rst_n)
                   !declare || (evt[EVT_LATE].valid && err_room));

  // Calibration binding
  logic                   task_issue;
  logic                   task_take;
  logic                   task_bank;
  logic [   NUM_BANK-1:0] bank_used_q;
  logic [CAL_COUNT_W-1:0] cal_count_prev_q;
  logic                   cal_owed_q;

  assign task_issue = task_req_o.valid && task_rsp_i.ready;
  assign task_take  = task_req_o.valid && task_req_o.task_info.cal.take;
  assign task_bank  = task_req_o.task_info.bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_used_q      <= '0;
      cal_count_prev_q <= '0;
      cal_owed_q       <= 1'b0;
    end else begin
      cal_count_prev_q <= cal_q.count;
      if (cal_take) begin
        cal_owed_q <= 1'b1;
      end else if (task_issue && task_take) begin
        cal_owed_q <= 1'b0;
      end
      for (int b = 0; b < NUM_BANK; b++) begin
        if (head_alloc && (free_bank == 1'(b))) begin
          bank_used_q[b] <= 1'b0;
        end else if (task_issue && (task_bank == 1'(b))) begin
          bank_used_q[b] <= 1'b1;
        end
      end
    end
  end

  // Every task carries the binding that its bank was assigned with
  cal_bank_binding :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !task_req_o.valid
                   || ((task_req_o.task_info.cal.row == bank_cal_q[task_bank].row)
                       && (task_req_o.task_info.cal.enable == bank_cal_q[task_bank].enable)
                       && (task_req_o.task_info.cal.count == bank_cal_q[task_bank].count)));

  // A take needs a commit not yet taken and a bank being assigned
  cal_take_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !cal_take || (cal_ctrl_i.commit && head_alloc && load.valid));

  // The count steps by one with every take and holds otherwise
  cal_take_count :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cal_q.count == CAL_COUNT_W'(cal_count_prev_q + CAL_COUNT_W'(cal_take_q)));

  // Only the first task into a newly assigned bank carries the take, so a
  // bank passes at most one take to the engine
  cal_take_first :
  assert property (@(posedge clk) disable iff (!rst_n) !task_take || !bank_used_q[task_bank]);

  // A take not yet handed to the ingest waits on the task in dispatch or in
  // the carry, and it is handed over once
  cal_take_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cal_owed_q == (task_take || u_dispatch.take_carry_q));

  // A take withdrawn with its task rides on the next load, which assigns a
  // bank because the abandon closed the open slot of that task
  cal_take_carry :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(u_dispatch.take_carry_q && load.valid) || head_alloc);

  assert property (@(posedge clk) disable iff (!rst_n) !u_dispatch.take_carry_q || !open_valid_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   !(task_req_o.valid && open_valid_q)
                   || ((task_req_o.task_info.slot == open_slot_q)
                       && (task_req_o.task_info.bank == open_bank_q)));

  // Weights-only build
  if (WEIGHTS_ONLY) begin : g_weights_assert
    assert property (@(posedge clk) disable iff (!rst_n) !sym_req_i.valid && !sym_end_i.valid);

    assert property (@(posedge clk) disable iff (!rst_n) !declare && !swap && !req_q.valid);

    // No stream ever begins a slot, so no slot record is kept
    assert property (@(posedge clk) disable iff (!rst_n)
                     !newest_valid_q && !recent_valid && (inflight == '0)
                     && !stream_q[DIR_DL].valid && !stream_q[DIR_UL].valid
                     && !late_q[0].valid && !late_q[1].valid);

    // Only a complete bank is released, never one still being written
    assert property (@(posedge clk) disable iff (!rst_n)
                     !bank_release_i.valid
                     || (bank_q[bank_release_i.bank].state == BANK_COMPLETE));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
