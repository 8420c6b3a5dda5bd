// ============================================================================
// ivm_late_sample.v
// Flops that may sample their input one step late
// ============================================================================

// Each bit of a mapped flop takes, at its clock edge, the input of the step
// before the edge or that of the step before that. A change of the input in
// the last step ahead of the edge may therefore be missed, bit by bit, as in
// the setup window of a real flop. An input that changes only at edges of the
// same clock is stable for both steps, so synchronous logic is unchanged.
// The release of an asynchronous load may likewise be seen one step late.

(* techmap_celltype = "$dff" *)
module ivm_late_dff (
    CLK,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;

  input CLK;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  wire [WIDTH-1:0] d_before;
  wire [WIDTH-1:0] late;

  \$ff #(
      .WIDTH(WIDTH)
  ) d_step (
      .D(D),
      .Q(d_before)
  );

  \$anyseq #(
      .WIDTH(WIDTH)
  ) d_pick (
      .Y(late)
  );

  \$dff #(
      .WIDTH       (WIDTH),
      .CLK_POLARITY(CLK_POLARITY)
  ) _TECHMAP_REPLACE_ (
      .CLK(CLK),
      .D  ((late & d_before) | (~late & D)),
      .Q  (Q)
  );
endmodule

(* techmap_celltype = "$aldff" *)
module ivm_late_aldff (
    CLK,
    ALOAD,
    AD,
    D,
    Q
);
  parameter WIDTH = 1;
  parameter CLK_POLARITY = 1'b1;
  parameter ALOAD_POLARITY = 1'b1;

  input CLK;
  input ALOAD;
  input [WIDTH-1:0] AD;
  input [WIDTH-1:0] D;
  output [WIDTH-1:0] Q;

  wire             load_now;
  wire             load_before;
  wire [WIDTH-1:0] d_before;
  wire [WIDTH-1:0] late;
  wire [WIDTH-1:0] held;

  assign load_now = ALOAD == ALOAD_POLARITY;

  \$ff #(
      .WIDTH(1)
  ) load_step (
      .D(load_now),
      .Q(load_before)
  );

  \$ff #(
      .WIDTH(WIDTH)
  ) d_step (
      .D(D),
      .Q(d_before)
  );

  \$anyseq #(
      .WIDTH(WIDTH)
  ) d_pick (
      .Y(late)
  );

  \$anyseq #(
      .WIDTH(WIDTH)
  ) load_pick (
      .Y(held)
  );

  genvar i;
  generate
    for (i = 0; i < WIDTH; i = i + 1) begin : g_bit
      \$aldff #(
          .WIDTH         (1),
          .CLK_POLARITY  (CLK_POLARITY),
          .ALOAD_POLARITY(1'b1)
      ) bit_ff (
          .CLK  (CLK),
          .ALOAD(load_now | (load_before & held[i])),
          .AD   (AD[i]),
          .D    ((late[i] & d_before[i]) | (~late[i] & D[i])),
          .Q    (Q[i])
      );
    end
  endgenerate
endmodule
