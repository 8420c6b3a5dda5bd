// ============================================================================
// ivm_job_seq_env.sv
// Formal environment of the job sequencer
// ============================================================================

module ivm_job_seq_env
  import ivm_pkg::*;
#(
    parameter bit WEIGHTS_ONLY = 1'b0
) (
    input logic              clk,
    input logic              rst_n,
    input ivm_ctrl_t         ctrl_i,
    input ivm_cal_ctrl_t     cal_ctrl_i,
    input ivm_desc_push_t    desc_push_i,
    input ivm_task_rsp_t     task_rsp_i,
    input ivm_group_done_t   group_done_i,
    input ivm_sym_req_t      sym_req_i,
    input ivm_sym_end_t      sym_end_i,
    input ivm_bank_release_t bank_release_i
);

  localparam int NUM_BANK = 2;
  localparam int NUM_DIR = 2;
  localparam int OPEN_W = 3;
  localparam int INFLIGHT_W = 3;

  ivm_desc_push_rsp_t       desc_push_rsp;
  ivm_desc_take_t           desc_take;
  ivm_task_req_t            task_req;
  ivm_abandon_t             abandon;
  ivm_bank_ctrl_t     [1:0] bank_ctrl;
  ivm_sym_rsp_t             sym_rsp;
  ivm_seq_status_t          status;
  ivm_sym_req_t             sym_req;
  ivm_sym_end_t             sym_end;
  ivm_bank_release_t        bank_release;

  // The weights-only top ties the symbol ports off, and the inline top the release
  assign sym_req      = WEIGHTS_ONLY ? '0 : sym_req_i;
  assign sym_end      = WEIGHTS_ONLY ? '0 : sym_end_i;
  assign bank_release = WEIGHTS_ONLY ? bank_release_i : '0;

  ivm_job_seq #(
      .CFG         (CFG_LAYOUT),
      .WEIGHTS_ONLY(WEIGHTS_ONLY)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_i         (ctrl_i),
      .cal_ctrl_i     (cal_ctrl_i),
      .desc_push_i    (desc_push_i),
      .desc_push_rsp_o(desc_push_rsp),
      .desc_take_o    (desc_take),
      .task_req_o     (task_req),
      .task_rsp_i     (task_rsp_i),
      .abandon_o      (abandon),
      .bank_ctrl_o    (bank_ctrl),
      .group_done_i   (group_done_i),
      .sym_req_i      (sym_req),
      .sym_rsp_o      (sym_rsp),
      .sym_end_i      (sym_end),
      .bank_release_i (bank_release),
      .status_o       (status)
  );

  // --------------------------------------------------------------------------
  // Environment state
  // --------------------------------------------------------------------------

  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // Streams of requests taken and not yet answered, oldest first
  logic     [1:0] asked_count_q;
  ivm_dir_e [1:0] asked_dir_q;
  logic           take;

  assign take = sym_req.valid && sym_rsp.ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asked_count_q <= '0;
      asked_dir_q   <= '{DIR_DL, DIR_DL};
    end else begin
      if (sym_rsp.valid) begin
        asked_dir_q[0] <= asked_dir_q[1];
      end
      if (take && (asked_count_q == 2'(sym_rsp.valid))) begin
        asked_dir_q[0] <= sym_req.dir;
      end else if (take) begin
        asked_dir_q[1] <= sym_req.dir;
      end
      asked_count_q <= asked_count_q + 2'(take) - 2'(sym_rsp.valid);
    end
  end

  // Symbols answered and not yet ended, per stream
  logic [NUM_DIR-1:0][OPEN_W-1:0] open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else begin
      for (int d = 0; d < NUM_DIR; d++) begin
        open_q[d] <= open_q[d]
            + OPEN_W'(sym_rsp.valid && (asked_dir_q[0] == ivm_dir_e'(d)))
            - OPEN_W'(sym_end.valid && (sym_end.dir == ivm_dir_e'(d)));
      end
    end
  end

  // Groups dispatched into each bank and not yet written back
  logic [NUM_BANK-1:0][GROUP_W:0] issued_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else begin
      for (int b = 0; b < NUM_BANK; b++) begin
        if (bank_ctrl[b].state == BANK_FREE) begin
          issued_q[b] <= '0;
        end else begin
          issued_q[b] <= issued_q[b]
              + (GROUP_W + 1)'(task_req.valid && task_rsp_i.ready
                               && (task_req.task_info.bank == 1'(b)))
              - (GROUP_W + 1)'(group_done_i.valid && (group_done_i.bank == 1'(b)));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  // Start in reset, then run with resets at any time
  assume property (@(posedge clk) !first_q || !rst_n);

  // The register file pushes only into a queue that is not full
  assume property (@(posedge clk) !desc_push_i.valid || desc_push_rsp.ready);

  // The apply array asks for one symbol at a time, waits for the answer, and
  // asks for the next symbol of a stream only after the previous one ended
  assume property (@(posedge clk) !sym_req.valid
                   || ((asked_count_q == '0) && (open_q[sym_req.dir] == '0)));

  // A symbol ends only after its answer
  assume property (@(posedge clk) !sym_end.valid || (open_q[sym_end.dir] != '0));

  // The weight store reports a group only once, for a group dispatched into
  // the writing bank of its slot
  assume property (@(posedge clk) !group_done_i.valid
                   || ((bank_ctrl[group_done_i.bank].state == BANK_WRITING)
                       && (bank_ctrl[group_done_i.bank].slot == group_done_i.slot)
                       && (issued_q[group_done_i.bank] != '0)));

  // The master releases a bank only after the status record of its complete slot
  assume property (@(posedge clk) !bank_release.valid
                   || (bank_ctrl[bank_release.bank].state == BANK_COMPLETE));

  // --------------------------------------------------------------------------
  // Supporting invariants
  // --------------------------------------------------------------------------

  // Open symbols are the tags of the sequencer, and groups in flight its
  // pending counts
  for (genvar d = 0; d < NUM_DIR; d++) begin : g_tags
    assert property (@(posedge clk) disable iff (!rst_n)
                     u_dut.u_symbol.tag_level[d] == open_q[d]
                     + OPEN_W'(sym_rsp.valid && (asked_dir_q[0] == ivm_dir_e'(d))));
  end

  // The request asked is in the request stage or being answered
  assert property (@(posedge clk) disable iff (!rst_n)
                   asked_count_q == 2'(u_dut.req_q.valid) + 2'(sym_rsp.valid));

  assert property (@(posedge clk) disable iff (!rst_n)
                   (asked_count_q <= 2'd1) && (!u_dut.req_q.valid || (u_dut.req_q.dir == asked_dir_q[0]))
                   && ((asked_count_q == '0) || (open_q[asked_dir_q[0]] == '0)));

  // One open symbol per stream, so its tag is the output of the tag queue
  for (genvar d = 0; d < NUM_DIR; d++) begin : g_inflight
    assert property (@(posedge clk) disable iff (!rst_n) open_q[d] <= OPEN_W'(1));

    for (genvar b = 0; b < NUM_BANK; b++) begin : g_bank
      assert property (@(posedge clk) disable iff (!rst_n)
                       u_dut.inflight[d][b] == INFLIGHT_W'(u_dut.u_symbol.tag_valid[d]
                       && u_dut.u_symbol.tag_out[d].bank_valid
                       && (u_dut.u_symbol.tag_out[d].bank == 1'(b))));
    end
  end

  for (genvar b = 0; b < NUM_BANK; b++) begin : g_pending
    assert property (@(posedge clk) disable iff (!rst_n)
                     (bank_ctrl[b].state != BANK_WRITING)
                     || (issued_q[b] == u_dut.u_bank.bank_q[b].pending));
  end

  // Symbol decisions are at least three cycles apart, so a slot record left
  // outside the window is dropped before the next decision. Every record is
  // otherwise inside the window and no later than the newest slot.
  function automatic logic kept(logic valid, logic [SLOT_W-1:0] slot);
    return !valid || (u_dut.newest_valid_q &&
                      (!u_dut.slot_outside(u_dut.newest_slot_q, slot) || !u_dut.req_q.valid));
  endfunction

  for (genvar d = 0; d < NUM_DIR; d++) begin : g_window
    assert property (@(posedge clk) disable iff (!rst_n) kept(
        u_dut.stream_q[d].valid, u_dut.stream_q[d].slot
    ) && !(u_dut.stream_q[d].valid && slot_later(
        u_dut.stream_q[d].slot, u_dut.newest_slot_q
    )));
  end

  for (genvar i = 0; i < 2; i++) begin : g_late_window
    assert property (@(posedge clk) disable iff (!rst_n) kept(
        u_dut.late_q[i].valid, u_dut.late_q[i].slot
    ));
  end

  assert property (@(posedge clk) disable iff (!rst_n) kept(
      u_dut.u_stream.recent_valid_q, u_dut.u_stream.recent_slot_q
  ));

  // --------------------------------------------------------------------------
  // Calibration commit binding
  // --------------------------------------------------------------------------

  // cal_ctrl_i is left free, so a commit can rise, fall and come back at any
  // cycle. Each bank is followed from its assignment: whether a task has been
  // issued into it, and the binding of its first task.
  logic                            task_issue;
  logic          [   NUM_BANK-1:0] used_q;
  logic          [   NUM_BANK-1:0] bound_q;
  ivm_cal_bind_t [   NUM_BANK-1:0] binding_q;
  logic          [CAL_COUNT_W-1:0] take_count_q;
  logic                            commit_q;
  logic                            owed_q;

  assign task_issue = task_req.valid && task_rsp_i.ready;

  function automatic ivm_cal_bind_t binding_of(ivm_cal_bind_t cal);
    ivm_cal_bind_t value;
    value      = cal;
    value.take = 1'b0;
    return value;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q       <= '0;
      bound_q      <= '0;
      binding_q    <= '0;
      take_count_q <= '0;
      commit_q     <= 1'b0;
      owed_q       <= 1'b0;
    end else begin
      take_count_q <= take_count_q + CAL_COUNT_W'(status.cal_take);
      commit_q     <= cal_ctrl_i.commit;
      if (u_dut.cal_take) begin
        owed_q <= 1'b1;
      end else if (task_issue && task_req.task_info.cal.take) begin
        owed_q <= 1'b0;
      end
      for (int b = 0; b < NUM_BANK; b++) begin
        if (u_dut.head_alloc && (u_dut.free_bank == 1'(b))) begin
          used_q[b]  <= 1'b0;
          bound_q[b] <= 1'b0;
        end else if (task_req.valid && (task_req.task_info.bank == 1'(b))) begin
          used_q[b]    <= used_q[b] || task_rsp_i.ready;
          bound_q[b]   <= 1'b1;
          binding_q[b] <= bound_q[b] ? binding_q[b] : binding_of(task_req.task_info.cal);
        end
      end
    end
  end

  // Every task of a bank carries the binding of the first task of that bank
  cal_one_binding :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(task_req.valid && bound_q[task_req.task_info.bank])
                   || (binding_of(task_req.task_info.cal) == binding_q[task_req.task_info.bank]));

  // The count steps once for every take pulse and never otherwise. The pulse
  // comes with the new count.
  cal_count_steps :
  assert property (@(posedge clk) disable iff (!rst_n)
                   status.cal_count == CAL_COUNT_W'(take_count_q + CAL_COUNT_W'(status.cal_take)));

  // A take pulse follows a bank assignment made with the commit set
  cal_take_assign :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !status.cal_take || ((bank_ctrl[0].clear || bank_ctrl[1].clear) && commit_q));

  // Only the first task into a newly assigned bank carries the take
  cal_take_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(task_req.valid && task_req.task_info.cal.take)
                   || !used_q[task_req.task_info.bank]);

  // A take not yet handed to the ingest waits on the task in dispatch or in
  // the carry for the next load, so none is lost in the sequencer
  cal_take_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   owed_q == ((task_req.valid && task_req.task_info.cal.take)
                              || u_dut.u_dispatch.take_carry_q));

  // Supporting invariants
  for (genvar b = 0; b < NUM_BANK; b++) begin : g_cal_bank
    assert property (@(posedge clk) disable iff (!rst_n)
                     !bound_q[b] || (binding_q[b] == binding_of(u_dut.bank_cal_q[b])));

    assert property (@(posedge clk) disable iff (!rst_n) used_q[b] == u_dut.bank_used_q[b]);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   (CAL_COUNT_W'(take_count_q + CAL_COUNT_W'(u_dut.cal_take_q)) == u_dut.cal_q.count)
                   && !u_dut.cal_q.take
                   && (u_dut.bank_cal_q[0].take == 1'b0) && (u_dut.bank_cal_q[1].take == 1'b0));

  // --------------------------------------------------------------------------
  // Bank rules of the master's record sequencer
  // --------------------------------------------------------------------------

  logic [NUM_BANK-1:0] free_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_q <= '1;
    end else begin
      for (int b = 0; b < NUM_BANK; b++) begin
        free_q[b] <= (bank_ctrl[b].state == BANK_FREE);
      end
    end
  end

  // A bank leaves the free state with its clear, and no rejection is answered
  // in a clear cycle. The mutation table assumes both.
  for (genvar b = 0; b < NUM_BANK; b++) begin : g_clear_rule
    assert property (@(posedge clk) disable iff (!rst_n)
                     (bank_ctrl[b].state == BANK_FREE) || !free_q[b] || bank_ctrl[b].clear);
    assert property (@(posedge clk) disable iff (!rst_n) !bank_ctrl[b].clear
                     || !(desc_take.valid && (desc_take.outcome != TAKE_ACCEPTED)));
  end

  // --------------------------------------------------------------------------
  // Renew of a slot given a bank
  // --------------------------------------------------------------------------

  // The renew comes with the clear of the bank just given to its slot, and
  // only in the inline build
  assert property (@(posedge clk) disable iff (!rst_n)
                   abandon.renew == (!WEIGHTS_ONLY && (bank_ctrl[0].clear || bank_ctrl[1].clear)));

  assert property (@(posedge clk) disable iff (!rst_n)
                   !abandon.renew || (bank_ctrl[0].clear && (bank_ctrl[0].slot == abandon.slot))
                   || (bank_ctrl[1].clear && (bank_ctrl[1].slot == abandon.slot)));

  // --------------------------------------------------------------------------
  // Start of a pause and forgotten slots
  // --------------------------------------------------------------------------

  // The first expiry after a symbol decision starts a pause. A discard is due
  // for each descriptor queued at that moment, and the discards are answered
  // before any other outcome.
  logic                    decided_q;
  logic                    pause_start;
  logic                    pause_start_q;
  logic                    discard;
  logic [DESC_LEVEL_W-1:0] discard_due_q;
  logic [      SLOT_W-1:0] head_slot_q;
  logic                    push_fresh;
  logic                    push_fresh_q;
  logic [      SLOT_W-1:0] push_slot_q;
  logic [    NUM_BANK-1:0] writing_q;

  logic [NUM_BANK-1:0][SLOT_W-1:0] writing_slot_q;

  assign pause_start = u_dut.expire && decided_q;
  assign discard     = desc_take.valid && (desc_take.outcome == TAKE_DISCARDED);

  // A push of a slot that neither stream has started, nor passed
  always_comb begin
    push_fresh = !WEIGHTS_ONLY && desc_push_i.valid && desc_push_rsp.ready;
    for (int d = 0; d < NUM_DIR; d++) begin
      push_fresh &= !(u_dut.stream_q[d].valid
                      && !slot_later(desc_push_i.desc.slot, u_dut.stream_q[d].slot));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decided_q      <= 1'b0;
      pause_start_q  <= 1'b0;
      discard_due_q  <= '0;
      head_slot_q    <= '0;
      push_fresh_q   <= 1'b0;
      push_slot_q    <= '0;
      writing_q      <= '0;
      writing_slot_q <= '0;
    end else begin
      if (u_dut.req_fire) begin
        decided_q <= 1'b1;
      end else if (u_dut.expire) begin
        decided_q <= 1'b0;
      end
      pause_start_q <= pause_start;
      discard_due_q <= pause_start ? desc_push_rsp.level : discard_due_q - DESC_LEVEL_W'(discard);
      head_slot_q   <= u_dut.head.desc.slot;
      push_fresh_q  <= push_fresh;
      push_slot_q   <= desc_push_i.desc.slot;
      for (int b = 0; b < NUM_BANK; b++) begin
        writing_q[b]      <= (bank_ctrl[b].state == BANK_WRITING);
        writing_slot_q[b] <= bank_ctrl[b].slot;
      end
    end
  end

  // No descriptor is taken at the start of a pause
  assert property (@(posedge clk) disable iff (!rst_n) !(pause_start_q && desc_take.valid));

  // An expiry forgets the last accepted slot unless a descriptor is accepted
  // in its cycle
  assert property (@(posedge clk) disable iff (!rst_n)
                   !u_dut.expire || (u_dut.last_valid_d == u_dut.head_commit));

  // A writing bank is freed by an abandon of its slot that is no discard
  for (genvar b = 0; b < NUM_BANK; b++) begin : g_writing_freed
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(writing_q[b] && (bank_ctrl[b].state == BANK_FREE))
                     || (abandon.valid && (abandon.slot == writing_slot_q[b]) && !discard));
  end

  // Discards come exactly while some are due, each naming its slot in an
  // abandon, and none is rejected
  assert property (@(posedge clk) disable iff (!rst_n)
                   !desc_take.valid || (discard == (discard_due_q != '0)));

  assert property (@(posedge clk) disable iff (!rst_n)
                   !discard || (abandon.valid && (abandon.slot == head_slot_q)
                                && !status.desc_reject));

  // The start of a pause closes the open slot and drops every bank that no
  // stream has started
  assert property (@(posedge clk) disable iff (!rst_n) !pause_start_q || !u_dut.open_valid_q);

  for (genvar b = 0; b < NUM_BANK; b++) begin : g_pause_drop
    assert property (@(posedge clk) disable iff (!rst_n)
                     !pause_start_q || (bank_ctrl[b].state == BANK_FREE)
                     || u_dut.u_bank.started_q[b] || u_dut.u_bank.drop_q[b]);
  end

  // A forget follows exactly the pushes of slots that no stream has reached,
  // and names the slot pushed
  assert property (@(posedge clk) disable iff (!rst_n)
                   (abandon.forget == push_fresh_q)
                   && (!abandon.forget || (abandon.forget_slot == push_slot_q)));

  // The weights-only build neither discards nor forgets
  assert property (@(posedge clk) disable iff (!rst_n)
                   !WEIGHTS_ONLY || (!discard && !abandon.forget));

  // Supporting invariants
  assert property (@(posedge clk) disable iff (!rst_n)
                   (decided_q == u_dut.fresh_q)
                   && (discard_due_q == u_dut.stale_q + DESC_LEVEL_W'(discard)));

  assert property (@(posedge clk) disable iff (!rst_n)
                   !WEIGHTS_ONLY || (!decided_q && (discard_due_q == '0)));

  // --------------------------------------------------------------------------
  // Reachability of every antecedent
  // --------------------------------------------------------------------------

  // Descriptors, banks and dispatch
  cover property (@(posedge clk) disable iff (!rst_n) u_dut.head_commit && u_dut.head_alloc);

  cover property (@(posedge clk) disable iff (!rst_n) u_dut.head_commit && !u_dut.head_alloc);

  cover property (@(posedge clk) disable iff (!rst_n) u_dut.head_reject);

  cover property (@(posedge clk) disable iff (!rst_n) u_dut.head_close && u_dut.head_reject);

  cover property (@(posedge clk) disable iff (!rst_n) u_dut.u_intake.watch_valid_q
                  && (u_dut.u_intake.watch_ahead_q == '0) && u_dut.head_take
                  && (u_dut.desc_push_rsp_o.level > DESC_LEVEL_W'(2)));

  cover property (@(posedge clk) disable iff (!rst_n) task_req.valid && task_rsp_i.ready);

  cover property (@(posedge clk) disable iff (!rst_n)
                  group_done_i.valid && (issued_q[group_done_i.bank] == (GROUP_W + 1)'(2)));

  cover property (@(posedge clk) disable iff (!rst_n) status.slot_ready);

  cover property (@(posedge clk) disable iff (!rst_n) bank_ctrl[0].clear || bank_ctrl[1].clear);

  // Commits
  cover property (@(posedge clk) disable iff (!rst_n) status.cal_take && (status.cal_count == 8'd2));

  cover property (@(posedge clk) disable iff (!rst_n) task_issue && task_req.task_info.cal.take);

  cover property (@(posedge clk) disable iff (!rst_n)
                  task_issue && !task_req.task_info.cal.take && cal_ctrl_i.commit);

  for (genvar b = 0; b < NUM_BANK; b++) begin : g_bank_cover
    cover property (@(posedge clk) disable iff (!rst_n) (bank_ctrl[b].state == BANK_COMPLETE)
                    && (u_dut.u_bank.bank_d[b].state == BANK_FREE));
  end

  if (WEIGHTS_ONLY) begin : g_weights_cover
    cover property (@(posedge clk) disable iff (!rst_n) bank_release.valid
                    && u_dut.last_valid_q && (bank_ctrl[bank_release.bank].slot == u_dut.last_slot_q));

    cover property (@(posedge clk) disable iff (!rst_n)
                    (bank_ctrl[0].state == BANK_COMPLETE) && (bank_ctrl[1].state == BANK_COMPLETE));
  end else begin : g_inline_cover
    // Symbols, swaps and late slots
    cover property (@(posedge clk) disable iff (!rst_n) status.dl_swap);

    cover property (@(posedge clk) disable iff (!rst_n) status.ul_swap);

    cover property (@(posedge clk) disable iff (!rst_n) u_dut.req_fire && !u_dut.u_stream.req_new
                    && u_dut.rsp_bank_valid);

    cover property (@(posedge clk) disable iff (!rst_n)
                    status.late_job && (status.dl_bank_valid || status.ul_bank_valid));

    cover property (@(posedge clk) disable iff (!rst_n) u_dut.u_stream.join_late
                    && u_dut.u_stream.fallback_ok);

    cover property (@(posedge clk) disable iff (!rst_n) u_dut.late_q[0].valid
                    && u_dut.late_q[0].fallback_valid && !u_dut.stream_q[DIR_DL].valid);

    cover property (@(posedge clk) disable iff (!rst_n) abandon.valid && !status.late_job);

    cover property (@(posedge clk) disable iff (!rst_n) u_dut.u_stream.skip_hit);

    cover property (@(posedge clk) disable iff (!rst_n) u_dut.inflight[DIR_UL][1] != '0);

    // Records leaving the slot window
    cover property (@(posedge clk) disable iff (!rst_n) u_dut.stream_q[DIR_DL].valid
                    && !u_dut.u_stream.stream_d[DIR_DL].valid);

    cover property (@(posedge clk) disable iff (!rst_n)
                    u_dut.u_stream.recent_valid_q && !u_dut.u_stream.recent_kept);

    cover property (@(posedge clk) disable iff (!rst_n)
                    u_dut.late_q[0].valid && !u_dut.u_stream.late_kept[0]);

    cover property (@(posedge clk) disable iff (!rst_n) u_dut.late_q[0].valid
                    && u_dut.u_stream.newest_valid_d
                    && slot_later(u_dut.late_q[0].slot, u_dut.u_stream.newest_slot_d));

    cover property (@(posedge clk) disable iff (!rst_n)
                    u_dut.last_valid_q && !u_dut.last_valid_d && !u_dut.head_commit);

    // Slot record expiry, and a late slot joined on a count of zero
    cover property (@(posedge clk) disable iff (!rst_n) u_dut.expire
                    && u_dut.stream_q[DIR_DL].valid && u_dut.late_q[0].valid);

    cover property (@(posedge clk) disable iff (!rst_n) u_dut.expire && u_dut.open_valid_q
                    && u_dut.last_valid_q);

    cover property (@(posedge clk) disable iff (!rst_n) u_dut.u_stream.join_late
                    && u_dut.u_stream.skip_hit);

    cover property (@(posedge clk) disable iff (!rst_n) u_dut.u_stream.late_alloc
                    && u_dut.u_stream.late_d[u_dut.u_stream.late_index].passed[!u_dut.req_dir]);

    // Banks dropped by a descriptor compared with no earlier slot, one of
    // them while the head waits for a bank, and the renew of a slot
    cover property (@(posedge clk) disable iff (!rst_n)
                    u_dut.passed_go && u_dut.u_bank.drop_q[u_dut.passed_bank]);

    cover property (@(posedge clk) disable iff (!rst_n) u_dut.u_bank.drop_q[0]
                    && (bank_ctrl[0].state == BANK_COMPLETE));

    cover property (@(posedge clk) disable iff (!rst_n)
                    (u_dut.bank_drop != '0) && u_dut.head_accept && !u_dut.head_commit);

    cover property (@(posedge clk) disable iff (!rst_n) abandon.renew);

    // The start of a pause with a bank to drop and descriptors to discard, a
    // push in its cycle, and a further expiry that ends nothing
    cover property (@(posedge clk) disable iff (!rst_n) pause_start
                    && (bank_ctrl[0].state == BANK_WRITING) && (desc_push_rsp.level != '0));

    cover property (@(posedge clk) disable iff (!rst_n)
                    pause_start && desc_push_i.valid && (desc_push_rsp.level != '0));

    cover property (@(posedge clk) disable iff (!rst_n)
                    u_dut.expire && !decided_q && (bank_ctrl[1].state != BANK_FREE));

    cover property (@(posedge clk) disable iff (!rst_n)
                    discard && (discard_due_q == DESC_LEVEL_W'(2)));

    cover property (@(posedge clk) disable iff (!rst_n) u_dut.head_discard && !ctrl_i.enable);

    cover property (@(posedge clk) disable iff (!rst_n)
                    u_dut.head_discard && (u_dut.bank_passed != '0)
                    && (u_dut.bank_q[u_dut.passed_bank].slot == u_dut.head.desc.slot));

    // A descriptor accepted in an ordinary expiry cycle, and a head that the
    // start of a pause holds although it could go
    cover property (@(posedge clk) disable iff (!rst_n)
                    u_dut.expire && !decided_q && u_dut.head_commit);

    cover property (@(posedge clk) disable iff (!rst_n)
                    pause_start && u_dut.head.valid && ctrl_i.enable && !u_dut.req_q.valid);

    // Pushes forgotten and not
    cover property (@(posedge clk) disable iff (!rst_n) abandon.forget && abandon.valid);

    cover property (@(posedge clk) disable iff (!rst_n)
                    desc_push_i.valid && !push_fresh && u_dut.stream_q[DIR_UL].valid);

    // A take withdrawn with its task reaches the next bank
    cover property (@(posedge clk) disable iff (!rst_n)
                    u_dut.u_dispatch.take_carry_q && u_dut.load.valid);
  end

endmodule
