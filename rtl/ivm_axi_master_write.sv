// ============================================================================
// ivm_axi_master_write.sv
// Group record and status record write-out
// ============================================================================

module ivm_axi_master_write
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG            = CFG_FULL,
    parameter type      axim_ctrl_t    = ivm_pkg::ivm_axim_ctrl_t,
    parameter type      axi_addr_t     = ivm_pkg::ivm_axi_addr_t,
    parameter type      axi_wdata_t    = ivm_pkg::ivm_axi_wdata_t,
    parameter type      bank_ctrl_t    = ivm_pkg::ivm_bank_ctrl_t,
    parameter type      group_done_t   = ivm_pkg::ivm_group_done_t,
    parameter type      ws_wr_t        = ivm_pkg::ivm_ws_wr_t,
    parameter type      side_wr_t      = ivm_pkg::ivm_side_wr_t,
    parameter type      ws_rd_req_t    = ivm_pkg::ivm_ws_rd_req_t,
    parameter type      ws_rd_rsp_t    = ivm_pkg::ivm_ws_rd_rsp_t,
    parameter type      side_rd_req_t  = ivm_pkg::ivm_side_rd_req_t,
    parameter type      side_rd_rsp_t  = ivm_pkg::ivm_side_rd_rsp_t,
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

    // Weight store
    input  bank_ctrl_t    [1:0] bank_ctrl_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only bank, direction, group and gain fields of the engine's writes are read
    input  group_done_t         group_done_i,
    input  ws_wr_t              ws_wr_i,
    input  side_wr_t            side_wr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ws_rd_req_t          ws_rd_req_o,
    input  ws_rd_rsp_t          ws_rd_rsp_i,
    output side_rd_req_t        side_rd_req_o,
    input  side_rd_rsp_t        side_rd_rsp_i,
    output bank_release_t       bank_release_o,

    // Failed ring entry
    input  logic                    fail_valid_i,
    input  logic [RING_INDEX_W-1:0] fail_index_i,
    input  logic [             1:0] fail_resp_i,
    output logic                    fail_ack_o,

    // Write channels
    output logic             aw_valid_o,
    output axi_addr_t        aw_o,
    input  logic             aw_ready_i,
    output logic             w_valid_o,
    output axi_wdata_t       w_o,
    input  logic             w_ready_i,
    input  logic             b_valid_i,
    input  logic       [1:0] b_resp_i,
    output logic             b_ready_o,

    // Status
    output ivm_err_evt_t        err_o,
    output logic                status_written_o,
    output logic         [31:0] status_count_o,
    output logic         [ 3:0] outstanding_o,
    output logic                slot_busy_o,
    output logic                status_pending_o,
    output logic                quiet_o
);

  // --------------------------------------------------------------------------
  // Record geometry
  // --------------------------------------------------------------------------

  localparam int NUM_BANK = 2;
  localparam int QUARTERS = CFG.NUM_ANT / WS_ANT_WORD;
  localparam int DIR_BEATS = CFG.NUM_LAYER * QUARTERS;
  localparam int SIDE_BEATS = 4;
  localparam int RECORD_BEATS = SIDE_BEATS + 2 * DIR_BEATS;
  localparam int BEAT_W = $clog2(RECORD_BEATS + 1);
  localparam int BURST_W = $clog2(AXI_WRITE_BURST + 1);
  localparam int PAGE_W = $clog2(AXI_PAGE_BEATS + 1);
  localparam int COUNT_W = GROUP_W + 1;
  localparam int OUTSTANDING_W = $clog2(AXI_WRITE_OUTSTANDING + 1);
  localparam int W_DEPTH = 4;
  localparam int W_LEVEL_W = $clog2(W_DEPTH + 1);

  typedef logic [AXI_LINE_W-1:0] line_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [RING_INDEX_W-1:0] index_t;

  typedef enum logic [1:0] {
    MODE_IDLE   = 2'd0,
    MODE_GROUP  = 2'd1,
    MODE_STATUS = 2'd2
  } mode_e;

  typedef struct packed {
    logic               status;
    logic               bank;
    logic [GROUP_W-1:0] group;
    logic               group_last;
  } tag_t;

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
  // Write-out state
  // --------------------------------------------------------------------------

  mode_e                     mode_q;
  logic                      cur_bank_q;
  logic   [      SLOT_W-1:0] cur_slot_q;
  logic   [     GROUP_W-1:0] cur_group_q;
  line_t                     line_q;
  logic   [      BEAT_W-1:0] beat_q;
  logic   [     BURST_W-1:0] burst_left_q;
  logic                      weight_dir_q;
  logic   [     LAYER_W-1:0] weight_layer_q;
  logic   [WS_QUARTER_W-1:0] weight_quarter_q;

  // Descriptor walk
  logic                      entry_open_q;
  logic   [     GROUP_W-1:0] entry_group_q;
  line_t                     entry_line_q;

  // Side fields of the current record, captured from the side read
  logic                      record_muted;
  logic   [       LAYER_W:0] record_layers;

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

  logic tag_full;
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

  assign walk_idle = (mode_q == MODE_IDLE) && !axim_ctrl_i.stop;

  assign start_status_bank = walk_idle && !status_pending_q && !tag_full && bank_status_ready;
  assign start_status_fetch = walk_idle && !status_pending_q && !tag_full
                           && !bank_status_ready && fail_valid_i;
  assign start_group = walk_idle && !start_status_bank && !start_status_fetch && group_ready;
  assign skip_entry = (mode_q == MODE_IDLE) && entry_valid_i && entry_rejected_i;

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
  // Beat issue
  // --------------------------------------------------------------------------

  logic           [W_LEVEL_W-1:0] w_level;
  ivm_axim_beat_t                 stage1_q;
  ivm_axim_beat_t                 stage2_q;
  logic           [  W_LEVEL_W:0] w_committed;
  logic                           w_room;

  assign w_committed = (W_LEVEL_W + 1)'(w_level) + (W_LEVEL_W + 1)'(stage1_q.valid)
                     + (W_LEVEL_W + 1)'(stage2_q.valid);
  assign w_room = w_committed < (W_LEVEL_W + 1)'(W_DEPTH);

  ivm_axim_beat_e beat_kind;
  logic           beat_read;
  logic           layer_active;
  logic           read_conflict;

  assign layer_active = !record_muted && ((LAYER_W + 1)'(weight_layer_q) < record_layers);

  always_comb begin
    beat_kind = BEAT_WEIGHT;
    beat_read = layer_active;
    if (mode_q == MODE_STATUS) begin
      beat_kind = BEAT_STATUS;
      beat_read = 1'b0;
    end else begin
      case (beat_q)
        BEAT_W'(0): begin
          beat_kind = BEAT_SIDE;
          beat_read = 1'b1;
        end
        BEAT_W'(1): begin
          beat_kind = BEAT_GAIN;
          beat_read = 1'b1;
        end
        BEAT_W'(2): begin
          beat_kind = BEAT_ERROR;
          beat_read = 1'b0;
        end
        BEAT_W'(3): begin
          beat_kind = BEAT_ZERO;
          beat_read = 1'b0;
        end
        default: ;
      endcase
    end
  end

  // The weight and side macros are single-port and the engine's writes take
  // the port, so a read waits out any cycle in which the engine writes its macro
  always_comb begin
    read_conflict = 1'b0;
    if (beat_kind == BEAT_SIDE) begin
      read_conflict = side_wr_i.valid && (side_wr_i.bank == cur_bank_q);
    end else if ((beat_kind == BEAT_WEIGHT) && beat_read) begin
      read_conflict = ws_wr_i.valid && (ws_wr_i.bank == cur_bank_q)
                   && (ws_wr_i.dir == ivm_dir_e'(weight_dir_q));
    end
  end

  // Burst length at a burst start
  logic [BURST_W-1:0] burst_beats;
  logic [ BEAT_W-1:0] record_left;
  logic [ PAGE_W-1:0] page_left;

  assign record_left = BEAT_W'(RECORD_BEATS) - beat_q;
  assign page_left   = PAGE_W'(AXI_PAGE_BEATS) - PAGE_W'(line_q[$clog2(AXI_PAGE_BEATS)-1:0]);

  always_comb begin
    burst_beats = BURST_W'(AXI_WRITE_BURST);
    if (mode_q == MODE_STATUS) begin
      burst_beats = BURST_W'(1);
    end
    if (32'(record_left) < 32'(burst_beats)) begin
      burst_beats = BURST_W'(record_left);
    end
    if (32'(page_left) < 32'(burst_beats)) begin
      burst_beats = BURST_W'(page_left);
    end
  end

  logic               burst_start;
  logic               aw_room;
  logic               issue;
  logic               issue_last;
  logic               record_end;
  logic [BURST_W-1:0] burst_left_next;

  assign burst_start = (mode_q != MODE_IDLE) && (burst_left_q == '0);
  assign issue = (mode_q != MODE_IDLE) && w_room && !read_conflict
              && (!burst_start || (!tag_full && aw_room));
  assign burst_left_next = (burst_start ? burst_beats : burst_left_q) - 1'b1;
  assign issue_last = (burst_left_next == '0);
  assign record_end = (mode_q == MODE_STATUS) || (beat_q == BEAT_W'(RECORD_BEATS - 1));

  // --------------------------------------------------------------------------
  // Walk registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_q           <= MODE_IDLE;
      cur_bank_q       <= 1'b0;
      cur_slot_q       <= '0;
      cur_group_q      <= '0;
      line_q           <= '0;
      beat_q           <= '0;
      burst_left_q     <= '0;
      weight_dir_q     <= 1'b0;
      weight_layer_q   <= '0;
      weight_quarter_q <= '0;
      entry_open_q     <= 1'b0;
      entry_group_q    <= '0;
      entry_line_q     <= '0;
    end else begin
      // Descriptor walk
      if (start_group) begin
        entry_open_q  <= (next_group != entry_last_i);
        entry_group_q <= next_group + 1'b1;
        entry_line_q  <= next_line + line_t'(RECORD_BEATS);
      end

      // Record or status start
      if (start_group && !failed_q[entry_bank]) begin
        mode_q      <= MODE_GROUP;
        cur_bank_q  <= entry_bank;
        cur_slot_q  <= entry_slot_i;
        cur_group_q <= next_group;
        line_q      <= next_line;
      end else if (start_status_bank || start_status_fetch) begin
        mode_q <= MODE_STATUS;
        line_q <= status_line_q;
      end else if (issue) begin
        line_q       <= line_q + 1'b1;
        burst_left_q <= burst_left_next;
        if (record_end) begin
          mode_q <= MODE_IDLE;
        end
      end

      if ((mode_q == MODE_IDLE)) begin
        beat_q           <= '0;
        burst_left_q     <= '0;
        weight_dir_q     <= 1'b0;
        weight_layer_q   <= '0;
        weight_quarter_q <= '0;
      end else if (issue && (mode_q == MODE_GROUP)) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q >= BEAT_W'(SIDE_BEATS)) begin
          if (weight_quarter_q == WS_QUARTER_W'(QUARTERS - 1)) begin
            weight_quarter_q <= '0;
            if (weight_layer_q == LAYER_W'(CFG.NUM_LAYER - 1)) begin
              weight_layer_q <= '0;
              weight_dir_q   <= 1'b1;
            end else begin
              weight_layer_q <= weight_layer_q + 1'b1;
            end
          end else begin
            weight_quarter_q <= weight_quarter_q + 1'b1;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reads
  // --------------------------------------------------------------------------

  logic do_read;

  assign do_read = issue && beat_read;

  always_comb begin
    ws_rd_req_o         = '0;
    ws_rd_req_o.valid   = do_read && (beat_kind == BEAT_WEIGHT);
    ws_rd_req_o.bank    = cur_bank_q;
    ws_rd_req_o.dir     = ivm_dir_e'(weight_dir_q);
    ws_rd_req_o.group   = cur_group_q;
    ws_rd_req_o.layer   = weight_layer_q;
    ws_rd_req_o.quarter = weight_quarter_q;

    side_rd_req_o       = '0;
    side_rd_req_o.valid = do_read && (beat_kind == BEAT_SIDE);
    side_rd_req_o.bank  = cur_bank_q;
    side_rd_req_o.group = cur_group_q;
  end

  logic gain_read;

  assign gain_read = do_read && (beat_kind == BEAT_GAIN);

  // --------------------------------------------------------------------------
  // Beat pipeline, matched to the read latency of the weight store
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage1_q <= '0;
      stage2_q <= '0;
    end else begin
      stage1_q.valid <= issue;
      stage1_q.kind  <= beat_kind;
      stage1_q.read  <= beat_read;
      stage1_q.last  <= issue_last;
      stage2_q       <= stage1_q;
    end
  end

  // --------------------------------------------------------------------------
  // Beat data
  // --------------------------------------------------------------------------

  ivm_axim_record_t status_record;

  always_comb begin
    status_record             = '0;
    status_record.phase       = status_phase_q;
    status_record.slot        = status_slot_q;
    status_record.status      = status_code_q;
    status_record.groups      = status_groups_q;
    status_record.number      = status_count_q;
    status_record.ring_index  = status_index_field_q;
    status_record.resp        = status_resp_q;
    status_record.first_index = status_first_q;
    status_record.last_index  = status_last_q;
    status_record.rejected    = status_rejected_q;
    status_record.lost        = status_lost_q;
  end

  ivm_axi_master_pack #(
      .CFG          (CFG),
      .axi_wdata_t  (axi_wdata_t),
      .beat_t       (ivm_axim_beat_t),
      .record_t     (ivm_axim_record_t),
      .side_wr_t    (side_wr_t),
      .ws_rd_rsp_t  (ws_rd_rsp_t),
      .side_rd_rsp_t(side_rd_rsp_t),
      .W_DEPTH      (W_DEPTH)
  ) u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .side_wr_i    (side_wr_i),
      .gain_read_i  (gain_read),
      .gain_bank_i  (cur_bank_q),
      .gain_group_i (cur_group_q),
      .beat_i       (stage2_q),
      .slot_i       (cur_slot_q),
      .group_i      (cur_group_q),
      .record_i     (status_record),
      .ws_rd_rsp_i  (ws_rd_rsp_i),
      .side_rd_rsp_i(side_rd_rsp_i),
      .muted_o      (record_muted),
      .layers_o     (record_layers),
      .w_valid_o    (w_valid_o),
      .w_o          (w_o),
      .w_ready_i    (w_ready_i),
      .w_level_o    (w_level)
  );

  // --------------------------------------------------------------------------
  // Write address and response queues
  // --------------------------------------------------------------------------

  axi_addr_t       aw_in;
  logic            aw_push;
  logic      [1:0] aw_level;

  assign aw_push = issue && burst_start;
  assign aw_room = (aw_level < 2'd2);

  always_comb begin
    aw_in       = '0;
    aw_in.addr  = {line_q, AXI_BEAT_SHIFT'(0)};
    aw_in.len   = AXI_LEN_W'(burst_beats - 1'b1);
    aw_in.size  = 3'(AXI_BEAT_SHIFT);
    aw_in.burst = AXI_BURST_INCR;
    // Non-bufferable, so a write response comes from the final destination
    aw_in.cache = AXI_CACHE_WRITE;
  end

  logic aw_in_ready;

  ivm_fifo #(
      .data_t(axi_addr_t),
      .DEPTH (2)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_push),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(aw_valid_o),
      .out_ready(aw_ready_i),
      .out_data (aw_o),
      .level    (aw_level)
  );

  // One tag per burst from its address to its response. The tag queue level
  // is the outstanding count, and every ID is zero, so responses come in order.
  tag_t                     tag_in;
  tag_t                     tag_head;
  logic                     tag_valid;
  logic                     tag_in_ready;
  logic [OUTSTANDING_W-1:0] tag_level;
  logic                     response;

  always_comb begin
    tag_in            = '0;
    tag_in.status     = (mode_q == MODE_STATUS);
    tag_in.bank       = cur_bank_q;
    tag_in.group      = cur_group_q;
    tag_in.group_last = (32'(beat_q) + 32'(burst_beats) == RECORD_BEATS);
  end

  ivm_fifo #(
      .data_t(tag_t),
      .DEPTH (AXI_WRITE_OUTSTANDING)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_push),
      .in_ready (tag_in_ready),
      .in_data  (tag_in),
      .out_valid(tag_valid),
      .out_ready(b_valid_i),
      .out_data (tag_head),
      .level    (tag_level)
  );

  assign tag_full  = (tag_level == OUTSTANDING_W'(AXI_WRITE_OUTSTANDING));
  assign b_ready_o = tag_valid;
  assign response  = b_valid_i && tag_valid;

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------

  logic response_error;

  assign response_error = b_resp_i[1];

  always_comb begin
    burst_start_bank             = '0;
    burst_done_bank              = '0;
    burst_failed_bank            = '0;
    group_ok_bank                = '0;
    burst_start_bank[cur_bank_q] = aw_push && (mode_q == MODE_GROUP);
    if (response && !tag_head.status) begin
      burst_done_bank[tag_head.bank] = 1'b1;
      burst_failed_bank[tag_head.bank] = response_error;
      group_ok_bank[tag_head.bank]     = !response_error && tag_head.group_last
                                      && !failed_q[tag_head.bank];
    end
  end

  ivm_err_evt_t err_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_q <= '0;
    end else begin
      err_q       <= '0;
      err_q.valid <= response && response_error;
      err_q.code  <= ERR_AXI;
      err_q.slot  <= tag_head.status ? status_slot_q : bank_ctrl_i[tag_head.bank].slot;
      err_q.group <= tag_head.status ? AXIM_GROUP_STATUS : tag_head.group;
    end
  end

  assign err_o = err_q;

  // --------------------------------------------------------------------------
  // Status records
  // --------------------------------------------------------------------------

  logic status_response;

  assign status_response = response && tag_head.status;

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
      status_line_q       <= axim_ctrl_i.status_base + line_t'(status_slot_index_d);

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
  assign outstanding_o = 4'(tag_level);
  assign status_pending_o = status_pending_q;
  assign quiet_o = axim_ctrl_i.stop && (mode_q == MODE_IDLE) && (tag_level == '0);
  assign slot_busy_o      = (mode_q == MODE_GROUP) || (order_count_q != '0)
                         || (done_count_q[0] != used_count_q[0])
                         || (done_count_q[1] != used_count_q[1]);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (RECORD_BEATS >= SIDE_BEATS + 4)
    else $error("ivm_axi_master_write: records shorter than the read pipeline");
  end

  assert property (@(posedge clk) disable iff (!rst_n) aw_push |-> aw_in_ready && tag_in_ready);
  assert property (@(posedge clk) disable iff (!rst_n) b_valid_i |-> tag_valid);

  assert property (@(posedge clk) disable iff (!rst_n)
                   aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));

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
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
