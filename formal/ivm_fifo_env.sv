// ============================================================================
// ivm_fifo_env.sv
// Formal environment of the FIFO order proof
// ============================================================================

// The FIFO moves its data without reading it, so one data bit and a
// followed entry show order, loss and duplication for any data width.
module ivm_fifo_env #(
    parameter int DEPTH = 16
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic in_data,
    input logic out_ready,
    input logic watch
);

  localparam int LEVEL_W = $clog2(DEPTH + 1);

  logic               in_ready;
  logic               out_valid;
  logic               out_data;
  logic [LEVEL_W-1:0] level;

  ivm_fifo #(
      .data_t(logic),
      .DEPTH (DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .level    (level)
  );

  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  assume property (@(posedge clk) !first_q || !rst_n);

  // --------------------------------------------------------------------------
  // Followed entry
  // --------------------------------------------------------------------------

  logic               push;
  logic               pop;
  logic               watch_valid_q;
  logic               watch_data_q;
  logic [LEVEL_W-1:0] watch_ahead_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_valid_q <= 1'b0;
      watch_data_q  <= '0;
      watch_ahead_q <= '0;
    end else if (push && watch && !watch_valid_q) begin
      watch_valid_q <= 1'b1;
      watch_data_q  <= in_data;
      watch_ahead_q <= level - LEVEL_W'(pop);
    end else if (watch_valid_q && pop) begin
      if (watch_ahead_q == '0) begin
        watch_valid_q <= 1'b0;
      end else begin
        watch_ahead_q <= watch_ahead_q - 1'b1;
      end
    end
  end

  // The followed entry leaves after every entry ahead of it, as it came in
  assert property (@(posedge clk) disable iff (!rst_n) !watch_valid_q || (watch_ahead_q < level));

  assert property (@(posedge clk) disable iff (!rst_n)
                   !(watch_valid_q && (watch_ahead_q == '0))
                   || (out_valid && (out_data == watch_data_q)));

  cover property (@(posedge clk) disable iff (!rst_n)
                  watch_valid_q && (watch_ahead_q == '0) && pop && (level == LEVEL_W'(DEPTH)));

endmodule
