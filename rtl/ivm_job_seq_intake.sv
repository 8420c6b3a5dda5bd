// ============================================================================
// ivm_job_seq_intake.sv
// Descriptor queue and field checks
// ============================================================================

module ivm_job_seq_intake
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG             = CFG_FULL,
    parameter type      desc_push_t     = ivm_pkg::ivm_desc_push_t,
    parameter type      desc_push_rsp_t = ivm_pkg::ivm_desc_push_rsp_t
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  desc_push_t                      desc_push_i,
    output desc_push_rsp_t                  desc_push_rsp_o,
    output desc_push_t                      head_o,
    output logic                            head_fault_o,
    output logic           [DESC_SEQ_W-1:0] head_seq_o,
    input  logic                            head_take_i
);

  // --------------------------------------------------------------------------
  // Queue entry
  // --------------------------------------------------------------------------

  // Reserved words and the destination address are not kept, which holds the
  // queue to about 3 kbit of flops.
  typedef struct packed {
    logic [DESC_SEQ_W-1:0]            seq;
    logic [SYMBOL_CNT_W-1:0]          num_ul_symbols;
    logic [SYMBOL_CNT_W-1:0]          num_dl_symbols;
    logic [MAX_LAYER-1:0][LANE_W-1:0] layer_map;
    logic [REG_TERM_W-1:0]            ul_noise;
    logic [REG_TERM_W-1:0]            dl_reg;
    logic [MAX_NULL-1:0]              null_mask;
    logic [MAX_LAYER-1:0]             own_mask;
    logic [GROUP_W-1:0]               last_group;
    logic [GROUP_W-1:0]               first_group;
    logic                             end_of_slot;
    logic [SLOT_W-1:0]                slot;
  } entry_t;

  localparam int FIFO_LEVEL_W = $clog2(DESC_QUEUE_DEPTH + 1);

  localparam logic [MAX_LAYER-1:0] LAYER_LIMIT = MAX_LAYER'((1 << CFG.NUM_LAYER) - 1);
  localparam logic [GROUP_W-1:0] GROUP_LIMIT = GROUP_W'(CFG.NUM_GROUP);

  // --------------------------------------------------------------------------
  // Push side
  // --------------------------------------------------------------------------

  logic   [DESC_LEVEL_W-1:0] level_q;
  logic   [DESC_LEVEL_W-1:0] level_d;
  logic                      push_ready_q;
  logic   [  DESC_SEQ_W-1:0] push_seq_q;
  logic                      push;
  logic                      fifo_in_ready;
  entry_t                    push_entry;

  always_comb begin
    push_entry                = '0;
    push_entry.seq            = push_seq_q;
    push_entry.slot           = desc_push_i.desc.slot;
    push_entry.end_of_slot    = desc_push_i.desc.end_of_slot;
    push_entry.first_group    = desc_push_i.desc.first_group;
    push_entry.last_group     = desc_push_i.desc.last_group;
    push_entry.own_mask       = desc_push_i.desc.own_mask;
    push_entry.null_mask      = desc_push_i.desc.null_mask;
    push_entry.dl_reg         = desc_push_i.desc.dl_reg;
    push_entry.ul_noise       = desc_push_i.desc.ul_noise;
    push_entry.layer_map      = desc_push_i.desc.layer_map;
    push_entry.num_dl_symbols = desc_push_i.desc.num_dl_symbols;
    push_entry.num_ul_symbols = desc_push_i.desc.num_ul_symbols;
  end

  // The level counts the head register too and is judged before any pop of
  // the same cycle. A refused push is answered and logged by the register file.
  assign push    = desc_push_i.valid && push_ready_q;
  assign level_d = level_q + DESC_LEVEL_W'(push) - DESC_LEVEL_W'(head_take_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q      <= '0;
      push_ready_q <= 1'b1;
      push_seq_q   <= '0;
    end else begin
      level_q      <= level_d;
      push_ready_q <= (level_d < DESC_LEVEL_W'(DESC_QUEUE_DEPTH));
      if (push) begin
        push_seq_q <= push_seq_q + 1'b1;
      end
    end
  end

  always_comb begin
    desc_push_rsp_o       = '0;
    desc_push_rsp_o.ready = push_ready_q;
    desc_push_rsp_o.level = level_q;
  end

  // --------------------------------------------------------------------------
  // Queue
  // --------------------------------------------------------------------------

  logic                      fifo_out_valid;
  logic                      fifo_out_ready;
  entry_t                    fifo_out_data;
  logic   [FIFO_LEVEL_W-1:0] fifo_level;

  ivm_fifo #(
      .data_t(entry_t),
      .DEPTH (DESC_QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (fifo_in_ready),
      .in_data  (push_entry),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .level    (fifo_level)
  );

  // --------------------------------------------------------------------------
  // Field checks
  // --------------------------------------------------------------------------

  function automatic logic lane_clash(logic [MAX_LAYER-1:0] own_mask,
                                      logic [MAX_LAYER-1:0][LANE_W-1:0] layer_map);
    logic [MAX_LAYER-1:0] users;
    logic                 clash;
    clash = 1'b0;
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      for (int u = 0; u < MAX_LAYER; u++) begin
        users[u] = own_mask[u] && (layer_map[u] == LANE_W'(lane));
      end
      clash |= |(users & (users - 1'b1));
    end
    return clash;
  endfunction

  logic fault;

  assign fault = (fifo_out_data.first_group > fifo_out_data.last_group)
      || (fifo_out_data.last_group >= GROUP_LIMIT)
      || (fifo_out_data.own_mask == '0)
      || ((fifo_out_data.own_mask & ~LAYER_LIMIT) != '0)
      || lane_clash(
      fifo_out_data.own_mask, fifo_out_data.layer_map
  );

  // --------------------------------------------------------------------------
  // Head register
  // --------------------------------------------------------------------------

  logic   head_valid_q;
  logic   head_fault_q;
  entry_t head_q;

  // The head refills only when empty, one cycle after a take. This keeps the
  // acceptance decision off the queue pop path at a small cost in rate.
  assign fifo_out_ready = !head_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      head_fault_q <= 1'b0;
      head_q       <= '0;
    end else if (fifo_out_ready) begin
      head_valid_q <= fifo_out_valid;
      head_fault_q <= fault;
      head_q       <= fifo_out_data;
    end else if (head_take_i) begin
      head_valid_q <= 1'b0;
    end
  end

  always_comb begin
    head_o                     = '0;
    head_o.valid               = head_valid_q;
    head_o.desc.slot           = head_q.slot;
    head_o.desc.end_of_slot    = head_q.end_of_slot;
    head_o.desc.first_group    = head_q.first_group;
    head_o.desc.last_group     = head_q.last_group;
    head_o.desc.own_mask       = head_q.own_mask;
    head_o.desc.null_mask      = head_q.null_mask;
    head_o.desc.dl_reg         = head_q.dl_reg;
    head_o.desc.ul_noise       = head_q.ul_noise;
    head_o.desc.layer_map      = head_q.layer_map;
    head_o.desc.num_dl_symbols = head_q.num_dl_symbols;
    head_o.desc.num_ul_symbols = head_q.num_ul_symbols;
  end

  assign head_fault_o = head_fault_q;
  assign head_seq_o   = head_q.seq;

  // --------------------------------------------------------------------------
  // Unused fields
  // --------------------------------------------------------------------------

  logic unused_desc;
  assign unused_desc = ^{
    desc_push_i.desc.reserved_hi,
    desc_push_i.desc.dest_addr,
    desc_push_i.desc.reserved_w7,
    desc_push_i.desc.reserved_w6,
    desc_push_i.desc.reserved_w1,
    desc_push_i.desc.reserved_w0b,
    desc_push_i.desc.reserved_w0a,
    desc_push_i.desc.reserved_w0
  };

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) desc_push_i.valid |-> push_ready_q);

  assert property (@(posedge clk) disable iff (!rst_n) push_ready_q |-> fifo_in_ready);

  assert property (@(posedge clk) disable iff (!rst_n)
                   level_q == DESC_LEVEL_W'(fifo_level) + DESC_LEVEL_W'(head_valid_q));

  assert property (@(posedge clk) disable iff (!rst_n) level_q <= DESC_LEVEL_W'(DESC_QUEUE_DEPTH));

  assert property (@(posedge clk) disable iff (!rst_n) head_take_i |-> head_valid_q);

  // Every push is taken exactly once, in push order
  logic [DESC_SEQ_W-1:0] take_seq_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_seq_q <= '0;
    end else if (head_take_i) begin
      take_seq_q <= take_seq_q + 1'b1;
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) head_valid_q |-> (head_q.seq == take_seq_q));

  assert property (@(posedge clk) disable iff (!rst_n)
                   DESC_SEQ_W'(push_seq_q - take_seq_q) == DESC_SEQ_W'(level_q));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
