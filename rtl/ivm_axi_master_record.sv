// ============================================================================
// ivm_axi_master_record.sv
// Group record and status record sequencing
// ============================================================================

module ivm_axi_master_record
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG            = CFG_FULL,
    parameter type      axim_ctrl_t    = ivm_pkg::ivm_axim_ctrl_t,
    parameter type      bank_ctrl_t    = ivm_pkg::ivm_bank_ctrl_t,
    parameter type      group_done_t   = ivm_pkg::ivm_group_done_t,
    parameter type      record_t       = ivm_pkg::ivm_axim_record_t,
    parameter type      bank_release_t = ivm_pkg::ivm_bank_release_t
) (
    input logic       clk,
    input logic       rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // The ring fields belong to the fetch
    input axim_ctrl_t axim_ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Accepted descriptors in queue order
    input  logic                    entry_valid_i,
    input  logic                    entry_rejected_i,
    input  logic [      SLOT_W-1:0] entry_slot_i,
    input  logic [     GROUP_W-1:0] entry_first_i,
    input  logic [     GROUP_W-1:0] entry_last_i,
    input  logic [  AXI_LINE_W-1:0] entry_line_i,
    input  logic [RING_INDEX_W-1:0] entry_index_i,
    output logic                    entry_pop_o,

    // Rejections reported by the sequencer
    input logic              reject_valid_i,
    input logic [SLOT_W-1:0] reject_slot_i,

    // Banks
    input  bank_ctrl_t    [1:0] bank_ctrl_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the bank of a finished group is read
    input  group_done_t         group_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output bank_release_t       bank_release_o,

    // Failed ring entry
    input  logic                    fail_valid_i,
    input  logic [RING_INDEX_W-1:0] fail_index_i,
    input  logic [             1:0] fail_resp_i,
    output logic                    fail_ack_o,

    // Records to the write channel
    output logic                     group_start_o,
    output logic                     group_bank_o,
    output logic    [    SLOT_W-1:0] group_slot_o,
    output logic    [   GROUP_W-1:0] group_o,
    output logic    [AXI_LINE_W-1:0] group_line_o,
    output logic                     status_start_o,
    output logic    [AXI_LINE_W-1:0] status_line_o,
    output record_t                  status_record_o,

    // Write channel state and responses
    input logic               idle_i,
    input logic               group_busy_i,
    input logic               tag_full_i,
    input logic [        3:0] outstanding_i,
    input logic               burst_start_i,
    input logic               burst_bank_i,
    input logic               response_i,
    input logic               response_status_i,
    input logic               response_bank_i,
    input logic [GROUP_W-1:0] response_group_i,
    input logic               response_group_last_i,
    input logic [        1:0] b_resp_i,

    // Status
    output ivm_err_evt_t        err_o,
    output logic                status_written_o,
    output logic         [31:0] status_count_o,
    output logic                slot_busy_o,
    output logic                status_pending_o,
    output logic                quiet_o
);

  // --------------------------------------------------------------------------
  // Sizes and types
  // --------------------------------------------------------------------------

  localparam int NUM_BANK = 2;
  localparam int SIDE_BEATS = 4;
  localparam int RECORD_BEATS = SIDE_BEATS + 2 * CFG.NUM_LAYER * (CFG.NUM_ANT / WS_ANT_WORD);
  localparam int COUNT_W = GROUP_W + 1;
  localparam int OUTSTANDING_W = $clog2(AXI_WRITE_OUTSTANDING + 1);

  typedef logic [AXI_LINE_W-1:0] line_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [RING_INDEX_W-1:0] index_t;

  // --------------------------------------------------------------------------
  // Per-bank bookkeeping
  // --------------------------------------------------------------------------

  count_t [NUM_BANK-1:0]                    done_count_q;
  count_t [NUM_BANK-1:0]                    used_count_q;
  logic   [NUM_BANK-1:0][OUTSTANDING_W-1:0] bank_outstanding_q;
  logic   [NUM_BANK-1:0]                    failed_q;
  logic   [NUM_BANK-1:0][              1:0] failed_resp_q;
  count_t [NUM_BANK-1:0]                    ok_groups_q;
  logic   [NUM_BANK-1:0]                    complete_seen_q;
  logic   [NUM_BANK-1:0]                    recorded_q;
  index_t [NUM_BANK-1:0]                    first_index_q;
  index_t [NUM_BANK-1:0]                    last_index_q;
  index_t [NUM_BANK-1:0]                    rejected_q;
  logic   [NUM_BANK-1:0]                    reject_bank;
  logic   [NUM_BANK-1:0]                    record_start_bank;

  logic   [NUM_BANK-1:0]                    use_group;
  logic   [NUM_BANK-1:0]                    burst_start_bank;
  logic   [NUM_BANK-1:0]                    burst_done_bank;
  logic   [NUM_BANK-1:0]                    burst_failed_bank;
  logic   [NUM_BANK-1:0]                    group_ok_bank;
  logic   [NUM_BANK-1:0]                    became_complete;

  for (genvar b = 0; b < NUM_BANK; b++) begin : g_bank
    assign became_complete[b] = (bank_ctrl_i[b].state == BANK_COMPLETE) && !complete_seen_q[b];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_count_q[b]       <= '0;
        used_count_q[b]       <= '0;
        bank_outstanding_q[b] <= '0;
        failed_q[b]           <= 1'b0;
        failed_resp_q[b]      <= '0;
        ok_groups_q[b]        <= '0;
        complete_seen_q[b]    <= 1'b0;
        recorded_q[b]         <= 1'b0;
        first_index_q[b]      <= '0;
        last_index_q[b]       <= '0;
        rejected_q[b]         <= '0;
      end else if (bank_ctrl_i[b].clear) begin
        done_count_q[b]    <= '0;
        used_count_q[b]    <= '0;
        failed_q[b]        <= 1'b0;
        failed_resp_q[b]   <= '0;
        ok_groups_q[b]     <= '0;
        complete_seen_q[b] <= 1'b0;
        recorded_q[b]      <= 1'b0;
        first_index_q[b]   <= '0;
        last_index_q[b]    <= '0;
        rejected_q[b]      <= '0;
      end else begin
        if (use_group[b]) begin
          last_index_q[b] <= entry_index_i;
          if (used_count_q[b] == '0) begin
            first_index_q[b] <= entry_index_i;
          end
        end
        if (reject_bank[b]) begin
          rejected_q[b] <= rejected_q[b] + 1'b1;
        end
        if (record_start_bank[b]) begin
          recorded_q[b] <= 1'b1;
        end
        if (group_done_i.valid && (group_done_i.bank == 1'(b))) begin
          done_count_q[b] <= done_count_q[b] + 1'b1;
        end
        if (use_group[b]) begin
          used_count_q[b] <= used_count_q[b] + 1'b1;
        end
        if (burst_start_bank[b] && !burst_done_bank[b]) begin
          bank_outstanding_q[b] <= bank_outstanding_q[b] + 1'b1;
        end else if (!burst_start_bank[b] && burst_done_bank[b]) begin
          bank_outstanding_q[b] <= bank_outstanding_q[b] - 1'b1;
        end
        if (burst_failed_bank[b] && !failed_q[b]) begin
          failed_q[b]      <= 1'b1;
          failed_resp_q[b] <= b_resp_i;
        end
        if (group_ok_bank[b]) begin
          ok_groups_q[b] <= ok_groups_q[b] + 1'b1;
        end
        if (became_complete[b]) begin
          complete_seen_q[b] <= 1'b1;
        end
      end
    end
  end

  // A rejection names a slot. It counts against the bank of that slot until
  // the slot's record is issued, and otherwise goes to the next record.
  logic   reject_lost;
  index_t lost_q;

  for (genvar b = 0; b < NUM_BANK; b++) begin : g_reject
    assign reject_bank[b] = reject_valid_i && (bank_ctrl_i[b].state != BANK_FREE)
                         && (bank_ctrl_i[b].slot == reject_slot_i) && !recorded_q[b];
  end

  assign reject_lost = reject_valid_i && !(|reject_bank);

  // Banks in the order in which they completed, which is slot order
  logic [1:0] order_q;
  logic [1:0] order_count_q;
  logic       order_pop;
  logic       order_head;

  assign order_head = order_q[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_q       <= '0;
      order_count_q <= '0;
    end else begin
      case ({
        (|became_complete), order_pop
      })
        2'b10: begin
          order_q[order_count_q[0]] <= became_complete[1];
          order_count_q             <= order_count_q + 1'b1;
        end
        2'b01: begin
          order_q[0]    <= order_q[1];
          order_count_q <= order_count_q - 1'b1;
        end
        2'b11: begin
          order_q[0] <= (order_count_q == 2'd1) ? became_complete[1] : order_q[1];
          order_q[1] <= became_complete[1];
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Descriptor walk and status record state
  // --------------------------------------------------------------------------

  // Descriptor walk
  logic                      entry_open_q;
  logic   [     GROUP_W-1:0] entry_group_q;
  line_t                     entry_line_q;

  // Status record
  logic                      status_pending_q;
  logic                      status_fetch_q;
  logic                      status_bank_q;
  logic   [      SLOT_W-1:0] status_slot_q;
  logic   [             1:0] status_code_q;
  count_t                    status_groups_q;
  logic   [RING_INDEX_W-1:0] status_index_field_q;
  logic   [             1:0] status_resp_q;
  logic   [            31:0] status_count_q;
  index_t                    status_first_q;
  index_t                    status_last_q;
  index_t                    status_rejected_q;
  index_t                    status_lost_q;
  logic                      status_phase_q;
  logic   [RING_INDEX_W-1:0] status_slot_index_q;
  logic   [RING_INDEX_W-1:0] status_slot_index_d;
  line_t                     status_line_q;

  // --------------------------------------------------------------------------
  // Next group of the accepted descriptors
  // --------------------------------------------------------------------------

  logic   [    NUM_BANK-1:0] bank_hit;
  logic                      entry_bank;
  logic                      group_ready;
  logic   [     GROUP_W-1:0] next_group;
  line_t                     next_line;

  for (genvar b = 0; b < NUM_BANK; b++) begin : g_hit
    assign bank_hit[b] = (bank_ctrl_i[b].state != BANK_FREE) && (bank_ctrl_i[b].slot == entry_slot_i);
  end

  assign entry_bank = bank_hit[1];
  assign group_ready = entry_valid_i && !entry_rejected_i && (|bank_hit)
                    && (done_count_q[entry_bank] != used_count_q[entry_bank]);
  assign next_group = entry_open_q ? entry_group_q : entry_first_i;
  assign next_line = entry_open_q ? entry_line_q : entry_line_i;

  // --------------------------------------------------------------------------
  // Status record choice
  // --------------------------------------------------------------------------

  logic bank_status_ready;
  logic start_status_bank;
  logic start_status_fetch;
  logic start_group;
  logic skip_entry;

  assign bank_status_ready = (order_count_q != '0)
      && (used_count_q[order_head] == done_count_q[order_head])
      && (bank_outstanding_q[order_head] == '0);

  // A stop lets the record in progress finish and starts nothing after it
  logic walk_idle;

  assign walk_idle = idle_i && !axim_ctrl_i.stop;

  assign start_status_bank = walk_idle && !status_pending_q && !tag_full_i && bank_status_ready;
  assign start_status_fetch = walk_idle && !status_pending_q && !tag_full_i
                           && !bank_status_ready && fail_valid_i;
  assign start_group = walk_idle && !start_status_bank && !start_status_fetch && group_ready;
  assign skip_entry = idle_i && entry_valid_i && entry_rejected_i;

  assign order_pop = start_status_bank;

  always_comb begin
    record_start_bank             = '0;
    record_start_bank[order_head] = start_status_bank;
  end

  assign entry_pop_o = skip_entry || (start_group && (next_group == entry_last_i));

  always_comb begin
    use_group             = '0;
    use_group[entry_bank] = start_group;
  end

  // --------------------------------------------------------------------------
  // Descriptor walk registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_open_q  <= 1'b0;
      entry_group_q <= '0;
      entry_line_q  <= '0;
    end else if (start_group) begin
      entry_open_q  <= (next_group != entry_last_i);
      entry_group_q <= next_group + 1'b1;
      entry_line_q  <= next_line + line_t'(RECORD_BEATS);
    end
  end

  // A group of a failed slot is walked past without a record
  assign group_start_o  = start_group && !failed_q[entry_bank];
  assign group_bank_o   = entry_bank;
  assign group_slot_o   = entry_slot_i;
  assign group_o        = next_group;
  assign group_line_o   = next_line;
  assign status_start_o = start_status_bank || start_status_fetch;
  assign status_line_o  = status_line_q;

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------

  logic response_error;

  assign response_error = b_resp_i[1];

  always_comb begin
    burst_start_bank               = '0;
    burst_done_bank                = '0;
    burst_failed_bank              = '0;
    group_ok_bank                  = '0;
    burst_start_bank[burst_bank_i] = burst_start_i;
    if (response_i && !response_status_i) begin
      burst_done_bank[response_bank_i] = 1'b1;
      burst_failed_bank[response_bank_i] = response_error;
      group_ok_bank[response_bank_i]     = !response_error && response_group_last_i
                                      && !failed_q[response_bank_i];
    end
  end

  ivm_err_evt_t err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else begin
      err_q       <= '0;
      err_q.valid <= response_i && response_error;
      err_q.code  <= ERR_AXI;
      err_q.slot  <= response_status_i ? status_slot_q : bank_ctrl_i[response_bank_i].slot;
      err_q.group <= response_status_i ? AXIM_GROUP_STATUS : response_group_i;
    end
  end

  assign err_o = err_q;
  // --------------------------------------------------------------------------
  // Status records
  // --------------------------------------------------------------------------

  logic status_response;

  assign status_response = response_i && response_status_i;

  logic status_wrap;

  assign status_wrap = (status_slot_index_q + 1'b1 >= axim_ctrl_i.status_size);

  always_comb begin
    status_slot_index_d = status_slot_index_q;
    if (axim_ctrl_i.status_reset) begin
      status_slot_index_d = '0;
    end else if (status_response) begin
      status_slot_index_d = status_wrap ? '0 : status_slot_index_q + 1'b1;
    end
  end

  // Both candidate lines are summed from registers and the write response
  // only selects one, because the response arrives late in the cycle from
  // the port. A wrap selects the base afterwards. The index only advances to
  // a value below STATUS_SIZE, so it never reaches all ones and the step line
  // is the line of the increment above.
  line_t status_line_stay;
  line_t status_line_step;
  line_t status_line_d;

  assign status_line_stay = axim_ctrl_i.status_base + line_t'(status_slot_index_q);
  assign status_line_step = axim_ctrl_i.status_base + line_t'(status_slot_index_q) + line_t'(1);

  always_comb begin
    status_line_d = status_response ? status_line_step : status_line_stay;
    if (axim_ctrl_i.status_reset || (status_response && status_wrap)) begin
      status_line_d = axim_ctrl_i.status_base;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_pending_q     <= 1'b0;
      status_fetch_q       <= 1'b0;
      status_bank_q        <= 1'b0;
      status_slot_q        <= '0;
      status_code_q        <= '0;
      status_groups_q      <= '0;
      status_index_field_q <= '0;
      status_resp_q        <= '0;
      status_count_q       <= '0;
      status_first_q       <= '0;
      status_last_q        <= '0;
      status_rejected_q    <= '0;
      status_lost_q        <= '0;
      lost_q               <= '0;
      status_phase_q       <= 1'b1;
      status_slot_index_q  <= '0;
      status_line_q        <= '0;
    end else begin
      status_slot_index_q <= status_slot_index_d;
      status_line_q       <= status_line_d;

      if (start_status_bank) begin
        status_pending_q <= 1'b1;
        status_fetch_q <= 1'b0;
        status_bank_q <= order_head;
        status_slot_q <= bank_ctrl_i[order_head].slot;
        status_code_q        <= failed_q[order_head] ? AXIM_STATUS_WRITE_FAIL
                              : (rejected_q[order_head] != '0) ? AXIM_STATUS_INCOMPLETE
                              : AXIM_STATUS_OK;
        status_groups_q <= ok_groups_q[order_head];
        status_index_field_q <= '0;
        status_resp_q <= failed_resp_q[order_head];
        status_first_q <= first_index_q[order_head];
        status_last_q <= last_index_q[order_head];
        status_rejected_q <= rejected_q[order_head];
      end else if (start_status_fetch) begin
        status_pending_q     <= 1'b1;
        status_fetch_q       <= 1'b1;
        status_slot_q        <= '0;
        status_code_q        <= AXIM_STATUS_FETCH_FAIL;
        status_groups_q      <= '0;
        status_index_field_q <= fail_index_i;
        status_resp_q        <= fail_resp_i;
        status_first_q       <= '0;
        status_last_q        <= '0;
        status_rejected_q    <= '0;
      end else if (status_response) begin
        status_pending_q <= 1'b0;
      end

      // Rejections of no bank go to the next record issued
      if (start_status_bank || start_status_fetch) begin
        status_lost_q <= lost_q;
        lost_q        <= index_t'(reject_lost);
      end else if (reject_lost) begin
        lost_q <= lost_q + 1'b1;
      end

      if (axim_ctrl_i.status_reset) begin
        status_count_q <= '0;
      end else if (status_response) begin
        status_count_q <= status_count_q + 1'b1;
      end

      // Phase starts at one so that a cleared status area reads as unwritten
      if (axim_ctrl_i.status_reset) begin
        status_phase_q <= 1'b1;
      end else if (status_response && status_wrap) begin
        status_phase_q <= !status_phase_q;
      end
    end
  end

  logic          status_written_q;
  bank_release_t release_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_written_q <= 1'b0;
      release_q        <= '0;
    end else begin
      status_written_q <= status_response;
      release_q        <= '0;
      release_q.valid  <= status_response && !status_fetch_q;
      release_q.bank   <= status_bank_q;
    end
  end

  assign bank_release_o = release_q;
  // Released in the response cycle, so the entry is never reported twice
  assign fail_ack_o = status_response && status_fetch_q;
  assign status_written_o = status_written_q;
  assign status_count_o = status_count_q;
  assign status_pending_o = status_pending_q;
  assign quiet_o = axim_ctrl_i.stop && idle_i && (outstanding_i == '0);
  assign slot_busy_o      = group_busy_i || (order_count_q != '0)
                         || (done_count_q[0] != used_count_q[0])
                         || (done_count_q[1] != used_count_q[1]);

  // --------------------------------------------------------------------------
  // Status record fields
  // --------------------------------------------------------------------------

  always_comb begin
    status_record_o             = '0;
    status_record_o.phase       = status_phase_q;
    status_record_o.slot        = status_slot_q;
    status_record_o.status      = status_code_q;
    status_record_o.groups      = status_groups_q;
    status_record_o.number      = status_count_q;
    status_record_o.ring_index  = status_index_field_q;
    status_record_o.resp        = status_resp_q;
    status_record_o.first_index = status_first_q;
    status_record_o.last_index  = status_last_q;
    status_record_o.rejected    = status_rejected_q;
    status_record_o.lost        = status_lost_q;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  // The engine's writes land only in a writing bank of their own slot
  assert property (@(posedge clk) disable iff (!rst_n)
                   group_done_i.valid |-> (bank_ctrl_i[group_done_i.bank].state == BANK_WRITING)
                                       && (bank_ctrl_i[group_done_i.bank].slot == group_done_i.slot));

  for (genvar b = 0; b < NUM_BANK; b++) begin : g_bank_assert
    assert property (@(posedge clk) disable iff (!rst_n) used_count_q[b] <= done_count_q[b]);
    assert property (@(posedge clk) disable iff (!rst_n)
                     bank_ctrl_i[b].clear |-> (bank_outstanding_q[b] == '0));
  end

  assert property (@(posedge clk) disable iff (!rst_n) !(became_complete[0] && became_complete[1]));
  assert property (@(posedge clk) disable iff (!rst_n) order_count_q <= 2'd2);

  // A record starts only while the write channel is idle, one at a time
  assert property (@(posedge clk) disable iff (!rst_n) group_start_o |-> idle_i && !status_start_o);
  assert property (@(posedge clk) disable iff (!rst_n) status_start_o |-> idle_i && !tag_full_i);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
