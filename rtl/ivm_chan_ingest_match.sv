// ============================================================================
// ivm_chan_ingest_match.sv
// Channel group checks against the expected tasks
// ============================================================================

module ivm_chan_ingest_match
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG        = CFG_FULL,
    parameter type      abandon_t  = ivm_pkg::ivm_abandon_t,
    parameter int       TASK_DEPTH = 4
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           beat_valid_i,
    input  logic         [CHAN_USER_W-1:0] beat_user_i,
    input  logic                           beat_last_i,
    output logic                           beat_pop_o,
    input  logic                           task_push_i,
    input  logic         [     SLOT_W-1:0] task_push_slot_i,
    input  logic                           task_push_order_start_i,
    input  logic                           head_valid_i,
    input  ivm_task_t                      head_i,
    output logic                           head_pop_o,
    input  abandon_t                       abandon_i,
    input  logic                           buffer_free_i,
    input  logic                           group_ready_i,
    output logic                           write_valid_o,
    output logic                           write_first_o,
    output logic         [ CHAN_ROW_W-1:0] write_row_o,
    output logic         [            1:0] write_beat_o,
    output logic signed  [  ROW_EXP_W-1:0] write_row_exp_o,
    output logic                           commit_o,
    output logic                           push_valid_o,
    output ivm_task_t                      push_task_o,
    output logic                           push_muted_o,
    output ivm_err_evt_t                   err_o
);

  // --------------------------------------------------------------------------
  // Sizes and types
  // --------------------------------------------------------------------------

  localparam int BEATS_PER_ROW = CFG.NUM_ANT / CHAN_ANT_BEAT;
  localparam int ROW_MASK_W = MAX_NULL + MAX_LAYER;
  localparam int NUM_ABANDON = 4;
  localparam int SLOT_AGE_LIMIT = 64;

  typedef logic [ROW_MASK_W-1:0] row_mask_t;
  typedef logic [CHAN_ROW_W-1:0] row_t;
  typedef logic [SLOT_W-1:0] slot_t;

  typedef struct packed {
    logic [4:0]                  reserved;
    logic                        group_start;
    logic signed [ROW_EXP_W-1:0] row_exp;
    logic [3:0]                  row;
    logic                        neighbor;
    logic [GROUP_W-1:0]          group;
    logic [SLOT_W-1:0]           slot;
  } chan_user_t;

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

  chan_user_t user;
  assign user = chan_user_t'(beat_user_i);

  // --------------------------------------------------------------------------
  // Newest slot
  // --------------------------------------------------------------------------

  logic  newest_valid_q;
  slot_t newest_slot_q;
  logic  newest_valid;
  slot_t newest_slot;
  logic  start_taken;
  logic  abandon_newest;

  logic  task_push_newer;

  assign start_taken     = beat_pop_o && user.group_start;

  // The sequencer compared an order start with no earlier slot, so it can lie
  // any distance from the newest slot and is taken as the newest
  assign task_push_newer = task_push_order_start_i || slot_later(task_push_slot_i, newest_slot_q);

  // An abandon outside the 64 slots up to the newest one follows a pause or a
  // jump back of a stream, so it restarts the order as an order start does
  // An expiry of the slot records clears the newest slot, as a reset does
  always_comb begin
    slot_t behind;
    newest_valid = newest_valid_q && !abandon_i.expire;
    newest_slot  = newest_slot_q;
    if (task_push_i && (!newest_valid || task_push_newer)) begin
      newest_valid = 1'b1;
      newest_slot  = task_push_slot_i;
    end
    if (start_taken && (!newest_valid || slot_later(user.slot, newest_slot))) begin
      newest_valid = 1'b1;
      newest_slot  = user.slot;
    end
    behind         = newest_slot - abandon_i.slot;
    abandon_newest = abandon_i.valid && (!newest_valid || (32'(behind) >= SLOT_AGE_LIMIT));
    if (abandon_newest) begin
      newest_valid = 1'b1;
      newest_slot  = abandon_i.slot;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      newest_valid_q <= 1'b0;
      newest_slot_q  <= '0;
    end else begin
      newest_valid_q <= newest_valid;
      newest_slot_q  <= newest_slot;
    end
  end

  // --------------------------------------------------------------------------
  // Abandoned slots
  // --------------------------------------------------------------------------

  // Entries 64 or more slots behind the newest slot are dropped, so a slot
  // number that comes round again after the wrap is never taken for an
  // abandoned one
  logic  [NUM_ABANDON-1:0] abandon_valid_q;
  slot_t [NUM_ABANDON-1:0] abandon_slot_q;
  logic  [NUM_ABANDON-1:0] abandon_live;
  logic  [NUM_ABANDON-1:0] abandon_match;
  logic  [NUM_ABANDON-1:0] renew_match;
  logic  [NUM_ABANDON-1:0] forget_match;
  logic  [NUM_ABANDON-1:0] abandon_named;
  logic  [NUM_ABANDON-1:0] abandon_freed;
  logic  [NUM_ABANDON-1:0] abandon_kept;
  logic  [NUM_ABANDON-1:0] abandon_moves;
  logic                    push_killed;

  assign push_killed = abandon_i.valid && (abandon_i.slot == task_push_slot_i);

  // The sequencer renews a slot in the cycle after it gives the slot a bank,
  // which is no later than the first task of the slot, so a remembered slot
  // is forgotten before its groups are matched. It also names a slot that it
  // can accept anew in the cycle after a descriptor of it is pushed, which is
  // before software sends the estimates of that descriptor. An abandon of the
  // slot in the same cycle keeps it remembered.
  always_comb begin
    for (int entry = 0; entry < NUM_ABANDON; entry++) begin
      slot_t age;
      age = newest_slot_q - abandon_slot_q[entry];
      abandon_live[entry] = abandon_valid_q[entry] && (32'(age) < SLOT_AGE_LIMIT);
      abandon_match[entry] = abandon_i.valid && (abandon_slot_q[entry] == abandon_i.slot);
      renew_match[entry] = abandon_i.renew && (abandon_slot_q[entry] == abandon_i.slot);
      forget_match[entry] = abandon_i.forget && (abandon_slot_q[entry] == abandon_i.forget_slot);
      abandon_named[entry] = abandon_live[entry] && abandon_match[entry];
      abandon_freed[entry] = abandon_live[entry] && (renew_match[entry] || forget_match[entry]);
      abandon_kept[entry]  = abandon_live[entry] && !abandon_named[entry] && !abandon_freed[entry]
          && !abandon_i.expire;
    end
  end

  // Entries up to the one named again move back one place
  always_comb begin
    logic named_ahead;
    named_ahead = 1'b0;
    for (int entry = 0; entry < NUM_ABANDON; entry++) begin
      abandon_moves[entry] = !named_ahead;
      named_ahead          = named_ahead || abandon_named[entry];
    end
  end

  // Newest abandon in entry 0, the oldest falls out of the last entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abandon_valid_q <= '0;
      abandon_slot_q  <= '0;
    end else if (abandon_i.valid) begin
      abandon_valid_q[0] <= 1'b1;
      abandon_slot_q[0]  <= abandon_i.slot;
      for (int entry = 1; entry < NUM_ABANDON; entry++) begin
        if (abandon_moves[entry]) begin
          abandon_valid_q[entry] <= abandon_kept[entry-1];
          abandon_slot_q[entry]  <= abandon_slot_q[entry-1];
        end else begin
          abandon_valid_q[entry] <= abandon_kept[entry];
        end
      end
    end else begin
      abandon_valid_q <= abandon_kept;
    end
  end

  function automatic logic slot_remembered(slot_t slot, logic [NUM_ABANDON-1:0] live,
                                           slot_t [NUM_ABANDON-1:0] slots);
    logic hit;
    hit = 1'b0;
    for (int entry = 0; entry < NUM_ABANDON; entry++) begin
      hit = hit || (live[entry] && (slot == slots[entry]));
    end
    return hit;
  endfunction

  // --------------------------------------------------------------------------
  // Task marks
  // --------------------------------------------------------------------------

  // An abandon marks every queued task of its slot, so a later task of the
  // same slot stays live. Entry 0 shadows the head of the task queue.
  logic  [TASK_DEPTH-1:0] queued_q;
  slot_t [TASK_DEPTH-1:0] queued_slot_q;
  logic  [TASK_DEPTH-1:0] dead_q;
  logic  [TASK_DEPTH-1:0] task_named;
  logic  [TASK_DEPTH-1:0] queued_next;
  slot_t [TASK_DEPTH-1:0] queued_slot_next;
  logic  [TASK_DEPTH-1:0] dead_next;
  logic  [TASK_DEPTH-1:0] queue_place;

  always_comb begin
    for (int entry = 0; entry < TASK_DEPTH; entry++) begin
      task_named[entry] = abandon_i.valid && (queued_slot_q[entry] == abandon_i.slot);
    end
    dead_next        = queued_q & (dead_q | task_named);
    queued_next      = queued_q;
    queued_slot_next = queued_slot_q;

    if (head_pop_o) begin
      queued_next      = queued_q >> 1;
      queued_slot_next = queued_slot_q >> SLOT_W;
      dead_next        = dead_next >> 1;
    end

    queue_place = ~queued_next & {queued_next[TASK_DEPTH-2:0], 1'b1};
    for (int entry = 0; entry < TASK_DEPTH; entry++) begin
      if (task_push_i && queue_place[entry]) begin
        queued_next[entry]      = 1'b1;
        queued_slot_next[entry] = task_push_slot_i;
        dead_next[entry]        = push_killed;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q      <= '0;
      queued_slot_q <= '0;
      dead_q        <= '0;
    end else begin
      queued_q      <= queued_next;
      queued_slot_q <= queued_slot_next;
      dead_q        <= dead_next;
    end
  end

  logic head_named;
  logic head_dead;
  logic head_live;
  logic arrival_named;
  logic arrival_remembered;
  logic arrival_freed;
  logic arrival_dead;

  assign head_named = abandon_i.valid && (head_i.slot == abandon_i.slot);
  assign head_dead = head_valid_i && (dead_q[0] || head_named);
  assign head_live = head_valid_i && !head_dead;

  // A renew or forget in this cycle frees its slot for a group starting now
  assign arrival_named = abandon_i.valid && (user.slot == abandon_i.slot);
  assign arrival_remembered = slot_remembered(user.slot, abandon_live, abandon_slot_q);
  assign arrival_freed      = (abandon_i.renew && (abandon_i.slot == user.slot))
      || (abandon_i.forget && (abandon_i.forget_slot == user.slot));
  assign arrival_dead = arrival_named || (arrival_remembered && !arrival_freed);

  // --------------------------------------------------------------------------
  // Carried marks
  // --------------------------------------------------------------------------

  // An order start or a calibration take dropped with an abandoned task moves
  // to the next task taken from the head, so the groups leaving still mark
  // where the order restarts and the engine still copies the table.
  logic      order_carry_q;
  logic      take_carry_q;
  logic      recv_dead;
  ivm_task_t head_task;

  always_comb begin
    head_task             = head_i;
    head_task.order_start = head_i.order_start || order_carry_q;
    head_task.cal.take    = head_i.cal.take || take_carry_q;
  end

  // --------------------------------------------------------------------------
  // Row checks
  // --------------------------------------------------------------------------

  rx_state_e                state_q;
  ivm_task_t                current_q;
  row_mask_t                remaining_q;
  logic       [        1:0] beat_count_q;
  chan_user_t               row_user_q;

  logic                     at_start;
  slot_t                    check_slot;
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

  assign at_start     = (state_q == ST_IDLE);
  assign check_slot   = at_start ? head_i.slot : current_q.slot;
  assign check_group  = at_start ? head_i.group : current_q.group;
  assign check_rows   = at_start ? task_rows(head_i.null_mask, head_i.own_mask) : remaining_q;
  assign check_beat   = at_start ? 2'd0 : beat_count_q;

  assign expected_row = lowest_row(check_rows);
  assign beat_row     = user.neighbor ? row_t'(user.row[2:0]) : row_t'(MAX_NULL) + row_t'(user.row);
  assign rest_rows    = check_rows & ~(row_mask_t'(1) << expected_row);
  assign first_of_row = (check_beat == 2'd0);
  assign last_of_row  = (32'(check_beat) == BEATS_PER_ROW - 1);
  assign final_beat   = last_of_row && (rest_rows == '0);

  assign ids_ok       = (user.slot == check_slot) && (user.group == check_group);

  always_comb begin
    if (first_of_row) begin
      row_ok = (check_rows != '0) && !(user.neighbor && user.row[3]) && (beat_row == expected_row);
    end else begin
      row_ok = (row_key(user) == row_key(row_user_q));
    end
  end

  assign beat_ok = ids_ok && row_ok && (!beat_last_i || final_beat);

  // --------------------------------------------------------------------------
  // Arrival against the expected group
  // --------------------------------------------------------------------------

  logic same_slot;
  logic slot_ahead;
  logic arrival_equal;
  logic arrival_later;
  logic commit_ready;

  assign same_slot     = (user.slot == head_i.slot);
  assign slot_ahead    = slot_later(user.slot, head_i.slot);
  assign arrival_equal = same_slot && (user.group == head_i.group);
  assign arrival_later = slot_ahead || (same_slot && (user.group > head_i.group));
  assign commit_ready  = !beat_last_i || group_ready_i;

  // --------------------------------------------------------------------------
  // Receive control
  // --------------------------------------------------------------------------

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
    state_next  = state_q;
    take_beat   = 1'b0;
    take_task   = 1'b0;
    write_beat  = 1'b0;
    write_first = 1'b0;
    commit      = 1'b0;
    mute        = 1'b0;
    mute_task   = current_q;
    mute_code   = ERR_GROUP_MALFORMED;
    drain_error = 1'b0;

    unique case (state_q)
      ST_IDLE: begin
        mute_task = head_task;
        if (beat_valid_i && !user.group_start) begin
          take_beat = 1'b1;
        end else if (beat_valid_i && arrival_dead) begin
          take_beat  = 1'b1;
          state_next = beat_last_i ? ST_IDLE : ST_DRAIN;
        end else if (beat_valid_i && head_live && arrival_equal) begin
          // Matched group, checked from its first beat on
          if (buffer_free_i && (beat_ok ? commit_ready : group_ready_i)) begin
            take_beat = 1'b1;
            take_task = 1'b1;
            if (beat_ok) begin
              write_beat  = 1'b1;
              write_first = 1'b1;
              commit      = beat_last_i;
              state_next  = beat_last_i ? ST_IDLE : ST_RECV;
            end else begin
              mute       = 1'b1;
              state_next = beat_last_i ? ST_IDLE : ST_DRAIN;
            end
          end
        end else if (beat_valid_i && head_live && arrival_later) begin
          // Expected group overtaken, written as muted
          if (group_ready_i) begin
            take_task = 1'b1;
            mute      = 1'b1;
            mute_code = ERR_GROUP_ORDER;
          end
        end else if (beat_valid_i && head_live) begin
          take_beat   = 1'b1;
          drain_error = 1'b1;
          state_next  = beat_last_i ? ST_IDLE : ST_DRAIN;
        end
      end

      ST_RECV: begin
        if (recv_dead) begin
          state_next = ST_DRAIN;
        end else if (beat_valid_i && user.group_start) begin
          // Missing tlast, the start beat stays queued and opens the next group
          if (group_ready_i) begin
            mute       = 1'b1;
            state_next = ST_IDLE;
          end
        end else if (beat_valid_i && beat_ok) begin
          if (commit_ready) begin
            take_beat  = 1'b1;
            write_beat = 1'b1;
            commit     = beat_last_i;
            state_next = beat_last_i ? ST_IDLE : ST_RECV;
          end
        end else if (beat_valid_i) begin
          if (group_ready_i) begin
            take_beat  = 1'b1;
            mute       = 1'b1;
            state_next = beat_last_i ? ST_IDLE : ST_DRAIN;
          end
        end
      end

      ST_DRAIN: begin
        if (beat_valid_i && user.group_start) begin
          state_next = ST_IDLE;
        end else if (beat_valid_i) begin
          take_beat  = 1'b1;
          state_next = beat_last_i ? ST_IDLE : ST_DRAIN;
        end
      end

      default: begin
        state_next = ST_IDLE;
      end
    endcase
  end

  assign beat_pop_o = take_beat;
  assign head_pop_o = take_task || head_dead;

  assign recv_dead  = (state_q == ST_RECV) && abandon_i.valid && (abandon_i.slot == current_q.slot);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_carry_q <= 1'b0;
      take_carry_q  <= 1'b0;
    end else if (take_task) begin
      order_carry_q <= 1'b0;
      take_carry_q  <= 1'b0;
    end else begin
      order_carry_q <= order_carry_q || (head_dead && head_i.order_start)
          || (recv_dead && current_q.order_start);
      take_carry_q <= take_carry_q || (head_dead && head_i.cal.take)
          || (recv_dead && current_q.cal.take);
    end
  end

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
      current_q <= head_task;
    end
    if (write_beat && first_of_row) begin
      row_user_q <= user;
    end
  end

  // --------------------------------------------------------------------------
  // Buffer writes, group push and error event
  // --------------------------------------------------------------------------

  assign write_valid_o   = write_beat;
  assign write_first_o   = write_first;
  assign write_row_o     = expected_row;
  assign write_beat_o    = check_beat;
  assign write_row_exp_o = user.row_exp;
  assign commit_o        = commit;

  assign push_valid_o    = commit || mute;
  assign push_muted_o    = mute;

  assign push_task_o     = mute ? mute_task : (at_start ? head_task : current_q);

  always_comb begin
    err_o = '0;
    if (mute) begin
      err_o.valid = 1'b1;
      err_o.code  = mute_code;
      err_o.slot  = mute_task.slot;
      err_o.group = mute_task.group;
    end else if (drain_error) begin
      err_o.valid = 1'b1;
      err_o.code  = ERR_GROUP_ORDER;
      err_o.slot  = user.slot;
      err_o.group = user.group;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) head_pop_o |-> head_valid_i);

  assert property (@(posedge clk) disable iff (!rst_n) beat_pop_o |-> beat_valid_i);

  assert property (@(posedge clk) disable iff (!rst_n) push_valid_o |-> group_ready_i);

  assert property (@(posedge clk) disable iff (!rst_n) write_valid_o |-> buffer_free_i);

  assert property (@(posedge clk) disable iff (!rst_n) $onehot0({commit, err_o.valid}));

  // No entry held twice, none without a newest slot
  for (genvar entry = 0; entry < NUM_ABANDON; entry++) begin : g_abandon_assert
    for (genvar other = entry + 1; other < NUM_ABANDON; other++) begin : g_pair
      assert property (@(posedge clk) disable iff (!rst_n)
                       abandon_live[entry] && abandon_live[other]
                       |-> (abandon_slot_q[entry] != abandon_slot_q[other]));
    end

    assert property (@(posedge clk) disable iff (!rst_n) abandon_valid_q[entry] |-> newest_valid_q);
  end

  // A group of an abandoned slot is never completed or muted
  logic push_named;
  logic push_remembered;

  assign push_named      = abandon_i.valid && (push_task_o.slot == abandon_i.slot);
  assign push_remembered = slot_remembered(push_task_o.slot, abandon_live, abandon_slot_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   push_valid_o |-> !push_named && !push_remembered);

  // The marks follow the task queue, entry 0 at its head
  assert property (@(posedge clk) disable iff (!rst_n) ((queued_q + 1'b1) & queued_q) == '0);

  assert property (@(posedge clk) disable iff (!rst_n) head_valid_i == queued_q[0]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   head_valid_i |-> (head_i.slot == queued_slot_q[0]));

  assert property (@(posedge clk) disable iff (!rst_n) (dead_q & ~queued_q) == '0);

  // Marks are set only by an abandon, and a marked head leaves at once
  int dead_count;

  assign dead_count = $countones(dead_q);

  assert property (@(posedge clk) disable iff (!rst_n) !abandon_i.valid |=> (dead_count <= $past(
      dead_count
  )));

  assert property (@(posedge clk) disable iff (!rst_n)
                   head_valid_i && dead_q[0] |-> head_pop_o && !take_task);

  // Every task held at an abandon of its slot is marked
  function automatic logic unmarked_task(slot_t slot, logic [TASK_DEPTH-1:0] queued,
                                         slot_t [TASK_DEPTH-1:0] slots,
                                         logic [TASK_DEPTH-1:0] dead);
    logic hit;
    hit = 1'b0;
    for (int entry = 0; entry < TASK_DEPTH; entry++) begin
      hit = hit || (queued[entry] && !dead[entry] && (slots[entry] == slot));
    end
    return hit;
  endfunction

  assert property (@(posedge clk) disable iff (!rst_n) abandon_i.valid |=> !unmarked_task(
      $past(abandon_i.slot), queued_q, queued_slot_q, dead_q
  ));

  // A live queued task never names a remembered slot, so its groups match
  for (genvar entry = 0; entry < TASK_DEPTH; entry++) begin : g_mark_assert
    assert property (@(posedge clk) disable iff (!rst_n)
                     queued_q[entry] && !dead_q[entry] |-> !slot_remembered(
        queued_slot_q[entry], abandon_live, abandon_slot_q
    ));
  end

  // A renewed slot is no longer remembered
  assert property (@(posedge clk) disable iff (!rst_n) abandon_i.renew |=> !slot_remembered(
      $past(abandon_i.slot), abandon_live, abandon_slot_q
  ));

  // Nor is a forgotten one, unless an abandon named it in the same cycle
  assert property (@(posedge clk) disable iff (!rst_n)
                   abandon_i.forget && !(abandon_i.valid
                                         && (abandon_i.slot == abandon_i.forget_slot))
                   |=> !slot_remembered(
      $past(abandon_i.forget_slot), abandon_live, abandon_slot_q
  ));

  // An expiry leaves only a slot abandoned in its cycle
  assert property (@(posedge clk) disable iff (!rst_n)
                   abandon_i.expire |=> (abandon_valid_q[NUM_ABANDON-1:1] == '0));

  // An abandon and a renew never come together
  assert property (@(posedge clk) disable iff (!rst_n) !(abandon_i.valid && abandon_i.renew));

  // A take carried past an abandoned task leaves with the next task taken
  assert property (@(posedge clk) disable iff (!rst_n) take_task |-> push_task_o.cal.take
                   || write_first || !take_carry_q);

  assert property (@(posedge clk) disable iff (!rst_n)
                   take_task && write_first |=> current_q.cal.take || !$past(
      take_carry_q
  ));

  // Stalls and rare paths
  cover property (@(posedge clk) disable iff (!rst_n)
                  at_start && beat_valid_i && head_live && arrival_equal && !buffer_free_i);

  cover property (@(posedge clk) disable iff (!rst_n) beat_valid_i && !group_ready_i);

  cover property (@(posedge clk) disable iff (!rst_n)
                  (state_q == ST_RECV) && abandon_i.valid && (abandon_i.slot == current_q.slot));

  cover property (@(posedge clk) disable iff (!rst_n)
                  (state_q == ST_DRAIN) && beat_valid_i && user.group_start);

  cover property (@(posedge clk) disable iff (!rst_n) head_dead);

  cover property (@(posedge clk) disable iff (!rst_n) &abandon_valid_q);

  cover property (@(posedge clk) disable iff (!rst_n) abandon_valid_q != abandon_live);

  // Slots renewed, forgotten on a push, and forgotten at an expiry
  cover property (@(posedge clk) disable iff (!rst_n) abandon_freed != '0);

  cover property (@(posedge clk) disable iff (!rst_n) (abandon_live & forget_match) != '0);

  cover property (@(posedge clk) disable iff (!rst_n)
                  at_start && beat_valid_i && user.group_start && arrival_remembered
                  && arrival_freed);

  cover property (@(posedge clk) disable iff (!rst_n) abandon_i.expire && (abandon_live != '0));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
