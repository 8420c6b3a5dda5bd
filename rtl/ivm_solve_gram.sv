// ============================================================================
// ivm_solve_gram.sv
// Two Gram matrix slots ahead of the factorization
// ============================================================================

module ivm_solve_gram
  import ivm_pkg::*;
  import ivm_num_pkg::*;
#(
    parameter  ivm_cfg_t CFG          = CFG_FULL,
    parameter  type      gram_entry_t = ivm_pkg::ivm_gram_entry_t,
    localparam int       TRI          = tri_size(CFG.NUM_LAYER),
    localparam int       TRI_AW       = $clog2(TRI),
    localparam int       WORD_W       = 2 * GRAM_W
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  gram_entry_t              gram_i,
    output logic                     factor_ready_o,
    output logic                     head_valid_o,
    output gram_meta_t               head_meta_o,
    input  logic                     head_release_i,
    input  logic                     read_i,
    input  logic        [TRI_AW-1:0] read_addr_i,
    output logic        [WORD_W-1:0] read_data_o
);

  localparam int NL = CFG.NUM_LAYER;
  localparam int SLOT_AW = $clog2(2 * TRI);

  typedef logic [LAYER_W-1:0] layer_t;
  typedef logic [TRI_AW-1:0] tri_addr_t;
  typedef logic [SLOT_AW-1:0] slot_addr_t;

  function automatic tri_addr_t lower_index(layer_t row, layer_t col);
    tri_addr_t base;
    base = '0;
    for (int r = 0; r < NL; r++) begin
      if (row == layer_t'(r)) begin
        base = tri_addr_t'(lower_base(r));
      end
    end
    return base + tri_addr_t'(col);
  endfunction

  function automatic slot_addr_t slot_index(logic slot, tri_addr_t index);
    return (slot ? slot_addr_t'(TRI) : slot_addr_t'(0)) + slot_addr_t'(index);
  endfunction

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------

  logic             write_slot_q;
  logic             head_slot_q;
  logic       [1:0] full_q;
  logic             filling_q;
  gram_meta_t [1:0] meta_q;
  gram_meta_t       meta_base;
  gram_meta_t       meta_next;
  logic             diagonal;

  assign factor_ready_o = !full_q[write_slot_q] && !filling_q;
  assign head_valid_o   = full_q[head_slot_q];
  assign head_meta_o    = meta_q[head_slot_q];
  assign diagonal       = (gram_i.row == gram_i.col);

  // The largest diagonal entry and the zero diagonals build up as entries pass
  always_comb begin
    meta_base = meta_q[write_slot_q];
    if (gram_i.first) begin
      meta_base.num_layer = gram_i.hdr.num_layer;
      meta_base.dl_reg    = gram_i.hdr.dl_reg;
      meta_base.ul_noise  = gram_i.hdr.ul_noise;
      meta_base.max_diag  = '0;
      meta_base.collapsed = '0;
    end
    meta_next = meta_base;
    if (diagonal) begin
      if (gram_i.re > $signed(meta_base.max_diag)) begin
        meta_next.max_diag = gram_i.re;
      end
      meta_next.collapsed[gram_i.row] = (gram_i.re == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q <= 1'b0;
      head_slot_q  <= 1'b0;
      full_q       <= '0;
      filling_q    <= 1'b0;
      meta_q       <= '0;
    end else begin
      if (gram_i.valid) begin
        meta_q[write_slot_q] <= meta_next;
        filling_q            <= !gram_i.last;
        if (gram_i.last) begin
          full_q[write_slot_q] <= 1'b1;
          write_slot_q         <= !write_slot_q;
        end
      end
      if (head_release_i) begin
        full_q[head_slot_q] <= 1'b0;
        head_slot_q         <= !head_slot_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entries
  // --------------------------------------------------------------------------

  // Stored transposed: entry (row, col) of the upper triangle sits at lower
  // position (col, row), so the factorization reads A[i][j] as its conjugate
  ivm_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(2 * TRI)
  ) u_gram_ram (
      .clk  (clk),
      .re   (read_i),
      .raddr(slot_index(head_slot_q, read_addr_i)),
      .rdata(read_data_o),
      .we   (gram_i.valid),
      .waddr(slot_index(write_slot_q, lower_index(gram_i.col, gram_i.row))),
      .wdata({gram_i.im, gram_i.re})
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */

  // A whole matrix only arrives into a free slot
  assert property (@(posedge clk) disable iff (!rst_n)
                   gram_i.valid && gram_i.first |-> factor_ready_o);

  assert property (@(posedge clk) disable iff (!rst_n)
                   gram_i.valid |-> (gram_i.first || filling_q));

  assert property (@(posedge clk) disable iff (!rst_n)
                   gram_i.valid |-> (gram_i.row <= gram_i.col) && (int'(gram_i.col) < NL));

  assert property (@(posedge clk) disable iff (!rst_n) head_release_i |-> head_valid_o);

  assert property (@(posedge clk) disable iff (!rst_n) read_i |-> head_valid_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
