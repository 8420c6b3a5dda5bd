// ============================================================================
// ivm_job_seq_stream.sv
// Stream slots, late slots and symbol decisions
// ============================================================================

module ivm_job_seq_stream
  import ivm_pkg::*;
#(
    parameter int  NUM_BANK = 2,
    parameter int  NUM_DIR  = 2,
    parameter int  NUM_LATE = 2,
    parameter type bank_t   = logic,
    parameter type stream_t = logic,
    parameter type late_t   = logic,
    parameter type counts_t = logic
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  ivm_dir_e                             req_dir_i,
    input  logic     [  SLOT_W-1:0]              req_slot_i,
    input  logic                                 fire_i,
    input  logic                                 expire_i,
    input  logic     [ NUM_DIR-1:0]              end_i,
    input  logic     [ NUM_DIR-1:0][ SLOT_W-1:0] end_slot_i,
    input  bank_t    [NUM_BANK-1:0]              bank_i,
    input  logic     [NUM_BANK-1:0]              release_i,
    input  logic     [NUM_BANK-1:0]              expired_i,
    input  logic     [NUM_BANK-1:0][NUM_DIR-1:0] unreached_i,
    input  logic                                 late_end_i,
    input  logic     [  SLOT_W-1:0]              late_end_slot_i,
    input  counts_t                              late_end_counts_i,
    output stream_t  [ NUM_DIR-1:0]              stream_o,
    output late_t    [NUM_LATE-1:0]              late_o,
    output logic                                 recent_valid_o,
    output logic                                 recent_bank_o,
    output logic                                 newest_valid_o,
    output logic     [  SLOT_W-1:0]              newest_slot_o,
    output logic                                 newest_valid_next_o,
    output logic     [  SLOT_W-1:0]              newest_slot_next_o,
    output logic                                 swap_o,
    output logic                                 declare_o,
    output logic                                 stale_o,
    output logic                                 excess_o,
    output logic                                 answer_bank_valid_o,
    output logic                                 answer_bank_o
);

  typedef logic [SYMBOL_CNT_W-1:0] symbols_t;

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

  stream_t  [ NUM_DIR-1:0]             stream_q;
  stream_t  [ NUM_DIR-1:0]             stream_d;
  late_t    [NUM_LATE-1:0]             late_q;
  late_t    [NUM_LATE-1:0]             late_d;

  logic                                recent_valid_q;
  logic                                recent_valid_d;
  logic                                recent_bank_q;
  logic                                recent_bank_d;
  logic     [  SLOT_W-1:0]             recent_slot_q;
  logic     [  SLOT_W-1:0]             recent_slot_d;

  logic                                newest_valid_q;
  logic                                newest_valid_d;
  logic     [  SLOT_W-1:0]             newest_slot_q;
  logic     [  SLOT_W-1:0]             newest_slot_d;

  // Slot that a stream finished on a declared count of zero without starting it
  logic     [ NUM_DIR-1:0]             skipped_valid_q;
  logic     [ NUM_DIR-1:0]             skipped_valid_d;
  logic     [ NUM_DIR-1:0][SLOT_W-1:0] skipped_slot_q;
  logic     [ NUM_DIR-1:0][SLOT_W-1:0] skipped_slot_d;

  // --------------------------------------------------------------------------
  // Symbol decision
  // --------------------------------------------------------------------------

  ivm_dir_e                            req_dir;
  logic     [  SLOT_W-1:0]             req_slot;
  logic                                req_new;
  logic                                req_far;
  logic                                req_stale;
  logic     [  SLOT_W-1:0]             req_behind;
  logic     [NUM_BANK-1:0]             complete_hit;
  logic     [NUM_BANK-1:0]             writing_hit;
  logic     [NUM_LATE-1:0]             late_hit;
  logic                                swap;
  logic                                join_late;
  logic                                declare;
  logic                                late_alloc;
  logic                                late_index;
  logic                                skip_hit;
  logic                                other_valid;

  logic                                recent_kept;
  logic     [NUM_LATE-1:0]             late_kept;
  logic     [ NUM_DIR-1:0]             skipped_kept;

  always_comb begin
    req_dir = req_dir_i;
    req_slot = req_slot_i;
    req_behind = stream_q[req_dir].slot - req_slot;

    // A slot 64 to 128 behind the current one lies outside the record window.
    // It begins a new slot like a later one, so a stream recovers from a pause
    // of any length at its first symbol. Only a slot 1 to 63 behind is stale.
    req_far        = stream_q[req_dir].valid && (req_behind >= SLOT_W'(64))
        && (req_behind <= SLOT_W'(128));
    req_new = !stream_q[req_dir].valid || slot_later(req_slot, stream_q[req_dir].slot) || req_far;
    req_stale = !req_new && (req_slot != stream_q[req_dir].slot);

    // Newest slot begun on either stream, set back by a far slot
    newest_valid_d = newest_valid_q;
    newest_slot_d = newest_slot_q;
    if (fire_i && req_new && (!newest_valid_q || slot_later(
            req_slot, newest_slot_q
        ) || req_far)) begin
      newest_valid_d = 1'b1;
      newest_slot_d  = req_slot;
    end
    if (expire_i) begin
      newest_valid_d = 1'b0;
    end

    // Records that a new slot pushes out of the window are not used for it.
    // Stream records need no such filter, because no request of either stream
    // can meet one before it is dropped at the end of this cycle.
    recent_kept = recent_valid_q && !(newest_valid_d && slot_outside(newest_slot_d, recent_slot_q));

    // A far slot drops the late slots ahead of it, like the other stream's
    // record, because their fallback banks may have been released already.
    for (int i = 0; i < NUM_LATE; i++) begin
      late_kept[i] = late_q[i].valid &&
          !(newest_valid_d && (slot_outside(newest_slot_d, late_q[i].slot) ||
                               slot_later(late_q[i].slot, newest_slot_d)));
    end
    for (int d = 0; d < NUM_DIR; d++) begin
      skipped_kept[d] = skipped_valid_q[d] &&
          !(newest_valid_d && slot_outside(newest_slot_d, skipped_slot_q[d]));
    end

    // A started bank left by an expiry only waits for its symbols in flight
    for (int b = 0; b < NUM_BANK; b++) begin
      complete_hit[b] = (bank_i[b].state == BANK_COMPLETE) && !expired_i[b]
          && (bank_i[b].slot == req_slot);
      writing_hit[b] = (bank_i[b].state == BANK_WRITING) && (bank_i[b].slot == req_slot);
    end
    for (int i = 0; i < NUM_LATE; i++) begin
      late_hit[i] = late_kept[i] && (late_q[i].slot == req_slot);
    end

    swap = fire_i && req_new && (complete_hit != '0);
    join_late = fire_i && req_new && (complete_hit == '0) && (late_hit != '0);
    declare = fire_i && req_new && (complete_hit == '0) && (late_hit == '0);

    // The stream has passed the slot, so its symbols carry nothing. A stream
    // joining a late slot uses what it remembered when the slot was declared.
    skip_hit = (declare && skipped_kept[req_dir] && !slot_later(req_slot, skipped_slot_q[req_dir]))
        || (join_late && late_q[late_hit[1]].passed[req_dir]);

    // Only a stream that has yet to reach the late slot needs its entry. The
    // other stream's record is taken as it stands after this cycle's drop,
    // because a far slot can leave it ahead of the new newest slot.
    other_valid = stream_q[!req_dir].valid &&
        !(newest_valid_d && (slot_outside(newest_slot_d, stream_q[!req_dir].slot) ||
                             slot_later(stream_q[!req_dir].slot, newest_slot_d)));
    late_alloc = declare && !reached(other_valid, stream_q[!req_dir].slot, req_slot);

    // A full late table gives up its older slot.
    if (!late_kept[0]) begin
      late_index = 1'b0;
    end else if (!late_kept[1]) begin
      late_index = 1'b1;
    end else begin
      late_index = slot_later(late_q[0].slot, late_q[1].slot);
    end
  end

  // --------------------------------------------------------------------------
  // Next state
  // --------------------------------------------------------------------------

  logic fallback_ok;
  logic excess;

  always_comb begin
    stream_d        = stream_q;
    late_d          = late_q;
    recent_valid_d  = recent_kept;
    recent_bank_d   = recent_bank_q;
    recent_slot_d   = recent_slot_q;
    skipped_valid_d = skipped_kept;
    skipped_slot_d  = skipped_slot_q;
    fallback_ok     = 1'b0;

    // Slot records outside the window are dropped before the serial
    // comparison can turn them round. A record written later in this block
    // outside the window is dropped in the next cycle.
    for (int i = 0; i < NUM_LATE; i++) begin
      late_d[i].valid = late_kept[i];
    end
    // A far slot sets the newest slot back, and a stream record later than it
    // is dropped as well, so that no stream is past the newest slot
    if (newest_valid_d) begin
      for (int d = 0; d < NUM_DIR; d++) begin
        if (slot_outside(
                newest_slot_d, stream_q[d].slot
            ) || slot_later(
                stream_q[d].slot, newest_slot_d
            )) begin
          stream_d[d].valid      = 1'b0;
          stream_d[d].bank_valid = 1'b0;
        end
      end
    end

    // A stream released from a slot by a count of zero remembers the latest
    // such slot, so that a stray symbol of it or of an older slot is still
    // counted as excess.
    for (int b = 0; b < NUM_BANK; b++) begin
      for (int d = 0; d < NUM_DIR; d++) begin
        if (release_i[b] && unreached_i[b][d] && (!skipped_valid_d[d] || slot_later(
                bank_i[b].slot, skipped_slot_d[d]
            ))) begin
          skipped_valid_d[d] = 1'b1;
          skipped_slot_d[d]  = bank_i[b].slot;
        end
      end
    end

    // Counts of a rejected end-of-slot descriptor
    if (late_end_i) begin
      for (int i = 0; i < NUM_LATE; i++) begin
        if (late_q[i].valid && (late_q[i].slot == late_end_slot_i) && !late_q[i].count_known) begin
          late_d[i].count_known = 1'b1;
          late_d[i].count       = late_end_counts_i;
        end
      end
      for (int d = 0; d < NUM_DIR; d++) begin
        if (stream_q[d].valid && (stream_q[d].slot == late_end_slot_i) &&
            !stream_q[d].count_known) begin
          stream_d[d].count_known = 1'b1;
          stream_d[d].count       = late_end_counts_i[d];
        end
      end
    end

    // Late slots that both streams have reached
    for (int i = 0; i < NUM_LATE; i++) begin
      logic both;
      both = 1'b1;
      for (int d = 0; d < NUM_DIR; d++) begin
        both &= reached(stream_q[d].valid, stream_q[d].slot, late_q[i].slot);
      end
      if (both) begin
        late_d[i].valid = 1'b0;
      end
    end

    // Symbol ends
    for (int d = 0; d < NUM_DIR; d++) begin
      if (end_i[d]) begin
        if (stream_q[d].valid && (end_slot_i[d] == stream_q[d].slot)) begin
          stream_d[d].completed = increment(stream_q[d].completed);
        end
      end
    end

    // Symbol start
    if (fire_i && req_new) begin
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
      stream_d[req_dir].count_known = bank_i[complete_hit[1]].count_known;
      stream_d[req_dir].count       = bank_i[complete_hit[1]].count[req_dir];
      if ((!recent_kept || slot_later(
              req_slot, recent_slot_q
          )) && !release_i[complete_hit[1]]) begin
        recent_valid_d = 1'b1;
        recent_bank_d  = complete_hit[1];
        recent_slot_d  = req_slot;
      end
    end

    if (join_late) begin
      fallback_ok = late_q[late_hit[1]].fallback_valid &&
          (bank_i[late_q[late_hit[1]].fallback_bank].state == BANK_COMPLETE) &&
          (bank_i[late_q[late_hit[1]].fallback_bank].slot == late_q[late_hit[1]].fallback_slot);
      stream_d[req_dir].bank_valid = fallback_ok;
      stream_d[req_dir].bank = late_q[late_hit[1]].fallback_bank;
      stream_d[req_dir].count_known = late_q[late_hit[1]].count_known;
      stream_d[req_dir].count = late_q[late_hit[1]].count[req_dir];
    end

    if (declare) begin
      stream_d[req_dir].bank_valid = recent_kept;
      stream_d[req_dir].bank       = recent_bank_q;

      // The bank being written for the late slot is abandoned.
      for (int b = 0; b < NUM_BANK; b++) begin
        if (writing_hit[b]) begin
          stream_d[req_dir].count_known = bank_i[b].count_known;
          stream_d[req_dir].count       = bank_i[b].count[req_dir];
        end
      end

      // The stream still to reach the slot has passed it if it finished this
      // slot or a later one on a declared count of zero
      if (late_alloc) begin
        late_d[late_index] = '{
            valid: 1'b1,
            slot: req_slot,
            fallback_valid: recent_kept,
            fallback_bank: recent_bank_q,
            fallback_slot: recent_slot_q,
            count_known: (writing_hit != '0) && bank_i[writing_hit[1]].count_known,
            count: bank_i[writing_hit[1]].count,
            passed: '0
        };
        late_d[late_index].passed[!req_dir] = skipped_kept[!req_dir] &&
            !slot_later(req_slot, skipped_slot_q[!req_dir]);
      end
    end

    if (skip_hit) begin
      stream_d[req_dir].count_known = 1'b1;
      stream_d[req_dir].count       = '0;
    end

    if (fire_i && !req_new && !req_stale) begin
      stream_d[req_dir].started = increment(stream_q[req_dir].started);
    end

    // Expiry of every record, as by a core reset
    if (expire_i) begin
      for (int d = 0; d < NUM_DIR; d++) begin
        stream_d[d].valid      = 1'b0;
        stream_d[d].bank_valid = 1'b0;
      end
      for (int i = 0; i < NUM_LATE; i++) begin
        late_d[i].valid = 1'b0;
      end
      recent_valid_d  = 1'b0;
      skipped_valid_d = '0;
    end

    // A stream pointer never outlives its bank.
    for (int d = 0; d < NUM_DIR; d++) begin
      if (release_i[stream_d[d].bank]) begin
        stream_d[d].bank_valid = 1'b0;
      end
    end

    if (req_new) begin
      excess = stream_d[req_dir].count_known && (stream_d[req_dir].count == '0);
    end else begin
      excess = stream_q[req_dir].count_known &&
          (stream_q[req_dir].started >= stream_q[req_dir].count);
    end
    answer_bank_valid_o = !req_stale && !excess && stream_d[req_dir].bank_valid;
    answer_bank_o       = stream_d[req_dir].bank;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_q        <= '0;
      late_q          <= '0;
      recent_valid_q  <= 1'b0;
      recent_bank_q   <= 1'b0;
      recent_slot_q   <= '0;
      newest_valid_q  <= 1'b0;
      newest_slot_q   <= '0;
      skipped_valid_q <= '0;
      skipped_slot_q  <= '0;
    end else begin
      stream_q        <= stream_d;
      late_q          <= late_d;
      recent_valid_q  <= recent_valid_d;
      recent_bank_q   <= recent_bank_d;
      recent_slot_q   <= recent_slot_d;
      newest_valid_q  <= newest_valid_d;
      newest_slot_q   <= newest_slot_d;
      skipped_valid_q <= skipped_valid_d;
      skipped_slot_q  <= skipped_slot_d;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign stream_o            = stream_q;
  assign late_o              = late_q;
  assign recent_valid_o      = recent_valid_q;
  assign recent_bank_o       = recent_bank_q;
  assign newest_valid_o      = newest_valid_q;
  assign newest_slot_o       = newest_slot_q;
  assign newest_valid_next_o = newest_valid_d;
  assign newest_slot_next_o  = newest_slot_d;
  assign swap_o              = swap;
  assign declare_o           = declare;
  assign stale_o             = req_stale;
  assign excess_o            = excess;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  for (genvar d = 0; d < NUM_DIR; d++) begin : g_stream_assert
    // No stream is past the newest slot
    assert property (@(posedge clk) disable iff (!rst_n)
                     !stream_q[d].valid
                     || (newest_valid_q && !slot_later(
        stream_q[d].slot, newest_slot_q
    )));

    // A record left outside the window was written in this cycle
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(newest_valid_d && stream_d[d].valid
                       && slot_outside(
        newest_slot_d, stream_d[d].slot
    )) || (fire_i && req_new && (req_dir == ivm_dir_e'(d))));

    assert property (@(posedge clk) disable iff (!rst_n)
                     !(newest_valid_d && skipped_valid_d[d]
                       && slot_outside(
        newest_slot_d, skipped_slot_d[d]
    )) || (release_i != '0));

    // The serving bank never changes inside a slot, and a lost bank stays lost
    assert property (@(posedge clk) disable iff (!rst_n)
                     !(stream_q[d].valid && stream_d[d].valid && stream_d[d].bank_valid
                       && (stream_d[d].slot == stream_q[d].slot))
                     || (stream_q[d].bank_valid && (stream_d[d].bank == stream_q[d].bank)));

    // A bank is swapped in only at the first symbol of a slot
    assert property (@(posedge clk) disable iff (!rst_n)
                     !stream_d[d].bank_valid
                     || (stream_q[d].valid && stream_q[d].bank_valid
                         && (stream_d[d].slot == stream_q[d].slot)
                         && (stream_d[d].bank == stream_q[d].bank))
                     || (fire_i && req_new && (req_dir == ivm_dir_e'(d))));

    // A stream pointer names only a complete bank
    assert property (@(posedge clk) disable iff (!rst_n)
                     !stream_d[d].bank_valid
                     || (bank_i[stream_d[d].bank].state == BANK_COMPLETE));

    // The fallback of a late slot stays in force until each stream that
    // carries symbols of it has reached it
    for (genvar i = 0; i < NUM_LATE; i++) begin : g_late
      late_fallback :
      assert property (@(posedge clk) disable iff (!rst_n)
                       !(late_q[i].valid && late_q[i].fallback_valid
                         && !reached(
          stream_q[d].valid, stream_q[d].slot, late_q[i].slot
      ) && !(late_q[i].count_known && (late_q[i].count[d] == '0))) ||
          ((bank_i[late_q[i].fallback_bank].state == BANK_COMPLETE) &&
           (bank_i[late_q[i].fallback_bank].slot == late_q[i].fallback_slot)));
    end
  end

  // The newest slot is the current slot of a stream
  assert property (@(posedge clk) disable iff (!rst_n)
                   !newest_valid_q
                   || (stream_q[DIR_DL].valid && (stream_q[DIR_DL].slot == newest_slot_q))
                   || (stream_q[DIR_UL].valid && (stream_q[DIR_UL].slot == newest_slot_q)));

  for (genvar i = 0; i < NUM_LATE; i++) begin : g_late_assert
    // No late slot is past the newest slot
    assert property (@(posedge clk) disable iff (!rst_n)
                     !late_q[i].valid
                     || (newest_valid_q && !slot_later(
        late_q[i].slot, newest_slot_q
    )));

    assert property (@(posedge clk) disable iff (!rst_n)
                     !(newest_valid_d && late_d[i].valid
                       && slot_outside(
        newest_slot_d, late_d[i].slot
    )) || (late_alloc && (late_index == 1'(i))));
  end

  // The latest started complete slot stays in its bank
  assert property (@(posedge clk) disable iff (!rst_n)
                   !recent_valid_q || ((bank_i[recent_bank_q].state == BANK_COMPLETE)
                                       && (bank_i[recent_bank_q].slot == recent_slot_q)));

  assert property (@(posedge clk) disable iff (!rst_n)
                   !(newest_valid_d && recent_valid_d
                     && slot_outside(
      newest_slot_d, recent_slot_d
  )) || swap);

  // A swap names the complete bank of the new slot
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(swap && stream_d[req_dir].bank_valid)
                   || (bank_i[stream_d[req_dir].bank].slot == req_slot));

  // A late slot keeps the fallback bank in force
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(declare && recent_kept)
                   || (stream_d[req_dir].bank_valid && (stream_d[req_dir].bank == recent_bank_q)));

  // A symbol is given only a complete bank that stays for it
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(fire_i && answer_bank_valid_o)
                   || ((bank_i[answer_bank_o].state == BANK_COMPLETE)
                       && !release_i[answer_bank_o]));

  // An expiry drops every slot record and leaves no newest slot
  logic records_q;
  logic records_d;

  always_comb begin
    records_q = newest_valid_q || recent_valid_q || (skipped_valid_q != '0);
    records_d = newest_valid_d || recent_valid_d || (skipped_valid_d != '0);
    for (int d = 0; d < NUM_DIR; d++) begin
      records_q |= stream_q[d].valid || stream_q[d].bank_valid;
      records_d |= stream_d[d].valid || stream_d[d].bank_valid;
    end
    for (int i = 0; i < NUM_LATE; i++) begin
      records_q |= late_q[i].valid;
      records_d |= late_d[i].valid;
    end
  end

  slot_expiry :
  assert property (@(posedge clk) disable iff (!rst_n) !expire_i || (!records_d && !fire_i));

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) expire_i |=> !records_q);
`endif
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
