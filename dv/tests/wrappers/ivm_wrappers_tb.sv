// ============================================================================
// ivm_wrappers_tb.sv
// Harness for the FIFO and RAM wrapper tests
// ============================================================================

module ivm_wrappers_tb #(
    parameter  ivm_pkg::ivm_cfg_t CFG        = ivm_pkg::CFG_FULL,
    parameter  int                FIFO_DEPTH = 4,
    parameter  int                RAM_WIDTH  = 100,
    parameter  int                RAM_DEPTH  = 200,
    localparam int                AW         = $clog2(RAM_DEPTH),
    localparam int                LEVEL_W    = $clog2(FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic               fifo_in_valid,
    output logic               fifo_in_ready,
    input  logic [       15:0] fifo_in_data,
    output logic               fifo_out_valid,
    input  logic               fifo_out_ready,
    output logic [       15:0] fifo_out_data,
    output logic [LEVEL_W-1:0] fifo_level,

    input  logic                 sp_cs,
    input  logic                 sp_we,
    input  logic [       AW-1:0] sp_addr,
    input  logic [RAM_WIDTH-1:0] sp_wdata,
    output logic [RAM_WIDTH-1:0] sp_rdata,

    input  logic                 tp_re,
    input  logic [       AW-1:0] tp_raddr,
    output logic [RAM_WIDTH-1:0] tp_rdata,
    input  logic                 tp_we,
    input  logic [       AW-1:0] tp_waddr,
    input  logic [RAM_WIDTH-1:0] tp_wdata,

    input  logic        gate_en,
    input  logic        gate_test_en,
    output logic [15:0] gated_count
);

  logic gclk;

  ivm_clock_gate u_clock_gate (
      .clk    (clk),
      .en     (gate_en),
      .test_en(gate_test_en),
      .gclk   (gclk)
  );

  always_ff @(posedge gclk or negedge rst_n) begin
    if (!rst_n) begin
      gated_count <= '0;
    end else begin
      gated_count <= gated_count + 1'b1;
    end
  end

  ivm_fifo #(
      .data_t(logic [15:0]),
      .DEPTH (FIFO_DEPTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fifo_in_valid),
      .in_ready (fifo_in_ready),
      .in_data  (fifo_in_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_out_ready),
      .out_data (fifo_out_data),
      .level    (fifo_level)
  );

  ivm_ram_1rw #(
      .WIDTH(RAM_WIDTH),
      .DEPTH(RAM_DEPTH)
  ) u_ram_1rw (
      .clk  (clk),
      .cs   (sp_cs),
      .we   (sp_we),
      .addr (sp_addr),
      .wdata(sp_wdata),
      .rdata(sp_rdata)
  );

  ivm_ram_1r1w #(
      .WIDTH(RAM_WIDTH),
      .DEPTH(RAM_DEPTH)
  ) u_ram_1r1w (
      .clk  (clk),
      .re   (tp_re),
      .raddr(tp_raddr),
      .rdata(tp_rdata),
      .we   (tp_we),
      .waddr(tp_waddr),
      .wdata(tp_wdata)
  );

endmodule
