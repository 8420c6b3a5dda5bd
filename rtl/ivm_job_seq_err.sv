// ============================================================================
// ivm_job_seq_err.sv
// Error event queue, one event out per cycle
// ============================================================================

module ivm_job_seq_err
  import ivm_pkg::*;
#(
    parameter type err_evt_t  = ivm_pkg::ivm_err_evt_t,
    parameter int  NUM_SOURCE = 5,
    parameter int  DEPTH      = 8,
    parameter int  ROOM       = 3
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  err_evt_t [NUM_SOURCE-1:0] evt_i,
    output logic                      room_o,
    output err_evt_t                  err_o
);

  localparam int PTR_W = $clog2(DEPTH);
  localparam int COUNT_W = $clog2(DEPTH + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [COUNT_W-1:0] count_t;

  err_evt_t [     DEPTH-1:0] entry_q;
  ptr_t                      write_ptr_q;
  ptr_t                      read_ptr_q;
  count_t                    count_q;

  // --------------------------------------------------------------------------
  // Multi-entry push
  // --------------------------------------------------------------------------

  // Events of one cycle enter in source order, which is ascending code order,
  // so the register file records the lowest code first.
  ptr_t     [NUM_SOURCE-1:0] offset;
  count_t                    num_push;
  logic                      pop;

  always_comb begin
    num_push = '0;
    for (int k = 0; k < NUM_SOURCE; k++) begin
      offset[k] = write_ptr_q + ptr_t'(num_push);
      num_push  = num_push + count_t'(evt_i[k].valid);
    end
  end

  assign pop = (count_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q     <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      err_o       <= '0;
    end else begin
      for (int k = 0; k < NUM_SOURCE; k++) begin
        if (evt_i[k].valid) begin
          entry_q[offset[k]] <= evt_i[k];
        end
      end
      write_ptr_q <= write_ptr_q + ptr_t'(num_push);
      read_ptr_q  <= read_ptr_q + ptr_t'(pop);
      count_q     <= count_q + num_push - count_t'(pop);
      err_o       <= pop ? entry_q[read_ptr_q] : '0;
    end
  end

  assign room_o = (count_q <= count_t'(DEPTH - ROOM));

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
`ifndef FORMAL
  initial begin
    assert (DEPTH == (1 << PTR_W))
    else $error("ivm_job_seq_err: DEPTH must be a power of two");
  end
`endif

  // No event is lost
  assert property (@(posedge clk) disable iff (!rst_n)
                   int'(count_q) + int'(num_push) <= DEPTH + int'(pop));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
