// ============================================================================
// ivm_fifo.sv
// First-word-fall-through FIFO with registered outputs
// ============================================================================

module ivm_fifo #(
    parameter  type data_t  = logic,
    parameter  int  DEPTH   = 4,
    localparam int  LEVEL_W = $clog2(DEPTH + 1)
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                in_valid,
    output logic                in_ready,
    input  data_t               in_data,
    output logic                out_valid,
    input  logic                out_ready,
    output data_t               out_data,
    output logic  [LEVEL_W-1:0] level
);

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  // The head entry lives in the output register and the rest in a ring of
  // DEPTH-1 entries. The ring keeps one entry when DEPTH is 1 and never uses it.
  localparam int RING_DEPTH = (DEPTH > 1) ? DEPTH - 1 : 1;
  localparam int PTR_W = (RING_DEPTH > 1) ? $clog2(RING_DEPTH) : 1;

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [LEVEL_W-1:0] level_t;

  localparam ptr_t PTR_LAST = ptr_t'(RING_DEPTH - 1);
  localparam level_t LEVEL_MAX = level_t'(DEPTH);

  data_t  ring_q          [RING_DEPTH];
  ptr_t   write_ptr_q;
  ptr_t   read_ptr_q;
  level_t ring_level_q;
  level_t level_q;
  logic   head_valid_q;
  data_t  head_q;
  logic   full_q;

  // --------------------------------------------------------------------------
  // Handshakes
  // --------------------------------------------------------------------------

  logic   push;
  logic   pop;
  logic   head_free;
  logic   ring_empty;
  logic   head_from_ring;
  logic   head_from_input;
  logic   ring_push;

  assign push            = in_valid && in_ready;
  assign pop             = out_valid && out_ready;
  assign head_free       = !head_valid_q || pop;
  assign ring_empty      = (ring_level_q == '0);
  assign head_from_ring  = head_free && !ring_empty;
  assign head_from_input = head_free && ring_empty && push;
  assign ring_push       = push && !head_from_input;

  // --------------------------------------------------------------------------
  // Head register
  // --------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q <= head_from_ring || head_from_input;
    end
  end

  always_ff @(posedge clk) begin
    if (head_from_ring) begin
      head_q <= ring_q[read_ptr_q];
    end else if (head_from_input) begin
      head_q <= in_data;
    end
  end

  // --------------------------------------------------------------------------
  // Ring
  // --------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (ring_push) begin
      ring_q[write_ptr_q] <= in_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q  <= '0;
      read_ptr_q   <= '0;
      ring_level_q <= '0;
    end else begin
      if (ring_push) begin
        write_ptr_q <= (write_ptr_q == PTR_LAST) ? '0 : write_ptr_q + 1'b1;
      end
      if (head_from_ring) begin
        read_ptr_q <= (read_ptr_q == PTR_LAST) ? '0 : read_ptr_q + 1'b1;
      end
      if (ring_push && !head_from_ring) begin
        ring_level_q <= ring_level_q + 1'b1;
      end else if (!ring_push && head_from_ring) begin
        ring_level_q <= ring_level_q - 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Level and full flag
  // --------------------------------------------------------------------------

  level_t level_next;

  always_comb begin
    level_next = level_q;
    if (push && !pop) begin
      level_next = level_q + 1'b1;
    end else if (!push && pop) begin
      level_next = level_q - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q <= '0;
      full_q  <= 1'b0;
    end else begin
      level_q <= level_next;
      full_q  <= (level_next == LEVEL_MAX);
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign in_ready  = !full_q;
  assign out_valid = head_valid_q;
  assign out_data  = head_q;
  assign level     = level_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
`ifndef FORMAL
  initial begin
    assert (DEPTH >= 1)
    else $error("ivm_fifo: DEPTH must be at least 1");
  end
`endif

  assert property (@(posedge clk) disable iff (!rst_n) !push || (level_q != LEVEL_MAX));

  assert property (@(posedge clk) disable iff (!rst_n) !pop || (level_q != '0));

  assert property (@(posedge clk) disable iff (!rst_n) level_q <= LEVEL_MAX);

  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (level_q != '0));

  assert property (@(posedge clk) disable iff (!rst_n)
                   level_q == ring_level_q + level_t'(head_valid_q));

`ifndef FORMAL
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_data
  ));
`endif
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
