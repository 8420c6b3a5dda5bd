// ============================================================================
// ivm_job_seq_bank.sv
// Bank states, holds and release
// ============================================================================

module ivm_job_seq_bank
  import ivm_pkg::*;
#(
    parameter int  NUM_BANK     = 2,
    parameter int  NUM_DIR      = 2,
    parameter int  NUM_LATE     = 2,
    parameter int  INFLIGHT_W   = 3,
    parameter type bank_t       = logic,
    parameter type stream_t     = logic,
    parameter type late_t       = logic,
    parameter type counts_t     = logic,
    parameter type bank_ctrl_t  = ivm_pkg::ivm_bank_ctrl_t,
    parameter type group_done_t = ivm_pkg::ivm_group_done_t,
    parameter bit  WEIGHTS_ONLY = 1'b0
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     issue_i,
    input  logic                                                     issue_bank_i,
    input  logic                                                     dispatch_busy_i,
    input  logic                                                     dispatch_bank_i,
    input  group_done_t                                              group_done_i,
    input  logic                                                     alloc_i,
    input  logic                                                     alloc_bank_i,
    input  logic                                                     close_i,
    input  logic                                                     close_bank_i,
    input  logic                                                     end_i,
    input  logic                                                     end_bank_i,
    input  logic                                                     late_end_i,
    input  logic        [  SLOT_W-1:0]                               desc_slot_i,
    input  counts_t                                                  desc_counts_i,
    input  logic                                                     abandon_i,
    input  logic        [  SLOT_W-1:0]                               abandon_slot_i,
    input  logic        [NUM_BANK-1:0]                               drop_i,
    input  logic                                                     expire_i,
    input  stream_t     [ NUM_DIR-1:0]                               stream_i,
    input  late_t       [NUM_LATE-1:0]                               late_i,
    input  logic        [ NUM_DIR-1:0][NUM_BANK-1:0][INFLIGHT_W-1:0] inflight_i,
    input  logic                                                     recent_valid_i,
    input  logic                                                     recent_bank_i,
    input  logic                                                     newest_valid_i,
    input  logic        [  SLOT_W-1:0]                               newest_slot_i,
    input  logic                                                     writes_done_i,
    input  logic                                                     writes_done_bank_i,
    output bank_t       [NUM_BANK-1:0]                               bank_o,
    output bank_ctrl_t  [NUM_BANK-1:0]                               bank_ctrl_o,
    output logic                                                     slot_ready_o,
    output logic        [NUM_BANK-1:0]                               release_o,
    output logic        [NUM_BANK-1:0]                               expired_o,
    output logic        [NUM_BANK-1:0][ NUM_DIR-1:0]                 unreached_o,
    output logic        [NUM_BANK-1:0]                               passed_o,
    output logic        [NUM_BANK-1:0]                               started_o
);

  bank_t [NUM_BANK-1:0] bank_q;
  bank_t [NUM_BANK-1:0] bank_d;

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
  // Streams still to reach each bank
  // --------------------------------------------------------------------------

  // A bank slot outside the record window counts as reached, so a stream that
  // has stopped cannot hold a bank for ever. So does the slot of a started
  // bank after an expiry, because no record is left to say which streams
  // have reached it, and the slot of a dropped bank.
  logic [NUM_BANK-1:0] outside;
  logic [NUM_BANK-1:0] started;
  logic [NUM_BANK-1:0] started_q;
  logic [NUM_BANK-1:0] started_d;
  logic [NUM_BANK-1:0] expired_q;
  logic [NUM_BANK-1:0] expired_d;
  logic [NUM_BANK-1:0] drop_q;
  logic [NUM_BANK-1:0] drop_d;

  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      outside[b] = newest_valid_i && slot_outside(newest_slot_i, bank_q[b].slot);
      for (int d = 0; d < NUM_DIR; d++) begin
        unreached_o[b][d] = !outside[b] && !expired_q[b] && !drop_q[b] &&
            !reached(stream_i[d].valid, stream_i[d].slot, bank_q[b].slot);
      end
    end
  end

  // A stream pointer that names the bank for the bank's own slot was set by
  // a swap, so a stream has started that slot
  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      started[b] = started_q[b];
      for (int d = 0; d < NUM_DIR; d++) begin
        started[b] |= stream_i[d].bank_valid && (stream_i[d].bank == 1'(b))
            && (stream_i[d].slot == bank_q[b].slot);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Writing banks that both streams have passed
  // --------------------------------------------------------------------------

  // Every stream holds a slot later than the one being written, so no symbol
  // of that slot can still be served and the bank is abandoned. A dropped
  // writing bank is abandoned in the same way.
  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      logic both;
      both = 1'b1;
      for (int d = 0; d < NUM_DIR; d++) begin
        both &= stream_i[d].valid && slot_later(stream_i[d].slot, bank_q[b].slot);
      end
      passed_o[b] = (bank_q[b].state == BANK_WRITING) && (both || drop_q[b]);
    end
  end

  // --------------------------------------------------------------------------
  // Holds
  // --------------------------------------------------------------------------

  logic [NUM_BANK-1:0] hold;

  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      // Fallback for a late slot
      hold[b] = recent_valid_i && (recent_bank_i == 1'(b));

      for (int d = 0; d < NUM_DIR; d++) begin
        // Current slot not yet completed
        hold[b] |= stream_i[d].bank_valid && (stream_i[d].bank == 1'(b))
            && !(stream_i[d].count_known && (stream_i[d].completed >= stream_i[d].count));

        // Symbols in the apply array
        hold[b] |= (inflight_i[d][b] != '0);

        // Slot still to come on a stream that carries symbols of it
        hold[b] |= unreached_o[b][d] && !(bank_q[b].count_known && (bank_q[b].count[d] == '0));

        // Late slot served from this bank, still to come on a stream
        for (int i = 0; i < NUM_LATE; i++) begin
          hold[b] |= late_i[i].valid && late_i[i].fallback_valid
              && (late_i[i].fallback_bank == 1'(b))
              && !reached(stream_i[d].valid, stream_i[d].slot, late_i[i].slot) &&
              !(late_i[i].count_known && (late_i[i].count[d] == '0));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------

  logic [NUM_BANK-1:0] complete;
  logic                group_done_hit;

  always_comb begin
    bank_d = bank_q;

    // Groups dispatched and written back
    group_done_hit = group_done_i.valid
        && (bank_q[group_done_i.bank].state == BANK_WRITING)
        && (bank_q[group_done_i.bank].slot == group_done_i.slot)
        && (bank_q[group_done_i.bank].pending != '0);
    for (int b = 0; b < NUM_BANK; b++) begin
      if (issue_i && (issue_bank_i == 1'(b))) begin
        bank_d[b].pending = bank_d[b].pending + 1'b1;
      end
      if (group_done_hit && (group_done_i.bank == 1'(b))) begin
        bank_d[b].pending = bank_d[b].pending - 1'b1;
      end
    end

    // Completion and release
    for (int b = 0; b < NUM_BANK; b++) begin
      if (WEIGHTS_ONLY) begin
        release_o[b] = (bank_q[b].state == BANK_COMPLETE) && writes_done_i
            && (writes_done_bank_i == 1'(b));
      end else begin
        release_o[b] = (bank_q[b].state == BANK_COMPLETE) && !hold[b];
      end
      complete[b]  = (bank_q[b].state == BANK_WRITING) && bank_q[b].closed
          && (bank_q[b].pending == '0) && !(dispatch_busy_i && (dispatch_bank_i == 1'(b)))
          && !passed_o[b];
      if (complete[b]) begin
        bank_d[b].state = BANK_COMPLETE;
      end
      if (release_o[b]) begin
        bank_d[b].state = BANK_FREE;
      end
    end

    // Descriptor at the head
    if (close_i) begin
      bank_d[close_bank_i].closed = 1'b1;
    end

    if (alloc_i) begin
      bank_d[alloc_bank_i] = '{
          state: BANK_WRITING,
          slot: desc_slot_i,
          closed: 1'b0,
          count_known: 1'b0,
          count: '0,
          pending: '0
      };
    end

    if (end_i) begin
      bank_d[end_bank_i].closed      = 1'b1;
      bank_d[end_bank_i].count_known = 1'b1;
      bank_d[end_bank_i].count       = desc_counts_i;
    end

    // Counts of a rejected end-of-slot descriptor
    if (late_end_i) begin
      for (int b = 0; b < NUM_BANK; b++) begin
        if ((bank_q[b].state != BANK_FREE) && (bank_q[b].slot == desc_slot_i)
            && !bank_q[b].count_known) begin
          bank_d[b].count_known = 1'b1;
          bank_d[b].count       = desc_counts_i;
        end
      end
    end

    // Bank being written for a late slot
    for (int b = 0; b < NUM_BANK; b++) begin
      if (abandon_i && (bank_q[b].state == BANK_WRITING)
          && (bank_q[b].slot == abandon_slot_i)) begin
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
  end

  // Every mark falls when the bank is freed. A drop marks only a bank that no
  // stream has started, and it holds until the bank is abandoned or released.
  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      started_d[b] = started[b] && (bank_d[b].state != BANK_FREE);
      expired_d[b] = (expired_q[b] || (expire_i && started[b]))
          && (bank_q[b].state == BANK_COMPLETE) && (bank_d[b].state == BANK_COMPLETE);
      drop_d[b] = (drop_q[b] || (drop_i[b] && !started[b])) && (bank_q[b].state != BANK_FREE)
          && (bank_d[b].state != BANK_FREE);
    end
  end

  // --------------------------------------------------------------------------
  // Registers and outputs
  // --------------------------------------------------------------------------

  logic [NUM_BANK-1:0] clear_q;
  logic                slot_ready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_q       <= '0;
      started_q    <= '0;
      expired_q    <= '0;
      drop_q       <= '0;
      clear_q      <= '0;
      slot_ready_q <= 1'b0;
    end else begin
      bank_q       <= bank_d;
      started_q    <= started_d;
      expired_q    <= expired_d;
      drop_q       <= drop_d;
      slot_ready_q <= 1'b0;
      for (int b = 0; b < NUM_BANK; b++) begin
        clear_q[b] <= alloc_i && (alloc_bank_i == 1'(b));
        if ((bank_q[b].state == BANK_WRITING) && (bank_d[b].state == BANK_COMPLETE)) begin
          slot_ready_q <= 1'b1;
        end
      end
    end
  end

  // No stream swaps to an expired or dropped bank
  assign bank_o       = bank_q;
  assign expired_o    = expired_q | drop_q;
  assign started_o    = started;
  assign slot_ready_o = slot_ready_q;

  always_comb begin
    for (int b = 0; b < NUM_BANK; b++) begin
      bank_ctrl_o[b]       = '0;
      bank_ctrl_o[b].state = bank_q[b].state;
      bank_ctrl_o[b].slot  = bank_q[b].slot;
      bank_ctrl_o[b].clear = clear_q[b];
    end
  end

  logic unused_group;
  assign unused_group = ^group_done_i.group;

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

  for (genvar b = 0; b < NUM_BANK; b++) begin : g_assert
    // A bank is handed out only when free
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(alloc_i && (alloc_bank_i == 1'(b))) || (bank_q[b].state == BANK_FREE));

    // A writing bank is freed only by abandoning its slot
    assert property (@(posedge clk) disable iff (!rst_n)
                     !((bank_q[b].state == BANK_WRITING) && (bank_d[b].state == BANK_FREE))
                     || (abandon_i && (bank_q[b].slot == abandon_slot_i)));

    // A bank completes only when closed with every dispatched group written
    assert property (@(posedge clk) disable iff (!rst_n)
                     !((bank_q[b].state != BANK_COMPLETE) && (bank_d[b].state == BANK_COMPLETE))
                     || ((bank_q[b].state == BANK_WRITING) && bank_q[b].closed
                         && (bank_q[b].pending == '0)));

    // A complete bank is released only once no stream can use it, or in the
    // weights-only build once its status record has been answered
    assert property (@(posedge clk) disable iff (!rst_n)
                     !((bank_q[b].state == BANK_COMPLETE) && (bank_d[b].state == BANK_FREE))
                     || (WEIGHTS_ONLY ? (writes_done_i && (writes_done_bank_i == 1'(b))) :
                         !hold[b]));

    // A passed bank is abandoned, never completed
    assert property (@(posedge clk) disable iff (!rst_n)
                     !passed_o[b] || (bank_d[b].state != BANK_COMPLETE));

    // Only a started complete bank carries the expiry mark
    assert property (@(posedge clk) disable iff (!rst_n)
                     !expired_q[b] || ((bank_q[b].state == BANK_COMPLETE) && started_q[b]));

    // A dropped bank was never started, and a complete one is released at once
    late_fallback_unstarted :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !drop_q[b] || (!started_q[b] && (bank_q[b].state != BANK_FREE)));

    late_fallback_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(drop_q[b] && (bank_q[b].state == BANK_COMPLETE)) || release_o[b]);

    // Every hold but the one of a slot still to come is on a started bank. The
    // invariants that rest on the fallback of a late slot carry its label.
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(recent_valid_i && (recent_bank_i == 1'(b))) || started[b]);

    for (genvar d = 0; d < NUM_DIR; d++) begin : g_read
      late_fallback_pointer :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !(stream_i[d].bank_valid && (stream_i[d].bank == 1'(b))
                         && !(stream_i[d].count_known && (stream_i[d].count == '0)))
                       || started[b]);

      late_fallback_inflight :
      assert property (@(posedge clk) disable iff (!rst_n) (inflight_i[d][b] == '0) || started[b]);

      for (genvar i = 0; i < NUM_LATE; i++) begin : g_late
        late_fallback_started :
        assert property (@(posedge clk) disable iff (!rst_n)
                         !(late_i[i].valid && late_i[i].fallback_valid
                           && (late_i[i].fallback_bank == 1'(b))
                           && !reached(
            stream_i[d].valid, stream_i[d].slot, late_i[i].slot
        ) && !(late_i[i].count_known && (late_i[i].count[d] == '0))) || started[b]);
      end
    end

    // Only a writing bank has groups pending
    assert property (@(posedge clk) disable iff (!rst_n)
                     (bank_q[b].state == BANK_WRITING) || (bank_q[b].pending == '0));
  end

  // A group comes back only for a group dispatched into its bank
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(group_done_i.valid && (bank_q[group_done_i.bank].state == BANK_WRITING)
                     && (bank_q[group_done_i.bank].slot == group_done_i.slot))
                   || (bank_q[group_done_i.bank].pending != '0));

  // A clear follows the hand-out of its bank
  for (genvar b = 0; b < NUM_BANK; b++) begin : g_clear_assert
    assert property (@(posedge clk) disable iff (!rst_n)
                     !clear_q[b] || (bank_q[b].state == BANK_WRITING));
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
