// ============================================================================
// ivm_chol_set_slice.sv
// Cholesky layout slice: the downlink set
// ============================================================================

// Stands for ivm_chol in layout: the unit itself at the layout preset, with
// its whole control and Gram read, and the downlink set of its datapath
// (products, accumulator, pivot with its reciprocal square root, column
// buffer, scaling and its half of both factor slots). The cut lies at the
// factor port. The uplink half of the factor word and the uplink set results
// are left open, so Yosys removes the uplink datapath, which repeats the
// downlink one on its own regularization term.
module ivm_chol_set_slice
  import ivm_pkg::*;
  import ivm_num_pkg::*;
#(
    parameter  ivm_cfg_t CFG         = CFG_LAYOUT,
    localparam int       TRI         = tri_size(CFG.NUM_LAYER),
    localparam int       TRI_AW      = $clog2(TRI),
    localparam int       GRAM_WORD_W = 2 * GRAM_W
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic       [           31:0] pivot_floor_i,
    input  logic                         gram_valid_i,
    input  gram_meta_t                   gram_meta_i,
    output logic                         gram_release_o,
    output logic                         gram_read_o,
    output logic       [     TRI_AW-1:0] gram_addr_o,
    input  logic       [GRAM_WORD_W-1:0] gram_data_i,
    output logic                         fac_valid_o,
    output logic       [      LAYER_W:0] fac_num_layer_o,
    output logic       [  MAX_LAYER-1:0] fac_collapsed_o,
    output set_info_t                    fac_set_o,
    input  logic                         fac_release_i,
    input  logic                         fac_read_i,
    input  logic       [     TRI_AW-1:0] fac_addr_i,
    output l_entry_t                     fac_data_o,
    output logic                         active_o
);

  // --------------------------------------------------------------------------
  // Factorization unit
  // --------------------------------------------------------------------------

  ivm_ctrl_t ctrl;

  always_comb begin
    ctrl             = '0;
    ctrl.pivot_floor = pivot_floor_i;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the downlink set is read
  chol_info_t fac_info;
  l_word_t    fac_data;
  /* verilator lint_on UNUSEDSIGNAL */

  ivm_chol #(
      .CFG(CFG)
  ) u_chol (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl_i        (ctrl),
      .gram_valid_i  (gram_valid_i),
      .gram_meta_i   (gram_meta_i),
      .gram_release_o(gram_release_o),
      .gram_read_o   (gram_read_o),
      .gram_addr_o   (gram_addr_o),
      .gram_data_i   (gram_data_i),
      .fac_valid_o   (fac_valid_o),
      .fac_info_o    (fac_info),
      .fac_release_i (fac_release_i),
      .fac_read_i    (fac_read_i),
      .fac_addr_i    (fac_addr_i),
      .fac_data_o    (fac_data),
      .active_o      (active_o)
  );

  assign fac_num_layer_o = fac_info.num_layer;
  assign fac_collapsed_o = fac_info.collapsed;
  assign fac_set_o       = fac_info.set[SET_DL];
  assign fac_data_o      = fac_data[SET_DL];

endmodule
