// ============================================================================
// ivm_chol.sv
// Double-buffered Cholesky factorization of both weight sets
// ============================================================================

module ivm_chol
  import ivm_pkg::*;
  import ivm_num_pkg::*;
#(
    parameter  ivm_cfg_t CFG         = CFG_FULL,
    parameter  type      ctrl_t      = ivm_pkg::ivm_ctrl_t,
    parameter  type      chol_info_t = ivm_num_pkg::chol_info_t,
    localparam int       TRI         = tri_size(CFG.NUM_LAYER),
    localparam int       TRI_AW      = $clog2(TRI),
    localparam int       GRAM_WORD_W = 2 * GRAM_W
) (
    input  logic                         clk,
    input  logic                         rst_n,
    // Only the pivot floor is used
    /* verilator lint_off UNUSEDSIGNAL */
    input  ctrl_t                        ctrl_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                         gram_valid_i,
    input  gram_meta_t                   gram_meta_i,
    output logic                         gram_release_o,
    output logic                         gram_read_o,
    output logic       [     TRI_AW-1:0] gram_addr_o,
    input  logic       [GRAM_WORD_W-1:0] gram_data_i,
    output logic                         fac_valid_o,
    output chol_info_t                   fac_info_o,
    input  logic                         fac_release_i,
    input  logic                         fac_read_i,
    input  logic       [     TRI_AW-1:0] fac_addr_i,
    output l_word_t                      fac_data_o,
    output logic                         active_o
);

  // --------------------------------------------------------------------------
  // Formats
  // --------------------------------------------------------------------------

  localparam int NL = CFG.NUM_LAYER;
  localparam int TERM_W = $clog2(NL);
  localparam int A_W = GRAM_W + 1;
  localparam int AN_W = 36;
  localparam int PROD_W = 2 * L_W;
  localparam int SUM_W = PROD_W + 1;
  localparam int ACC_W = 42;
  localparam int PIVOT_W = 34;
  localparam int SCALED_W = L_W + RSQRT_Y_W + 1;
  localparam int A_WORD_W = GRAM_WORD_W;

  typedef logic [TRI_AW-1:0] tri_addr_t;
  typedef logic [LAYER_W-1:0] layer_t;
  typedef logic signed [A_W-1:0] a_value_t;
  typedef logic signed [AN_W-1:0] an_value_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [L_W-1:0] l_value_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;
  typedef logic [RSQRT_Y_W-1:0] y_t;
  typedef logic [RSQRT_K_W-1:0] k_t;
  typedef logic signed [SHIFT_SH_W-1:0] sh_t;

  typedef struct packed {
    acc_t re;
    acc_t im;
  } acc_pair_t;

  typedef struct packed {
    layer_t                  row;
    acc_pair_t [NUM_SET-1:0] value;
  } column_value_t;

  localparam l_value_t L_MAX = l_value_t'((1 << (L_W - 1)) - 1);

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

  function automatic an_value_t normalize(a_value_t value, sh_t sh);
    logic signed [A_W+PIVOT_W-1:0] wide;
    wide = (A_W + PIVOT_W)'(value);
    if (sh >= 0) begin
      wide = wide >>> sh;
    end else begin
      wide = wide <<< (-sh);
    end
    return an_value_t'(wide);
  endfunction

  function automatic l_value_t sat_symmetric(logic signed [ACC_W-1:0] value);
    if (value > ACC_W'(L_MAX)) begin
      return L_MAX;
    end else if (value < -ACC_W'(L_MAX)) begin
      return -L_MAX;
    end
    return l_value_t'(value);
  endfunction

  function automatic acc_t round_shift(acc_t value, k_t shift);
    acc_t half;
    half = (shift == '0) ? '0 : (acc_t'(1) <<< (shift - 1'b1));
    return (value + half) >>> shift;
  endfunction

  // Gram slot of the group being factored
  logic                     chol_finish;
  logic                     a_read;
  tri_addr_t                a_read_addr;
  logic      [A_WORD_W-1:0] a_read_data;

  assign gram_release_o = chol_finish;
  assign gram_read_o    = a_read;
  assign gram_addr_o    = a_read_addr;
  assign a_read_data    = gram_data_i;

  // --------------------------------------------------------------------------
  // Factorization control
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    FAC_IDLE  = 2'd0,
    FAC_SUM   = 2'd1,
    FAC_SHIFT = 2'd2,
    FAC_RUN   = 2'd3
  } fac_state_e;

  fac_state_e                          state_q;
  logic                                out_slot_q;
  logic                                read_slot_q;
  logic       [        1:0]            out_full_q;
  chol_info_t [        1:0]            out_info_q;
  gram_meta_t                          meta_q;
  logic       [NUM_SET-1:0][  A_W-1:0] diag_max_q;
  sh_t        [NUM_SET-1:0]            sh_q;
  sh_t        [NUM_SET-1:0]            pre_q;
  k_t         [NUM_SET-1:0]            kmin_q;
  k_t         [NUM_SET-1:0]            kmin_next;
  logic       [NUM_SET-1:0][LAYER_W:0] hits_q;
  layer_t                              last_row_q;
  logic                                column_done;
  logic                                last_column;
  layer_t                              col_q;
  logic                                start;

  assign start       = (state_q == FAC_IDLE) && gram_valid_i && !out_full_q[out_slot_q];
  assign last_column = (col_q == last_row_q);
  assign chol_finish = (state_q == FAC_RUN) && column_done && last_column;

  function automatic int bit_length(logic [A_W-1:0] value);
    int length;
    length = 0;
    for (int position = 0; position < A_W; position++) begin
      if (value[position]) begin
        length = position + 1;
      end
    end
    return length;
  endfunction

  function automatic sh_t block_shift(logic [A_W-1:0] value);
    int length;
    length = bit_length(value);
    return sh_t'(length + (length & 1) - PIVOT_W);
  endfunction

  // Prescale of the solve rows, which keeps h 2^pre sqrt(D) below 2^16.5
  function automatic sh_t prescale_shift(logic [A_W-1:0] value);
    return sh_t'((33 - bit_length(value)) >>> 1);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= FAC_IDLE;
      out_slot_q  <= 1'b0;
      read_slot_q <= 1'b0;
      out_full_q  <= '0;
      out_info_q  <= '0;
      meta_q      <= '0;
      diag_max_q  <= '0;
      sh_q        <= '0;
      pre_q       <= '0;
      last_row_q  <= '0;
    end else begin
      unique case (state_q)
        FAC_IDLE: begin
          if (start) begin
            meta_q     <= gram_meta_i;
            last_row_q <= layer_t'(gram_meta_i.num_layer - 1'b1);
            state_q    <= FAC_SUM;
          end
        end
        FAC_SUM: begin
          diag_max_q[SET_DL] <= A_W'(meta_q.max_diag) + A_W'(meta_q.dl_reg);
          diag_max_q[SET_UL] <= A_W'(meta_q.max_diag) + A_W'(meta_q.ul_noise);
          state_q            <= FAC_SHIFT;
        end
        FAC_SHIFT: begin
          for (int set = 0; set < NUM_SET; set++) begin
            sh_q[set]  <= block_shift(diag_max_q[set]);
            pre_q[set] <= prescale_shift(diag_max_q[set]);
          end
          state_q <= FAC_RUN;
        end
        FAC_RUN: begin
          if (chol_finish) begin
            state_q                          <= FAC_IDLE;
            out_slot_q                       <= !out_slot_q;
            out_full_q[out_slot_q]           <= 1'b1;
            out_info_q[out_slot_q].num_layer <= meta_q.num_layer;
            out_info_q[out_slot_q].collapsed <= meta_q.collapsed;
            for (int set = 0; set < NUM_SET; set++) begin
              out_info_q[out_slot_q].set[set].sh   <= sh_q[set];
              out_info_q[out_slot_q].set[set].pre  <= pre_q[set];
              out_info_q[out_slot_q].set[set].kmin <= kmin_next[set];
              out_info_q[out_slot_q].set[set].hits <= hits_q[set];
            end
          end
        end
        default: state_q <= FAC_IDLE;
      endcase

      if (fac_release_i) begin
        out_full_q[read_slot_q] <= 1'b0;
        read_slot_q             <= !read_slot_q;
      end
    end
  end

  assign fac_valid_o = out_full_q[read_slot_q];
  assign fac_info_o  = out_info_q[read_slot_q];

  // Every register and RAM of the unit is idle outside these cycles
  assign active_o    = (state_q != FAC_IDLE) || start || fac_read_i || fac_release_i;

  // --------------------------------------------------------------------------
  // Column issue
  // --------------------------------------------------------------------------

  // Column j runs one pass per row i >= j, each pass j cycles long (one for
  // column 0), reading L[i][m] for m < j. The pivot pass comes first and
  // keeps row j for the passes below it.
  logic   issuing_q;
  layer_t row_q;
  layer_t term_q;
  logic   issue;
  logic   issue_has_term;
  logic   issue_last;
  logic   next_column;

  assign issue          = issuing_q;
  assign issue_has_term = (col_q != '0);
  assign issue_last     = !issue_has_term || (term_q == col_q - 1'b1);
  assign next_column    = (state_q == FAC_RUN) && column_done && !last_column;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing_q <= 1'b0;
      col_q     <= '0;
      row_q     <= '0;
      term_q    <= '0;
    end else begin
      if (state_q == FAC_SHIFT) begin
        issuing_q <= 1'b1;
        col_q     <= '0;
        row_q     <= '0;
        term_q    <= '0;
      end else if (next_column) begin
        issuing_q <= 1'b1;
        col_q     <= col_q + 1'b1;
        row_q     <= col_q + 1'b1;
        term_q    <= '0;
      end else if (issue) begin
        if (issue_last) begin
          term_q <= '0;
          if (row_q == last_row_q) begin
            issuing_q <= 1'b0;
          end else begin
            row_q <= row_q + 1'b1;
          end
        end else begin
          term_q <= term_q + 1'b1;
        end
      end
    end
  end

  logic      l_read;
  tri_addr_t l_read_addr;
  l_word_t   l_read_data;

  assign l_read      = issue && issue_has_term;
  assign l_read_addr = lower_index(row_q, term_q);
  assign a_read      = issue && (term_q == '0);
  assign a_read_addr = lower_index(row_q, col_q);

  // --------------------------------------------------------------------------
  // Multiply and accumulate
  // --------------------------------------------------------------------------

  logic                p1_valid_q;
  logic                p1_first_q;
  logic                p1_last_q;
  logic                p1_pivot_q;
  logic                p1_has_term_q;
  layer_t              p1_row_q;
  logic   [TERM_W-1:0] p1_term_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    p1_first_q    <= (term_q == '0);
    p1_last_q     <= issue_last;
    p1_pivot_q    <= (row_q == col_q);
    p1_has_term_q <= issue_has_term;
    p1_row_q      <= row_q;
    p1_term_q     <= TERM_W'(term_q);
  end

  l_word_t pivot_row_q[NL];
  l_word_t other;

  assign other = p1_pivot_q ? l_read_data : pivot_row_q[p1_term_q];

  always_ff @(posedge clk) begin
    if (p1_valid_q && p1_pivot_q && p1_has_term_q) begin
      pivot_row_q[p1_term_q] <= l_read_data;
    end
  end

  // Register the RAM outputs and the selected operand before the products.
  // At the full preset the factor RAM is a macro with no output register, and
  // its read path has no room left for the operand mux and a multiply.
  l_word_t                p2_l_q;
  l_word_t                p2_other_q;
  logic    [A_WORD_W-1:0] p2_a_word_q;
  logic                   p2_valid_q;
  logic                   p2_first_q;
  logic                   p2_last_q;
  logic                   p2_pivot_q;
  logic                   p2_has_term_q;
  layer_t                 p2_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    p2_first_q    <= p1_first_q;
    p2_last_q     <= p1_last_q;
    p2_pivot_q    <= p1_pivot_q;
    p2_has_term_q <= p1_has_term_q;
    p2_row_q      <= p1_row_q;
    p2_l_q        <= l_read_data;
    p2_other_q    <= other;
    p2_a_word_q   <= a_read_data;
  end

  // L[i][m] conj(L[j][m]), four real products per set
  prod_t       [NUM_SET-1:0][    3:0] p3_prod_q;
  a_value_t    [NUM_SET-1:0]          p3_a_re_q;
  a_value_t    [NUM_SET-1:0]          p3_a_im_q;
  logic                               p3_valid_q;
  logic                               p3_first_q;
  logic                               p3_last_q;
  logic                               p3_pivot_q;
  logic                               p3_has_term_q;
  layer_t                             p3_row_q;
  logic        [NUM_SET-1:0][A_W-1:0] reg_term;
  logic signed [ GRAM_W-1:0]          a_re;
  logic signed [ GRAM_W-1:0]          a_im;

  assign reg_term[SET_DL] = A_W'(meta_q.dl_reg);
  assign reg_term[SET_UL] = A_W'(meta_q.ul_noise);
  assign a_re             = p2_a_word_q[GRAM_W-1:0];
  assign a_im             = p2_a_word_q[A_WORD_W-1:GRAM_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    p3_first_q    <= p2_first_q;
    p3_last_q     <= p2_last_q;
    p3_pivot_q    <= p2_pivot_q;
    p3_has_term_q <= p2_has_term_q;
    p3_row_q      <= p2_row_q;
    for (int set = 0; set < NUM_SET; set++) begin
      p3_prod_q[set][0] <= p2_l_q[set].re * p2_other_q[set].re;
      p3_prod_q[set][1] <= p2_l_q[set].im * p2_other_q[set].im;
      p3_prod_q[set][2] <= p2_l_q[set].im * p2_other_q[set].re;
      p3_prod_q[set][3] <= p2_l_q[set].re * p2_other_q[set].im;
      if (p2_pivot_q) begin
        p3_a_re_q[set] <= A_W'(a_re) + $signed(reg_term[set]);
        p3_a_im_q[set] <= '0;
      end else begin
        p3_a_re_q[set] <= A_W'(a_re);
        p3_a_im_q[set] <= A_W'(a_im);
      end
    end
  end

  sum_t      [NUM_SET-1:0] p4_sum_re_q;
  sum_t      [NUM_SET-1:0] p4_sum_im_q;
  an_value_t [NUM_SET-1:0] p4_an_re_q;
  an_value_t [NUM_SET-1:0] p4_an_im_q;
  logic                    p4_valid_q;
  logic                    p4_first_q;
  logic                    p4_last_q;
  logic                    p4_pivot_q;
  logic                    p4_has_term_q;
  layer_t                  p4_row_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_valid_q <= 1'b0;
    end else begin
      p4_valid_q <= p3_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    p4_first_q    <= p3_first_q;
    p4_last_q     <= p3_last_q;
    p4_pivot_q    <= p3_pivot_q;
    p4_has_term_q <= p3_has_term_q;
    p4_row_q      <= p3_row_q;
    for (int set = 0; set < NUM_SET; set++) begin
      p4_sum_re_q[set] <= SUM_W'(p3_prod_q[set][0]) + SUM_W'(p3_prod_q[set][1]);
      p4_sum_im_q[set] <= SUM_W'(p3_prod_q[set][2]) - SUM_W'(p3_prod_q[set][3]);
      p4_an_re_q[set]  <= normalize(p3_a_re_q[set], sh_q[set]);
      // Conjugate after the normalization, which rounds towards minus infinity
      p4_an_im_q[set]  <= -normalize(p3_a_im_q[set], sh_q[set]);
    end
  end

  acc_pair_t [NUM_SET-1:0] acc_q;
  acc_pair_t [NUM_SET-1:0] acc_next;
  acc_pair_t [NUM_SET-1:0] result_q;
  logic                    result_valid_q;
  logic                    result_pivot_q;
  layer_t                  result_row_q;

  always_comb begin
    for (int set = 0; set < NUM_SET; set++) begin
      if (p4_first_q) begin
        acc_next[set].re = ACC_W'(p4_an_re_q[set]);
        acc_next[set].im = ACC_W'(p4_an_im_q[set]);
        if (p4_has_term_q) begin
          acc_next[set].re = acc_next[set].re - ACC_W'(p4_sum_re_q[set]);
          acc_next[set].im = acc_next[set].im - ACC_W'(p4_sum_im_q[set]);
        end
      end else begin
        acc_next[set].re = acc_q[set].re - ACC_W'(p4_sum_re_q[set]);
        acc_next[set].im = acc_q[set].im - ACC_W'(p4_sum_im_q[set]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid_q <= 1'b0;
    end else begin
      result_valid_q <= p4_valid_q && p4_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (p4_valid_q) begin
      acc_q <= acc_next;
    end
    if (p4_valid_q && p4_last_q) begin
      result_q       <= acc_next;
      result_pivot_q <= p4_pivot_q;
      result_row_q   <= p4_row_q;
    end
  end

  // --------------------------------------------------------------------------
  // Pivot
  // --------------------------------------------------------------------------

  logic                            pivot_valid;
  logic [       31:0]              floor_value;
  logic [NUM_SET-1:0]              floor_hit;
  logic [NUM_SET-1:0][PIVOT_W-1:0] pivot;
  logic [NUM_SET-1:0]              rsqrt_valid;
  y_t   [NUM_SET-1:0]              rsqrt_y;
  k_t   [NUM_SET-1:0]              rsqrt_k;
  // The column is known here, so the tag carries nothing
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SET-1:0]              rsqrt_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pivot_valid = result_valid_q && result_pivot_q;
  assign floor_value = (ctrl_i.pivot_floor == '0) ? 32'd1 : ctrl_i.pivot_floor;

  for (genvar set = 0; set < NUM_SET; set++) begin : g_pivot
    assign floor_hit[set] = (result_q[set].re < $signed(ACC_W'(floor_value)));
    assign pivot[set]     = floor_hit[set] ? PIVOT_W'(floor_value) : PIVOT_W'(result_q[set].re);

    ivm_rsqrt #(
        .CFG (CFG),
        .IN_W(PIVOT_W)
    ) u_rsqrt (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid_i (pivot_valid),
        .in_x_i     (pivot[set]),
        .in_tag_i   (1'b0),
        .out_valid_o(rsqrt_valid[set]),
        .out_y_o    (rsqrt_y[set]),
        .out_k_o    (rsqrt_k[set]),
        .out_tag_o  (rsqrt_tag[set])
    );
  end

  logic               y_ready_q;
  y_t   [NUM_SET-1:0] col_y_q;
  k_t   [NUM_SET-1:0] col_k_q;

  always_comb begin
    kmin_next = kmin_q;
    for (int set = 0; set < NUM_SET; set++) begin
      if (rsqrt_valid[set] && !meta_q.collapsed[col_q] && (rsqrt_k[set] < kmin_q[set])) begin
        kmin_next[set] = rsqrt_k[set];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      y_ready_q <= 1'b0;
      col_y_q   <= '0;
      col_k_q   <= '0;
      kmin_q    <= '0;
      hits_q    <= '0;
    end else begin
      if (state_q == FAC_SHIFT) begin
        kmin_q <= '{default: k_t'(17)};
        hits_q <= '0;
      end else begin
        kmin_q <= kmin_next;
        for (int set = 0; set < NUM_SET; set++) begin
          if (pivot_valid && floor_hit[set]) begin
            hits_q[set] <= hits_q[set] + 1'b1;
          end
        end
      end
      if (next_column || (state_q == FAC_SHIFT)) begin
        y_ready_q <= 1'b0;
      end else if (rsqrt_valid[SET_DL]) begin
        y_ready_q <= 1'b1;
        col_y_q   <= rsqrt_y;
        col_k_q   <= rsqrt_k;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Column scaling
  // --------------------------------------------------------------------------

  logic                             column_in_ready;
  logic                             column_out_valid;
  column_value_t                    column_out;
  logic                             column_pop;
  // A column never holds more than the rows below its pivot
  /* verilator lint_off UNUSEDSIGNAL */
  logic          [$clog2(NL+1)-1:0] column_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign column_pop = y_ready_q && column_out_valid;

  ivm_fifo #(
      .data_t(column_value_t),
      .DEPTH (NL)
  ) u_column_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (result_valid_q && !result_pivot_q),
      .in_ready (column_in_ready),
      .in_data  ('{row: result_row_q, value: result_q}),
      .out_valid(column_out_valid),
      .out_ready(y_ready_q),
      .out_data (column_out),
      .level    (column_level)
  );

  // s' = sats(rnd(s, k), 18), then L = sats(rnd(s' y, 16), 18)
  logic                        sc1_valid_q;
  layer_t                      sc1_row_q;
  l_value_t [NUM_SET-1:0][1:0] sc1_value_q;
  logic                        sc2_valid_q;
  layer_t                      sc2_row_q;
  scaled_t  [NUM_SET-1:0][1:0] sc2_prod_q;
  logic                        sc3_valid_q;
  layer_t                      sc3_row_q;
  l_word_t                     sc3_l_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc1_valid_q <= 1'b0;
      sc2_valid_q <= 1'b0;
      sc3_valid_q <= 1'b0;
    end else begin
      sc1_valid_q <= column_pop;
      sc2_valid_q <= sc1_valid_q;
      sc3_valid_q <= sc2_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    sc1_row_q <= column_out.row;
    sc2_row_q <= sc1_row_q;
    sc3_row_q <= sc2_row_q;
    for (int set = 0; set < NUM_SET; set++) begin
      sc1_value_q[set][0] <= sat_symmetric(round_shift(column_out.value[set].re, col_k_q[set]));
      sc1_value_q[set][1] <= sat_symmetric(round_shift(column_out.value[set].im, col_k_q[set]));
      for (int part = 0; part < 2; part++) begin
        sc2_prod_q[set][part] <= sc1_value_q[set][part] * $signed({1'b0, col_y_q[set]});
      end
      sc3_l_q[set].re <= sat_symmetric(round_shift(ACC_W'(sc2_prod_q[set][0]), k_t'(16)));
      sc3_l_q[set].im <= sat_symmetric(round_shift(ACC_W'(sc2_prod_q[set][1]), k_t'(16)));
    end
  end

  // --------------------------------------------------------------------------
  // Factor storage and column completion
  // --------------------------------------------------------------------------

  logic      diag_written_q;
  layer_t    scaled_count_q;
  logic      l_write;
  tri_addr_t l_write_addr;
  l_word_t   l_write_data;
  l_word_t   diag_word;

  for (genvar set = 0; set < NUM_SET; set++) begin : g_diag_word
    assign diag_word[set] = l_entry_t'(l_diag_t'{zero: '0, k: rsqrt_k[set], y: rsqrt_y[set]});
  end

  assign l_write = (state_q == FAC_RUN) && (rsqrt_valid[SET_DL] || sc3_valid_q);
  assign l_write_addr = rsqrt_valid[SET_DL] ? lower_index(
      col_q, col_q
  ) : lower_index(
      sc3_row_q, col_q
  );
  assign l_write_data = rsqrt_valid[SET_DL] ? diag_word : sc3_l_q;
  assign column_done = diag_written_q && (scaled_count_q == last_row_q - col_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_written_q <= 1'b0;
      scaled_count_q <= '0;
    end else begin
      if (next_column || (state_q == FAC_SHIFT)) begin
        diag_written_q <= 1'b0;
        scaled_count_q <= '0;
      end else begin
        if (rsqrt_valid[SET_DL]) begin
          diag_written_q <= 1'b1;
        end
        if (sc3_valid_q) begin
          scaled_count_q <= scaled_count_q + 1'b1;
        end
      end
    end
  end

  // One macro per output slot, so solve reads one while the next group
  // is factored into the other
  logic    [1:0] chol_owns;
  l_word_t       slot_data    [2];
  logic          solve_slot_q;

  assign chol_owns[0] = (state_q == FAC_RUN) && (out_slot_q == 1'b0);
  assign chol_owns[1] = (state_q == FAC_RUN) && (out_slot_q == 1'b1);

  for (genvar slot = 0; slot < 2; slot++) begin : g_factor_ram
    ivm_ram_1r1w #(
        .WIDTH($bits(l_word_t)),
        .DEPTH(TRI)
    ) u_factor_ram (
        .clk  (clk),
        .re   (chol_owns[slot] ? l_read : (fac_read_i && (read_slot_q == slot))),
        .raddr(chol_owns[slot] ? l_read_addr : fac_addr_i),
        .rdata(slot_data[slot]),
        .we   (chol_owns[slot] && l_write),
        .waddr(l_write_addr),
        .wdata(l_write_data)
    );
  end

  always_ff @(posedge clk) begin
    if (fac_read_i) begin
      solve_slot_q <= read_slot_q;
    end
  end

  assign l_read_data = slot_data[out_slot_q];
  assign fac_data_o  = slot_data[solve_slot_q];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */

  assert property (@(posedge clk) disable iff (!rst_n) fac_release_i |-> fac_valid_o);

  assert property (@(posedge clk) disable iff (!rst_n) fac_read_i |-> fac_valid_o);

  // The column buffer holds at most the rows below one pivot
  assert property (@(posedge clk) disable iff (!rst_n)
                   result_valid_q && !result_pivot_q |-> column_in_ready);

  // The pivot write and the scaled writes never meet
  assert property (@(posedge clk) disable iff (!rst_n) !(rsqrt_valid[SET_DL] && sc3_valid_q));

  assert property (@(posedge clk) disable iff (!rst_n) rsqrt_valid[SET_DL] == rsqrt_valid[SET_UL]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   start |-> (gram_meta_i.num_layer != '0) && (int'(gram_meta_i.num_layer) <= NL));

  // Nothing is in flight while the unit reports itself idle
  assert property (@(posedge clk) disable iff (!rst_n)
                   !active_o |-> !issuing_q && !p1_valid_q && !p2_valid_q && !p3_valid_q
                                 && !p4_valid_q && !result_valid_q && !sc1_valid_q
                                 && !sc2_valid_q && !sc3_valid_q && !column_out_valid);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
