// ============================================================================
// ivm_axi_master_fetch.sv
// Descriptor ring reads into the job queue
// ============================================================================

module ivm_axi_master_fetch
  import ivm_pkg::*;
#(
    parameter  type axim_ctrl_t     = ivm_pkg::ivm_axim_ctrl_t,
    parameter  type axi_addr_t      = ivm_pkg::ivm_axi_addr_t,
    parameter  type desc_push_t     = ivm_pkg::ivm_desc_push_t,
    parameter  type desc_push_rsp_t = ivm_pkg::ivm_desc_push_rsp_t,
    localparam int  TRACK_W         = $clog2(DESC_TRACK_DEPTH + 1)
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     enable_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // The status area fields belong to the write-out
    input axim_ctrl_t               axim_ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       [TRACK_W-1:0] track_room_i,

    // Read channels
    output logic                       ar_valid_o,
    output axi_addr_t                  ar_o,
    input  logic                       ar_ready_i,
    input  logic                       r_valid_i,
    output logic                       r_ready_o,
    input  logic      [AXI_DATA_W-1:0] r_data_i,
    input  logic      [           1:0] r_resp_i,
    input  logic                       r_last_i,

    // Descriptor queue
    output desc_push_t     desc_push_o,
    input  desc_push_rsp_t desc_push_rsp_i,

    // Failed entry, held until its status record is answered
    output logic                    fail_valid_o,
    output logic [RING_INDEX_W-1:0] fail_index_o,
    output logic [             1:0] fail_resp_o,
    input  logic                    fail_ack_i,

    output logic [RING_INDEX_W-1:0] ring_cons_o,
    output logic                    busy_o
);

  typedef logic [RING_INDEX_W-1:0] index_t;
  typedef logic [AXI_LINE_W-1:0] line_t;

  localparam int PAGE_W = $clog2(AXI_PAGE_BEATS + 1);
  localparam int BURST_W = $clog2(AXI_READ_BURST + 1);

  // --------------------------------------------------------------------------
  // Ring position
  // --------------------------------------------------------------------------

  index_t cons_q;
  index_t cons_d;
  index_t cons_step;
  line_t  line_q;
  logic   beat_taken;
  logic   ring_ok;

  assign beat_taken = r_valid_i && r_ready_o;
  assign ring_ok = (axim_ctrl_i.ring_size != '0) && (axim_ctrl_i.ring_prod < axim_ctrl_i.ring_size);
  assign cons_step = (cons_q + 1'b1 == axim_ctrl_i.ring_size) ? '0 : cons_q + 1'b1;

  always_comb begin
    cons_d = cons_q;
    if (axim_ctrl_i.ring_reset) begin
      cons_d = '0;
    end else if (beat_taken) begin
      cons_d = cons_step;
    end
  end

  // The entry address is added from the registered index, so it trails the
  // index by one cycle after a beat and the read handshake stays off the
  // 58-bit adder. A burst starts no earlier than two cycles after its last
  // beat (settle_q), when the address has caught up.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cons_q <= '0;
      line_q <= '0;
    end else begin
      cons_q <= cons_d;
      if (axim_ctrl_i.ring_reset) begin
        line_q <= axim_ctrl_i.ring_base;
      end else begin
        line_q <= axim_ctrl_i.ring_base + line_t'(cons_q);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Burst length
  // --------------------------------------------------------------------------

  index_t                  ring_avail;
  logic   [    PAGE_W-1:0] page_left;
  logic   [DESC_LEVEL_W:0] queue_room;
  logic   [   BURST_W-1:0] burst_beats;

  assign ring_avail = (axim_ctrl_i.ring_prod > cons_q) ? axim_ctrl_i.ring_prod - cons_q
                                                        : axim_ctrl_i.ring_size - cons_q;
  assign page_left = PAGE_W'(AXI_PAGE_BEATS) - PAGE_W'(line_q[$clog2(AXI_PAGE_BEATS)-1:0]);
  assign queue_room = (DESC_LEVEL_W + 1)'(DESC_QUEUE_DEPTH)
                    - (DESC_LEVEL_W + 1)'(desc_push_rsp_i.level);

  always_comb begin
    burst_beats = BURST_W'(AXI_READ_BURST);
    if (ring_avail < index_t'(burst_beats)) begin
      burst_beats = BURST_W'(ring_avail);
    end
    if (page_left < PAGE_W'(burst_beats)) begin
      burst_beats = BURST_W'(page_left);
    end
    if (queue_room < (DESC_LEVEL_W + 1)'(burst_beats)) begin
      burst_beats = BURST_W'(queue_room);
    end
    if (track_room_i < TRACK_W'(burst_beats)) begin
      burst_beats = BURST_W'(track_room_i);
    end
  end

  // --------------------------------------------------------------------------
  // Read burst
  // --------------------------------------------------------------------------

  logic      busy_q;
  logic      ar_valid_q;
  axi_addr_t ar_q;
  logic      start;

  // A fresh burst waits one cycle after the last, so the queue level and the
  // entry address already count every descriptor taken
  logic      settle_q;

  assign start = enable_i && !axim_ctrl_i.stop && ring_ok && !busy_q && !settle_q && !fail_valid_o
              && !axim_ctrl_i.ring_reset && (axim_ctrl_i.ring_prod != cons_q)
              && (burst_beats != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      ar_valid_q <= 1'b0;
      settle_q   <= 1'b0;
    end else begin
      settle_q <= beat_taken && r_last_i;
      if (start) begin
        busy_q     <= 1'b1;
        ar_valid_q <= 1'b1;
      end else begin
        if (ar_valid_q && ar_ready_i) begin
          ar_valid_q <= 1'b0;
        end
        if (beat_taken && r_last_i) begin
          busy_q <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      ar_q       <= '0;
      ar_q.addr  <= {line_q, AXI_BEAT_SHIFT'(0)};
      ar_q.len   <= AXI_LEN_W'(burst_beats - 1'b1);
      ar_q.size  <= 3'(AXI_BEAT_SHIFT);
      ar_q.burst <= AXI_BURST_INCR;
      ar_q.cache <= AXI_CACHE_BUF;
    end
  end

  assign ar_valid_o = ar_valid_q;
  assign ar_o       = ar_q;

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

  // Room in the queue was reserved for the whole burst, so the data is always
  // taken. Holding it for a failure record would deadlock a slave that answers
  // in arrival order, because that record is a write issued after the read.
  assign r_ready_o  = busy_q;

  logic entry_error;

  assign entry_error = r_resp_i[1];

  always_comb begin
    desc_push_o       = '0;
    desc_push_o.valid = beat_taken && !entry_error;
    desc_push_o.desc  = r_data_i;
  end

  // Failed entries of one burst, each waiting for its status record
  typedef struct packed {
    index_t     index;
    logic [1:0] resp;
  } fail_t;

  fail_t fail_in;
  fail_t fail_head;
  logic  fail_in_ready;
  logic  fail_q;

  assign fail_in = '{index: cons_q, resp: r_resp_i};

  ivm_fifo #(
      .data_t(fail_t),
      .DEPTH (AXI_READ_BURST)
  ) u_fail_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_taken && entry_error),
      .in_ready (fail_in_ready),
      .in_data  (fail_in),
      .out_valid(fail_q),
      .out_ready(fail_ack_i),
      .out_data (fail_head),
      /* verilator lint_off PINCONNECTEMPTY */
      // The burst length bounds the level
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign fail_valid_o = fail_q;
  assign fail_index_o = fail_head.index;
  assign fail_resp_o  = fail_head.resp;
  assign ring_cons_o  = cons_q;
  assign busy_o       = busy_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) desc_push_o.valid |-> desc_push_rsp_i.ready);

  assert property (@(posedge clk) disable iff (!rst_n)
                   ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

  assert property (@(posedge clk) disable iff (!rst_n) fail_ack_i |-> fail_q);
  assert property (@(posedge clk) disable iff (!rst_n) beat_taken && entry_error |-> fail_in_ready);

  assert property (@(posedge clk) disable iff (!rst_n) r_valid_i |-> busy_q);

  // A burst never crosses a 4 KB page
  assert property (@(posedge clk) disable iff (!rst_n) start |-> (32'(line_q[$clog2(
      AXI_PAGE_BEATS
  )-1:0]) + 32'(burst_beats) <= AXI_PAGE_BEATS));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
