// ============================================================================
// ivm_solve_dl_slice.sv
// Solve layout slice: downlink set without the factorization
// ============================================================================

// Stands for ivm_solve in layout beside ivm_chol_set_slice: the unit itself
// at the layout preset, with its job and program control, the coefficient
// and request stages, the Gram slots, both substitution streams and the post
// unit with its reciprocal square root. ivm_chol is cut at its ports. The
// file list of this slice leaves out its RTL, and the port model at the end
// of this file takes its place inside ivm_solve, so no solve logic is copied.
// The model registers the factor port from the Gram read port and turns every
// factor read into a Gram read, so the Gram slots and the factor read
// addresses keep their loads.
//
// Without the factorization the unit is still far above 35,000 cells, so
// only the downlink set is kept. The uplink half of the factor word and of
// the set results is held at zero, and the response tag bit that marks the
// uplink result kinds is cleared, which removes the uplink gains, exponents
// and row gains. The weight word path keeps 4 of its 16 lanes and the read
// data of the others is tied low. Note that the word shift therefore drives
// 4 lanes here and 16 in the unit.
module ivm_solve_dl_slice
  import ivm_pkg::*;
  import ivm_num_pkg::*;
#(
    parameter  ivm_cfg_t CFG         = CFG_LAYOUT,
    localparam int       SLICE_LANES = 4
) (
    input  logic                                                clk,
    input  logic                                                rst_n,
    input  logic            [           31:0]                   pivot_floor_i,
    input  logic            [           15:0]                   dl_power_limit_i,
    input  ivm_gram_entry_t                                     gram_i,
    output logic                                                factor_ready_o,
    input  ivm_engine_job_t                                     job_i,
    output logic                                                job_ready_o,
    output logic                                                done_o,
    output logic                                                vop_valid_o,
    output ivm_vop_e                                            vop_op_o,
    output logic            [  VEC_ROW_W-1:0]                   vop_row_a_o,
    output logic            [  VEC_ROW_W-1:0]                   vop_row_b_o,
    output logic signed     [ VEC_ELEM_W-1:0]                   vop_coef_re_o,
    output logic signed     [ VEC_ELEM_W-1:0]                   vop_coef_im_o,
    output logic            [VEC_SHIFT_W-1:0]                   vop_shift_o,
    output logic                                                vop_first_o,
    output logic                                                vop_last_o,
    output logic            [            1:0]                   vop_quarter_o,
    output logic            [  VEC_TAG_W-1:0]                   vop_tag_o,
    input  logic                                                vop_ready_i,
    input  logic                                                vop_rsp_valid_i,
    input  ivm_vop_e                                            vop_rsp_op_i,
    input  logic            [  VEC_TAG_W-1:0]                   vop_rsp_tag_i,
    input  logic signed     [  VEC_DOT_W-1:0]                   vop_dot_re_i,
    input  logic signed     [  VEC_DOT_W-1:0]                   vop_dot_im_i,
    input  logic            [VEC_POWER_W-1:0]                   vop_power_max_i,
    input  logic            [SLICE_LANES-1:0][2*VEC_ELEM_W-1:0] vop_rsp_data_i,
    input  logic                                                vop_sat_i,
    output ivm_ws_wr_t                                          ws_wr_o,
    output ivm_side_wr_t                                        side_wr_o,
    output logic            [            5:0]                   pivot_hits_o,
    output logic                                                chol_active_o,
    input  logic                                                chol_clk_en_i
);

  // --------------------------------------------------------------------------
  // Solve unit
  // --------------------------------------------------------------------------

  ivm_ctrl_t ctrl;

  always_comb begin
    ctrl                = '0;
    ctrl.pivot_floor    = pivot_floor_i;
    ctrl.dl_power_limit = dl_power_limit_i;
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // The solve unit never sends row data
  ivm_vop_req_t vop_req;
  /* verilator lint_on UNUSEDSIGNAL */

  // Uplink result kinds (gain, lane peak, row peak) are those with kind bit 1
  // set. In a read tag the same bit is layer bit 3, which the layout preset
  // never sets.
  localparam result_tag_t UPLINK_KIND = '{read: 1'b0, kind: result_kind_e'(3'b010), layer: '0};

  ivm_vop_rsp_t vop_rsp;

  always_comb begin
    vop_rsp           = '0;
    vop_rsp.ready     = vop_ready_i;
    vop_rsp.valid     = vop_rsp_valid_i;
    vop_rsp.op        = vop_rsp_op_i;
    vop_rsp.tag       = vop_rsp_tag_i & ~VEC_TAG_W'(UPLINK_KIND);
    vop_rsp.dot_re    = vop_dot_re_i;
    vop_rsp.dot_im    = vop_dot_im_i;
    vop_rsp.power_max = vop_power_max_i;
    vop_rsp.sat       = vop_sat_i;
    for (int lane = 0; lane < SLICE_LANES; lane++) begin
      vop_rsp.data[lane] = vop_rsp_data_i[lane];
    end
  end

  ivm_solve #(
      .CFG(CFG)
  ) u_solve (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_i         (ctrl),
      .gram_i         (gram_i),
      .factor_ready_o (factor_ready_o),
      .job_i          (job_i),
      .job_ready_o    (job_ready_o),
      .done_o         (done_o),
      .vop_req_o      (vop_req),
      .vop_rsp_i      (vop_rsp),
      .ws_wr_o        (ws_wr_o),
      .side_wr_o      (side_wr_o),
      .pivot_hits_o   (pivot_hits_o),
      .chol_active_o  (chol_active_o),
      .chol_clk_en_i  (chol_clk_en_i),
      .cal_ready_i    (1'b1),
      .cal_read_done_o()
  );

  assign vop_valid_o   = vop_req.valid;
  assign vop_op_o      = vop_req.op;
  assign vop_row_a_o   = vop_req.row_a;
  assign vop_row_b_o   = vop_req.row_b;
  assign vop_coef_re_o = vop_req.coef_re;
  assign vop_coef_im_o = vop_req.coef_im;
  assign vop_shift_o   = vop_req.shift;
  assign vop_first_o   = vop_req.first;
  assign vop_last_o    = vop_req.last;
  assign vop_quarter_o = vop_req.quarter;
  assign vop_tag_o     = vop_req.tag;

endmodule

// ============================================================================
// Factorization port model
// ============================================================================

/* verilator lint_off DECLFILENAME */
module ivm_chol
  import ivm_pkg::*;
  import ivm_num_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter  ivm_cfg_t CFG         = CFG_FULL,
    /* verilator lint_on UNUSEDPARAM */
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

  // Every Gram bit reaches a factor bit, so the whole Gram read path is kept
  function automatic l_entry_t fold_entry(logic [GRAM_WORD_W-1:0] word);
    l_entry_t              entry;
    logic     [GRAM_W-1:0] re;
    logic     [GRAM_W-1:0] im;
    {im, re} = word;
    entry.re = L_W'(re) ^ L_W'(re >> L_W) ^ L_W'(re >> (2 * L_W));
    entry.im = L_W'(im) ^ L_W'(im >> L_W) ^ L_W'(im >> (2 * L_W));
    return entry;
  endfunction

  // Downlink set results from the Gram header and the pivot floor
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_info_t fold_set(gram_meta_t meta, logic [31:0] floor);
    set_info_t set;
    set.sh   = SHIFT_SH_W'(meta.max_diag) ^ SHIFT_SH_W'(meta.max_diag >> SHIFT_SH_W);
    set.pre  = SHIFT_SH_W'(meta.dl_reg) ^ SHIFT_SH_W'(meta.ul_noise) ^ SHIFT_SH_W'(floor);
    set.kmin = RSQRT_K_W'(meta.max_diag >> (2 * SHIFT_SH_W)) ^ RSQRT_K_W'(floor >> SHIFT_SH_W);
    set.hits = (LAYER_W + 1)'(floor >> 24);
    return set;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Factor port registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_release_o <= 1'b0;
      gram_read_o    <= 1'b0;
      gram_addr_o    <= '0;
      fac_valid_o    <= 1'b0;
      fac_info_o     <= '0;
      active_o       <= 1'b0;
    end else begin
      gram_release_o         <= fac_release_i;
      gram_read_o            <= fac_read_i;
      gram_addr_o            <= fac_addr_i;
      fac_valid_o            <= gram_valid_i;
      fac_info_o.num_layer   <= gram_meta_i.num_layer;
      fac_info_o.collapsed   <= gram_meta_i.collapsed;
      fac_info_o.set[SET_DL] <= fold_set(gram_meta_i, ctrl_i.pivot_floor);
      fac_info_o.set[SET_UL] <= '0;
      active_o               <= gram_valid_i || fac_read_i || fac_release_i;
    end
  end

  l_entry_t dl_entry_q;

  always_ff @(posedge clk) begin
    if (fac_read_i) begin
      dl_entry_q <= fold_entry(gram_data_i);
    end
  end

  always_comb begin
    fac_data_o         = '0;
    fac_data_o[SET_DL] = dl_entry_q;
  end

endmodule
/* verilator lint_on DECLFILENAME */
