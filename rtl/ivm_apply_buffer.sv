// ============================================================================
// ivm_apply_buffer.sv
// RAM-backed first-word-fall-through stream buffer
// ============================================================================

module ivm_apply_buffer #(
    parameter  type data_t = logic,
    parameter  int  DEPTH  = 96,
    localparam int  WIDTH  = $bits(data_t),
    localparam int  AW     = $clog2(DEPTH)
) (
    input  logic  clk,
    input  logic  rst_n,
    input  logic  in_valid,
    output logic  in_ready,
    input  data_t in_data,
    output logic  out_valid,
    input  logic  out_ready,
    output data_t out_data
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int COUNT_W = $clog2(DEPTH + 1);

  typedef logic [AW-1:0] addr_t;
  typedef logic [COUNT_W-1:0] count_t;

  localparam addr_t ADDR_LAST = addr_t'(DEPTH - 1);
  localparam count_t COUNT_MAX = count_t'(DEPTH);

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------

  logic   push;
  logic   pop;
  count_t count_q;

  assign push     = in_valid && in_ready;
  assign pop      = out_valid && out_ready;
  assign in_ready = (count_q != COUNT_MAX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + count_t'(push) - count_t'(pop);
    end
  end

  // --------------------------------------------------------------------------
  // RAM
  // --------------------------------------------------------------------------

  addr_t              write_addr_q;
  addr_t              read_addr_q;
  count_t             stored_q;
  logic               read;
  logic               read_q;
  logic   [WIDTH-1:0] read_data;
  logic               head_valid_q;
  logic               spare_valid_q;
  logic   [      1:0] held;

  // The head and a spare register hold at most two entries. A read is issued
  // when the entries held after this cycle leave room for its data, counting
  // the pop of this cycle, so one entry can leave per cycle. Only entries
  // written in earlier cycles are read, so a read never meets the write of
  // the same address.
  assign held = 2'(head_valid_q) + 2'(spare_valid_q) + 2'(read_q) - 2'(pop);
  assign read = (stored_q != '0) && (held <= 2'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
      read_addr_q  <= '0;
      stored_q     <= '0;
      read_q       <= 1'b0;
    end else begin
      if (push) begin
        write_addr_q <= (write_addr_q == ADDR_LAST) ? '0 : write_addr_q + 1'b1;
      end
      if (read) begin
        read_addr_q <= (read_addr_q == ADDR_LAST) ? '0 : read_addr_q + 1'b1;
      end
      stored_q <= stored_q + count_t'(push) - count_t'(read);
      read_q   <= read;
    end
  end

  ivm_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk  (clk),
      .re   (read),
      .raddr(read_addr_q),
      .rdata(read_data),
      .we   (push),
      .waddr(write_addr_q),
      .wdata(in_data)
  );

  // --------------------------------------------------------------------------
  // Head and spare
  // --------------------------------------------------------------------------

  data_t head_q;
  data_t spare_q;
  logic  head_free;

  assign head_free = !head_valid_q || pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= 1'b0;
      spare_valid_q <= 1'b0;
    end else if (head_free) begin
      head_valid_q  <= spare_valid_q || read_q;
      spare_valid_q <= spare_valid_q && read_q;
    end else begin
      spare_valid_q <= spare_valid_q || read_q;
    end
  end

  always_ff @(posedge clk) begin
    if (head_free) begin
      head_q <= spare_valid_q ? spare_q : data_t'(read_data);
      if (spare_valid_q && read_q) begin
        spare_q <= data_t'(read_data);
      end
    end else if (!spare_valid_q && read_q) begin
      spare_q <= data_t'(read_data);
    end
  end

  assign out_valid = head_valid_q;
  assign out_data  = head_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) read_q |-> head_free || !spare_valid_q);

  assert property (@(posedge clk) disable iff (!rst_n) count_q <= COUNT_MAX);

  assert property (@(posedge clk) disable iff (!rst_n)
                   count_q == stored_q + count_t'(read_q) + count_t'(head_valid_q)
                              + count_t'(spare_valid_q));

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> out_valid);

  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |=> $stable(
      out_data
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
