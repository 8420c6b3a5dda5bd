// ============================================================================
// ivm_num_chol_tb.sv
// Gram slots and Cholesky unit without the solve
// ============================================================================

module ivm_num_chol_tb
  import ivm_pkg::*;
  import ivm_num_pkg::*;
#(
    parameter ivm_cfg_t CFG    = CFG_FULL,
    localparam int      TRI    = tri_size(CFG.NUM_LAYER),
    localparam int      TRI_AW = $clog2(TRI)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  ivm_ctrl_t         ctrl_i,
    input  ivm_gram_entry_t   gram_i,
    output logic              factor_ready_o,
    output logic              fac_valid_o,
    output chol_info_t        fac_info_o,
    input  logic              fac_release_i,
    input  logic              fac_read_i,
    input  logic [TRI_AW-1:0] fac_addr_i,
    output l_word_t           fac_data_o
);

  logic                gram_valid;
  gram_meta_t          gram_meta;
  logic                gram_release;
  logic                gram_read;
  logic [TRI_AW-1:0]   gram_addr;
  logic [2*GRAM_W-1:0] gram_data;

  ivm_solve_gram #(
      .CFG(CFG)
  ) u_gram (
      .clk           (clk),
      .rst_n         (rst_n),
      .gram_i        (gram_i),
      .factor_ready_o(factor_ready_o),
      .head_valid_o  (gram_valid),
      .head_meta_o   (gram_meta),
      .head_release_i(gram_release),
      .read_i        (gram_read),
      .read_addr_i   (gram_addr),
      .read_data_o   (gram_data)
  );

  ivm_chol #(
      .CFG(CFG)
  ) u_chol (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctrl_i        (ctrl_i),
      .gram_valid_i  (gram_valid),
      .gram_meta_i   (gram_meta),
      .gram_release_o(gram_release),
      .gram_read_o   (gram_read),
      .gram_addr_o   (gram_addr),
      .gram_data_i   (gram_data),
      .fac_valid_o   (fac_valid_o),
      .fac_info_o    (fac_info_o),
      .fac_release_i (fac_release_i),
      .fac_read_i    (fac_read_i),
      .fac_addr_i    (fac_addr_i),
      .fac_data_o    (fac_data_o),
      // Activity matters only where the unit is clock gated
      /* verilator lint_off PINCONNECTEMPTY */
      .active_o      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

endmodule
