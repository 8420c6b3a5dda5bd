// ============================================================================
// ivm_num_pkg.sv
// Factor formats shared by Cholesky and solve
// ============================================================================

package ivm_num_pkg;

  import ivm_pkg::*;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------

  localparam int L_W = 18;
  localparam int L_IQ_W = 2 * L_W;
  localparam int RSQRT_Y_W = 17;
  localparam int RSQRT_K_W = 5;
  localparam int SHIFT_SH_W = 7;
  localparam int HITS_W = 6;
  localparam int NUM_SET = 2;
  localparam int SET_DL = 0;
  localparam int SET_UL = 1;

  // --------------------------------------------------------------------------
  // Factor storage
  // --------------------------------------------------------------------------

  // One lower-triangle entry of one set. The diagonal slot holds the
  // reciprocal of the pivot as mantissa and exponent instead of L[j][j].
  typedef struct packed {
    logic signed [L_W-1:0] im;
    logic signed [L_W-1:0] re;
  } l_entry_t;

  typedef struct packed {
    logic [L_IQ_W-RSQRT_Y_W-RSQRT_K_W-1:0] zero;
    logic [RSQRT_K_W-1:0]                  k;
    logic [RSQRT_Y_W-1:0]                  y;
  } l_diag_t;

  typedef l_entry_t [NUM_SET-1:0] l_word_t;

  // Per set results besides L
  typedef struct packed {
    logic signed [SHIFT_SH_W-1:0] sh;
    logic signed [SHIFT_SH_W-1:0] pre;
    logic [RSQRT_K_W-1:0]         kmin;
    logic [LAYER_W:0]             hits;
  } set_info_t;

  typedef struct packed {
    logic [LAYER_W:0]        num_layer;
    logic [MAX_LAYER-1:0]    collapsed;
    set_info_t [NUM_SET-1:0] set;
  } chol_info_t;

  // What the factorization needs of a buffered Gram matrix besides its entries
  typedef struct packed {
    logic [LAYER_W:0]     num_layer;
    logic [GRAM_W-1:0]    dl_reg;
    logic [GRAM_W-1:0]    ul_noise;
    logic [GRAM_W-1:0]    max_diag;
    logic [MAX_LAYER-1:0] collapsed;
  } gram_meta_t;

  // --------------------------------------------------------------------------
  // Solve result tags
  // --------------------------------------------------------------------------

  typedef enum logic [2:0] {
    RESULT_NONE        = 3'd0,
    RESULT_LAYER_POWER = 3'd1,
    RESULT_GAIN        = 3'd2,
    RESULT_UL_PEAK     = 3'd3,
    RESULT_DL_PEAK     = 3'd4,
    RESULT_FWD         = 3'd5,
    RESULT_ROW_PEAK    = 3'd6
  } result_kind_e;

  typedef struct packed {
    logic               read;
    result_kind_e       kind;
    logic [LAYER_W-1:0] layer;
  } result_tag_t;

  typedef struct packed {
    logic               read;
    ivm_dir_e           dir;
    logic [LAYER_W-1:0] layer;
    logic [1:0]         quarter;
  } read_tag_t;

  // Row gain of the uplink forward pass, 0 to ROW_GAIN_MAX bits above the set prescale
  localparam int ROW_GAIN_W = 2;
  localparam int ROW_GAIN_MAX = 2;

  // Shifts of one set at a row gain of zero, fixed for the group
  typedef struct packed {
    logic signed [SHIFT_SH_W-1:0] pre;
    logic [VEC_SHIFT_W-1:0]       prescale_shift;
    logic signed [SHIFT_SH_W-1:0] fwd_scale_offset;
    logic [VEC_SHIFT_W-1:0]       fwd_update;
    logic [VEC_SHIFT_W-1:0]       bwd_scale_base;
    logic [VEC_SHIFT_W-1:0]       bwd_update;
    logic [VEC_SHIFT_W-1:0]       cal_shift;
  } set_shift_t;

  // One vector engine operation of the solve program, before its coefficient
  typedef enum logic [3:0] {
    COEF_NONE       = 4'd0,
    COEF_FWD_SCALE  = 4'd1,
    COEF_FWD_UPDATE = 4'd2,
    COEF_BWD_SCALE  = 4'd3,
    COEF_BWD_UPDATE = 4'd4,
    COEF_NORM       = 4'd5,
    COEF_BETA       = 4'd6,
    COEF_PRESCALE   = 4'd7,
    COEF_RESCALE    = 4'd8,
    COEF_CAL        = 4'd9
  } coef_kind_e;

  typedef struct packed {
    ivm_vop_e              op;
    logic [VEC_ROW_W-1:0]  row_a;
    logic [VEC_ROW_W-1:0]  row_b;
    logic [VEC_ROW_W-1:0]  row_w;
    logic                  first;
    logic                  last;
    logic [1:0]            quarter;
    logic [VEC_TAG_W-1:0]  tag;
    coef_kind_e            coef;
    logic                  set;
    logic [LAYER_W-1:0]    layer;
    logic [ROW_GAIN_W-1:0] gain;
  } solve_step_t;

  function automatic logic step_reads_b(ivm_vop_e op);
    return (op == VOP_DOT) || (op == VOP_UPDATE) || (op == VOP_CMUL);
  endfunction

  function automatic logic step_writes(ivm_vop_e op);
    return (op == VOP_COPY) || (op == VOP_SCALE) || (op == VOP_UPDATE) || (op == VOP_WRITE)
        || (op == VOP_CMUL);
  endfunction

  function automatic logic [VEC_ROW_W-1:0] step_write_row(ivm_vop_e op, logic [VEC_ROW_W-1:0] row_b,
                                                          logic [VEC_ROW_W-1:0] row_w);
    return (op == VOP_CMUL) ? row_w : row_b;
  endfunction

  // --------------------------------------------------------------------------
  // Calibration
  // --------------------------------------------------------------------------

  // Tag of the calibration row writes of ivm_load. No other requester issues
  // VOP_WRITE with a nonzero tag, so the weight engine can pick the copy
  // responses out of the stream of any owner.
  localparam logic [VEC_TAG_W-1:0] CAL_COPY_TAG = VEC_TAG_W'(1);

  // Calibration row elements hold the Q2.14 coefficient two bits up, so 1.0
  // is 2^16 and the calibrated prescale shift 16 - pre is never negative
  localparam int CAL_ROW_UP = 2;
  localparam int CAL_ROW_ONE_BITS = CAL_FRAC + CAL_ROW_UP;

  // --------------------------------------------------------------------------
  // Triangle addressing
  // --------------------------------------------------------------------------

  // Lower triangle with diagonal, row-major: (i, m) with m <= i
  function automatic int unsigned lower_base(int unsigned row);
    return (row * (row + 1)) >> 1;
  endfunction

  function automatic int unsigned tri_size(int unsigned num_layer);
    return (num_layer * (num_layer + 1)) >> 1;
  endfunction

endpackage
