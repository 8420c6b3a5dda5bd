// ============================================================================
// ivm_solve.sv
// Triangular solves, weight forming and write-out
// ============================================================================

module ivm_solve
  import ivm_pkg::*;
  import ivm_num_pkg::*;
#(
    parameter ivm_cfg_t CFG          = CFG_FULL,
    parameter type      ctrl_t       = ivm_pkg::ivm_ctrl_t,
    parameter type      engine_job_t = ivm_pkg::ivm_engine_job_t,
    parameter type      vop_req_t    = ivm_pkg::ivm_vop_req_t,
    parameter type      vop_rsp_t    = ivm_pkg::ivm_vop_rsp_t,
    parameter type      gram_entry_t = ivm_pkg::ivm_gram_entry_t,
    parameter type      ws_wr_t      = ivm_pkg::ivm_ws_wr_t,
    parameter type      side_wr_t    = ivm_pkg::ivm_side_wr_t
) (
    input  logic              clk,
    input  logic              rst_n,
    input  ctrl_t             ctrl_i,
    input  gram_entry_t       gram_i,
    output logic              factor_ready_o,
    input  engine_job_t       job_i,
    output logic              job_ready_o,
    output logic              done_o,
    output vop_req_t          vop_req_o,
    input  vop_rsp_t          vop_rsp_i,
    output ws_wr_t            ws_wr_o,
    output side_wr_t          side_wr_o,
    output logic        [5:0] pivot_hits_o,
    output logic              chol_active_o,
    input  logic              chol_clk_en_i,
    input  logic              cal_ready_i,
    output logic              cal_read_done_o
);

  // --------------------------------------------------------------------------
  // Sizes and types
  // --------------------------------------------------------------------------

  localparam int NL = CFG.NUM_LAYER;
  localparam int NQ = CFG.NUM_ANT / WS_ANT_WORD;
  localparam int TRI = tri_size(NL);
  localparam int TRI_AW = $clog2(TRI);
  localparam int PENDING_W = 8;

  typedef logic [LAYER_W-1:0] layer_t;
  typedef logic [LAYER_W:0] layer_count_t;
  typedef logic [TRI_AW-1:0] tri_addr_t;
  typedef logic [VEC_ROW_W-1:0] row_t;
  typedef logic [MAX_LAYER-1:0] user_mask_t;
  typedef logic [RSQRT_K_W-1:0] k_t;

  localparam user_mask_t LAYER_MASK = user_mask_t'((1 << NL) - 1);

  // T = X 2^Fb holds the true uplink weights times 2^(Fb + sh + E)
  function automatic logic signed [SHIFT_SH_W-1:0] row_exponent(logic signed [SHIFT_SH_W-1:0] sh,
                                                                k_t kmin);
    logic signed [SHIFT_SH_W-1:0] half;
    logic signed [SHIFT_SH_W-1:0] base;
    half = sh >>> 1;
    base = (kmin > k_t'(2)) ? SHIFT_SH_W'(14) + SHIFT_SH_W'(kmin) : SHIFT_SH_W'(16);
    return base + half;
  endfunction

  // Forward rows hold Y 2^FWD_ROW_BITS. Before the backward pass every row
  // is shifted down by BWD_HEADROOM, because the backward partial sums of an
  // ill-conditioned set grow past the bound on Y.
  localparam int FWD_ROW_BITS = 16;
  localparam int BWD_HEADROOM = 4;
  localparam int BWD_ROW_BITS = FWD_ROW_BITS - BWD_HEADROOM;

  function automatic set_shift_t set_shifts(logic signed [SHIFT_SH_W-1:0] sh,
                                            logic signed [SHIFT_SH_W-1:0] pre, k_t kmin);
    set_shift_t                    shifts;
    logic signed [ SHIFT_SH_W-1:0] half;
    logic        [VEC_SHIFT_W-1:0] base;
    half = sh >>> 1;
    base = (kmin > k_t'(2)) ? VEC_SHIFT_W'(14) + VEC_SHIFT_W'(kmin) : VEC_SHIFT_W'(16);
    shifts.pre = pre;
    shifts.prescale_shift = (pre < 0) ? VEC_SHIFT_W'(-pre) : '0;
    shifts.fwd_scale_offset = half + pre + SHIFT_SH_W'(16 - FWD_ROW_BITS);
    shifts.fwd_update = VEC_SHIFT_W'(SHIFT_SH_W'(FWD_ROW_BITS) - pre - half);
    shifts.bwd_scale_base = VEC_SHIFT_W'(16 + BWD_ROW_BITS) - base;
    shifts.bwd_update = base - VEC_SHIFT_W'(BWD_ROW_BITS);
    shifts.cal_shift = VEC_SHIFT_W'(SHIFT_SH_W'(CAL_ROW_ONE_BITS) - pre);
    return shifts;
  endfunction

  // --------------------------------------------------------------------------
  // Factorization
  // --------------------------------------------------------------------------

  localparam int GRAM_WORD_W = 2 * GRAM_W;

  logic                         gram_valid;
  gram_meta_t                   gram_meta;
  logic                         gram_release;
  logic                         gram_read;
  tri_addr_t                    gram_addr;
  logic       [GRAM_WORD_W-1:0] gram_data;
  logic                         fac_valid;
  chol_info_t                   fac_info;
  logic                         fac_release_q;
  logic                         fac_read;
  tri_addr_t                    fac_addr;
  l_word_t                      fac_data;

  ivm_solve_gram #(
      .CFG         (CFG),
      .gram_entry_t(gram_entry_t)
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

  logic chol_clk;

  ivm_clock_gate u_chol_gate (
      .clk    (clk),
      .en     (chol_clk_en_i),
      .test_en(1'b0),
      .gclk   (chol_clk)
  );

  ivm_chol #(
      .CFG        (CFG),
      .ctrl_t     (ctrl_t),
      .chol_info_t(chol_info_t)
  ) u_chol (
      .clk           (chol_clk),
      .rst_n         (rst_n),
      .ctrl_i        (ctrl_i),
      .gram_valid_i  (gram_valid),
      .gram_meta_i   (gram_meta),
      .gram_release_o(gram_release),
      .gram_read_o   (gram_read),
      .gram_addr_o   (gram_addr),
      .gram_data_i   (gram_data),
      .fac_valid_o   (fac_valid),
      .fac_info_o    (fac_info),
      .fac_release_i (fac_release_q),
      .fac_read_i    (fac_read),
      .fac_addr_i    (fac_addr),
      .fac_data_o    (fac_data),
      .active_o      (chol_active_o)
  );

  // --------------------------------------------------------------------------
  // Job
  // --------------------------------------------------------------------------

  typedef enum logic [2:0] {
    JOB_IDLE   = 3'd0,
    JOB_FACTOR = 3'd1,
    JOB_RUN    = 3'd2,
    JOB_DRAIN  = 3'd3,
    JOB_SIDE   = 3'd4
  } job_state_e;

  job_state_e                    job_state_q;
  // The buffer index has been used up by the load phase
  /* verilator lint_off UNUSEDSIGNAL */
  ivm_group_t                    group_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          copy_q;
  layer_t                        last_layer_q;
  layer_t       [ MAX_LAYER-1:0] user_of_layer_q;
  user_mask_t                    active_q;
  set_shift_t   [   NUM_SET-1:0] shift_q;
  logic         [    HITS_W-1:0] hits_q;
  logic                          job_accept;
  logic                          factor_start;
  logic                          settled;
  logic                          program_done;
  logic                          post_busy;
  logic signed  [SHIFT_SH_W-1:0] ul_row_exp;

  layer_count_t                  job_layers;
  layer_t       [ MAX_LAYER-1:0] job_users;

  assign job_ready_o  = (job_state_q == JOB_IDLE);
  assign job_accept   = job_i.valid && job_ready_o;
  assign factor_start = (job_state_q == JOB_FACTOR) && fac_valid;
  assign ul_row_exp   = row_exponent(fac_info.set[SET_UL].sh, fac_info.set[SET_UL].kmin);

  // Layer k is the k-th set bit of the mask
  always_comb begin
    job_layers = '0;
    job_users  = '0;
    for (int user = 0; user < NL; user++) begin
      if (job_i.group_info.task_info.own_mask[user]) begin
        job_users[job_layers[LAYER_W-1:0]] = layer_t'(user);
        job_layers                         = job_layers + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_state_q     <= JOB_IDLE;
      group_q         <= '0;
      copy_q          <= 1'b0;
      last_layer_q    <= '0;
      user_of_layer_q <= '0;
      active_q        <= '0;
      shift_q         <= '0;
      hits_q          <= '0;
      done_o          <= 1'b0;
    end else begin
      done_o <= 1'b0;
      unique case (job_state_q)
        JOB_IDLE: begin
          if (job_accept) begin
            group_q         <= job_i.group_info;
            copy_q          <= job_i.copy;
            last_layer_q    <= layer_t'(job_layers - 1'b1);
            user_of_layer_q <= job_users;
            active_q        <= user_mask_t'((1 << job_layers) - 1);
            job_state_q     <= job_i.group_info.muted ? JOB_SIDE : JOB_FACTOR;
          end
        end
        JOB_FACTOR: begin
          if (fac_valid) begin
            for (int set = 0; set < NUM_SET; set++) begin
              shift_q[set] <=
                  set_shifts(fac_info.set[set].sh, fac_info.set[set].pre, fac_info.set[set].kmin);
            end
            hits_q      <= HITS_W'(fac_info.set[SET_DL].hits) + HITS_W'(fac_info.set[SET_UL].hits);
            job_state_q <= JOB_RUN;
          end
        end
        JOB_RUN: begin
          if (program_done) begin
            job_state_q <= JOB_DRAIN;
          end
        end
        JOB_DRAIN: begin
          if (settled) begin
            done_o      <= 1'b1;
            job_state_q <= JOB_SIDE;
          end
        end
        JOB_SIDE: begin
          done_o      <= group_q.muted;
          job_state_q <= JOB_IDLE;
        end
        default: job_state_q <= JOB_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Program
  // --------------------------------------------------------------------------

  // Both sets run their substitutions as two streams that share the issue
  // slot, then the downlink rows are normalized and both sets read out
  typedef enum logic [3:0] {
    PH_STREAMS   = 4'd0,
    PH_WAIT_NORM = 4'd1,
    PH_NORM      = 4'd2,
    PH_DL_PEAK   = 4'd3,
    PH_WAIT_BETA = 4'd4,
    PH_BETA      = 4'd5,
    PH_DL_READ   = 4'd6,
    PH_UL_READ   = 4'd7,
    PH_DONE      = 4'd8
  } phase_e;

  phase_e            phase_q;
  layer_t            layer_q;
  logic        [1:0] quarter_q;
  logic              advance;
  logic              running;
  logic              step_go;
  solve_step_t       step;
  logic              r_valid_q;
  solve_step_t       r_step_q;
  logic              r_move;
  logic              accepted;
  logic              last_layer;
  logic              last_quarter;
  logic              norm_ready;
  logic              beta_ready;
  logic              beta_skip;

  assign last_layer   = (layer_q == last_layer_q);
  assign last_quarter = (quarter_q == 2'(NQ - 1));
  assign program_done = (phase_q == PH_DONE);
  assign running      = (job_state_q == JOB_RUN);
  assign advance      = !r_valid_q || r_move;

  function automatic row_t work_row(logic set, layer_t layer);
    return (set ? row_t'(ROW_UL) : row_t'(ROW_DL)) + row_t'(layer);
  endfunction

  // Own row of every layer, in the copy the load phase filled
  logic [MAX_LAYER-1:0][VEC_ROW_W-1:0] own_rows;

  always_comb begin
    for (int layer = 0; layer < MAX_LAYER; layer++) begin
      own_rows[layer] = (copy_q ? row_t'(ROW_OWN1) : row_t'(ROW_OWN0))
                      + row_t'(user_of_layer_q[layer]);
    end
  end

  // --------------------------------------------------------------------------
  // Row peaks and gains
  // --------------------------------------------------------------------------

  // The largest lane power P of every own row sets the uplink forward gain of
  // that row, min(max(q - pre, 0), 2) with q = floor((32 - bitlen(P)) / 2)
  localparam int PEAK_SHIFT_W = SHIFT_SH_W;

  typedef logic [ROW_GAIN_W-1:0] gain_t;

  result_tag_t                    rsp_tag;
  logic                           row_peak;
  logic                           fwd_rsp;
  logic signed [PEAK_SHIFT_W-1:0] peak_shift;
  logic        [   MAX_LAYER-1:0] peak_ready_q;
  logic                           gained_q;
  gain_t       [   MAX_LAYER-1:0] row_gain_q;
  gain_t                          peak_gain;

  assign rsp_tag  = result_tag_t'(vop_rsp_i.tag);
  assign row_peak = vop_rsp_i.valid && !rsp_tag.read && (rsp_tag.kind == RESULT_ROW_PEAK);
  assign fwd_rsp  = vop_rsp_i.valid && !rsp_tag.read && (rsp_tag.kind == RESULT_FWD);

  function automatic logic signed [PEAK_SHIFT_W-1:0] peak_exponent(logic [VEC_POWER_W-1:0] peak);
    logic signed [PEAK_SHIFT_W-1:0] length;
    length = '0;
    for (int position = 0; position < VEC_POWER_W; position++) begin
      if (peak[position]) begin
        length = PEAK_SHIFT_W'(position + 1);
      end
    end
    return (PEAK_SHIFT_W'(32) - length) >>> 1;
  endfunction

  function automatic gain_t row_gain(logic signed [PEAK_SHIFT_W-1:0] exponent,
                                     logic signed [SHIFT_SH_W-1:0] pre);
    logic signed [PEAK_SHIFT_W:0] excess;
    excess = (PEAK_SHIFT_W + 1)'(exponent) - (PEAK_SHIFT_W + 1)'(pre);
    if (excess < 0) begin
      return '0;
    end else if (excess > (PEAK_SHIFT_W + 1)'(ROW_GAIN_MAX)) begin
      return gain_t'(ROW_GAIN_MAX);
    end
    return gain_t'(excess);
  endfunction

  assign peak_shift = peak_exponent(vop_rsp_i.power_max);
  // A collapsed layer has no peak and takes no gain, so it cannot call a repeat
  assign peak_gain  = (vop_rsp_i.power_max == '0) ? '0 : row_gain(peak_shift, shift_q[SET_UL].pre);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_ready_q <= '0;
      row_gain_q   <= '0;
      gained_q     <= 1'b0;
    end else if (factor_start) begin
      peak_ready_q <= '0;
      gained_q     <= 1'b0;
    end else if (row_peak) begin
      peak_ready_q[rsp_tag.layer] <= 1'b1;
      row_gain_q[rsp_tag.layer]   <= peak_gain;
      gained_q                    <= gained_q || (peak_gain != '0);
    end
  end

  // --------------------------------------------------------------------------
  // Substitution streams
  // --------------------------------------------------------------------------

  // An engine op reads a row only once an earlier write to it has landed, so
  // it is taken five cycles after the write at the earliest. A step reaches
  // the engine two cycles after its issue, so it waits while a write to a row
  // it reads sits in either stage or was taken in the last two cycles. The
  // issue picks the stream that will not wait, which hides the gap after every
  // pivot scale behind the other set. The engine interlock keeps the result
  // right whatever this guess.
  localparam int HAZARD_GAP = 5;
  localparam int HISTORY = HAZARD_GAP - 3;
  localparam int UL_LAG = 5;

  logic        [NUM_SET-1:0] stream_valid;
  logic        [NUM_SET-1:0] stream_busy;
  logic        [NUM_SET-1:0] stream_prescale;
  solve_step_t [NUM_SET-1:0] stream_step;
  logic        [NUM_SET-1:0] stream_fac_read;
  tri_addr_t   [NUM_SET-1:0] stream_fac_addr;
  logic        [NUM_SET-1:0] stream_ready;
  logic        [NUM_SET-1:0] stream_advance;
  logic                      stream_pick;
  logic                      last_pick_q;
  logic        [NUM_SET-1:0] stream_start;
  logic        [ UL_LAG-1:0] ul_start_q;
  logic        [HISTORY+1:0] recent_valid;
  row_t        [HISTORY+1:0] recent_row;
  logic        [HISTORY-1:0] taken_valid_q;
  row_t        [HISTORY-1:0] taken_row_q;

  // The uplink stream starts a few cycles after the downlink stream. In
  // lockstep both would reach every pivot scale together and stall together.
  assign stream_start[SET_DL] = factor_start;
  assign stream_start[SET_UL] = ul_start_q[UL_LAG-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ul_start_q <= '0;
    end else begin
      ul_start_q <= {ul_start_q[UL_LAG-2:0], factor_start};
    end
  end

  function automatic logic recently_written(row_t row, logic [HISTORY+1:0] valid,
                                            row_t [HISTORY+1:0] rows);
    for (int slot = 0; slot < HISTORY + 2; slot++) begin
      if (valid[slot] && (rows[slot] == row)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  for (genvar set = 0; set < NUM_SET; set++) begin : g_stream
    ivm_solve_stream #(
        .CFG   (CFG),
        .UPLINK(set == SET_UL)
    ) u_stream (
        .clk         (clk),
        .rst_n       (rst_n),
        .start_i     (stream_start[set]),
        .last_layer_i(last_layer_q),
        .own_row_i   (own_rows),
        .peak_ready_i(peak_ready_q),
        .gain_i      (row_gain_q),
        .fwd_rsp_i   (fwd_rsp && (set == SET_UL)),
        .fwd_sat_i   (vop_rsp_i.sat),
        .gained_i    (gained_q),
        .cal_enable_i((set == SET_DL) && group_q.task_info.cal.enable),
        .cal_row_i   (group_q.task_info.cal.row),
        .cal_ready_i (cal_ready_i),
        .advance_i   (stream_advance[set]),
        .busy_o      (stream_busy[set]),
        .prescale_o  (stream_prescale[set]),
        .valid_o     (stream_valid[set]),
        .step_o      (stream_step[set]),
        .fac_read_o  (stream_fac_read[set]),
        .fac_addr_o  (stream_fac_addr[set])
    );

    assign stream_ready[set] = stream_valid[set] && !recently_written(
        stream_step[set].row_a, recent_valid, recent_row
    ) && !(step_reads_b(
        stream_step[set].op
    ) && recently_written(
        stream_step[set].row_b, recent_valid, recent_row
    ));
  end

  // Alternate when both can go
  assign stream_pick = (stream_ready[SET_DL] && stream_ready[SET_UL]) ? !last_pick_q
                                                                      : stream_ready[SET_UL];

  always_comb begin
    stream_advance = '0;
    if (running && (phase_q == PH_STREAMS) && advance && (|stream_ready)) begin
      stream_advance[stream_pick] = 1'b1;
    end
  end

  // Writes in the coefficient stage, in the request register, and taken
  assign recent_valid = {
    taken_valid_q,
    vop_req_o.valid && step_writes(vop_req_o.op),
    r_valid_q && step_writes(r_step_q.op)
  };
  assign recent_row = {
    taken_row_q,
    step_write_row(vop_req_o.op, vop_req_o.row_b, vop_req_o.row_w),
    step_write_row(r_step_q.op, r_step_q.row_b, r_step_q.row_w)
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_pick_q   <= 1'b0;
      taken_valid_q <= '0;
      taken_row_q   <= '0;
    end else begin
      if (|stream_advance) begin
        last_pick_q <= stream_pick;
      end
      taken_valid_q <= {taken_valid_q[HISTORY-2:0], accepted && step_writes(vop_req_o.op)};
      taken_row_q <= {
        taken_row_q[HISTORY-2:0], step_write_row(vop_req_o.op, vop_req_o.row_b, vop_req_o.row_w)
      };
    end
  end

  // --------------------------------------------------------------------------
  // Program counter
  // --------------------------------------------------------------------------

  logic phase_issue;

  always_comb begin
    unique case (phase_q)
      PH_UL_READ, PH_NORM, PH_DL_PEAK, PH_BETA, PH_DL_READ: phase_issue = 1'b1;
      default:                                              phase_issue = 1'b0;
    endcase
  end

  assign step_go = (|stream_advance) || (running && phase_issue && advance);

  // Weight word read tag
  read_tag_t word_tag;

  assign word_tag = '{
          read: 1'b1,
          dir: ivm_dir_e'(phase_q == PH_UL_READ),
          layer: layer_q,
          quarter: quarter_q
      };

  always_comb begin
    step       = '0;
    step.layer = layer_q;
    fac_read   = 1'b0;
    fac_addr   = '0;
    unique case (phase_q)
      PH_STREAMS: begin
        step     = stream_step[stream_pick];
        fac_read = (|stream_advance) && stream_fac_read[stream_pick];
        fac_addr = stream_fac_addr[stream_pick];
      end
      PH_UL_READ, PH_DL_READ: begin
        step.op      = VOP_READ;
        step.set     = (phase_q == PH_UL_READ);
        step.row_a   = work_row(step.set, layer_q);
        step.quarter = quarter_q;
        step.tag     = VEC_TAG_W'(word_tag);
      end
      PH_DL_PEAK: begin
        step.op    = VOP_POWER;
        step.row_a = work_row(1'b0, layer_q);
        step.first = (layer_q == '0);
        step.last  = last_layer;
        if (last_layer) begin
          step.tag = VEC_TAG_W'(result_tag_t'{read: 1'b0, kind: RESULT_DL_PEAK, layer: '0});
        end
      end
      PH_NORM, PH_BETA: begin
        step.op    = VOP_SCALE;
        step.row_a = work_row(1'b0, layer_q);
        step.row_b = work_row(1'b0, layer_q);
        step.coef  = (phase_q == PH_NORM) ? COEF_NORM : COEF_BETA;
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q       <= PH_DONE;
      layer_q       <= '0;
      quarter_q     <= '0;
      fac_release_q <= 1'b0;
    end else begin
      fac_release_q <= 1'b0;
      if (factor_start) begin
        phase_q   <= PH_STREAMS;
        layer_q   <= '0;
        quarter_q <= '0;
      end else if (running) begin
        unique case (phase_q)
          PH_STREAMS: begin
            // The last coefficient read has been issued
            if (!(|stream_busy) && (ul_start_q == '0)) begin
              phase_q       <= PH_WAIT_NORM;
              fac_release_q <= 1'b1;
            end
          end
          PH_UL_READ, PH_DL_READ: begin
            if (step_go) begin
              quarter_q <= last_quarter ? '0 : quarter_q + 1'b1;
              if (last_quarter) begin
                layer_q <= last_layer ? '0 : layer_q + 1'b1;
                if (last_layer) begin
                  phase_q <= (phase_q == PH_DL_READ) ? PH_UL_READ : PH_DONE;
                end
              end
            end
          end
          PH_WAIT_NORM: begin
            if (norm_ready) begin
              phase_q <= PH_NORM;
            end
          end
          PH_NORM, PH_DL_PEAK, PH_BETA: begin
            if (step_go) begin
              layer_q <= last_layer ? '0 : layer_q + 1'b1;
              if (last_layer) begin
                phase_q <= (phase_q == PH_NORM)    ? PH_DL_PEAK
                         : (phase_q == PH_DL_PEAK) ? PH_WAIT_BETA : PH_DL_READ;
              end
            end
          end
          PH_WAIT_BETA: begin
            // A common factor of one leaves the rows as they are
            if (beta_ready) begin
              phase_q <= beta_skip ? PH_DL_READ : PH_BETA;
            end
          end
          default: ;
        endcase
      end
    end
  end

  // --------------------------------------------------------------------------
  // Coefficients
  // --------------------------------------------------------------------------

  l_entry_t                                   entry;
  logic        [RSQRT_Y_W-1:0]                diag_y;
  k_t                                         diag_k;
  vop_req_t                                   request;
  logic        [MAX_LAYER-1:0][RSQRT_Y_W-1:0] norm_y;
  logic        [MAX_LAYER-1:0][RSQRT_K_W-1:0] norm_k;
  logic        [MAX_LAYER-1:0]                norm_zero;
  logic        [RSQRT_Y_W-1:0]                beta;
  logic signed [ SHIFT_SH_W:0]                fwd_scale;
  logic signed [ SHIFT_SH_W:0]                row_pre;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else if (advance) begin
      r_valid_q <= step_go;
    end
  end

  always_ff @(posedge clk) begin
    if (step_go && advance) begin
      r_step_q <= step;
    end
  end

  assign entry = fac_data[r_step_q.set];
  assign diag_y = entry[RSQRT_Y_W-1:0];
  assign diag_k = entry[RSQRT_Y_W+:RSQRT_K_W];
  assign fwd_scale = (SHIFT_SH_W + 1)'(diag_k)
                   + (SHIFT_SH_W + 1)'(shift_q[r_step_q.set].fwd_scale_offset)
                   + (SHIFT_SH_W + 1)'(r_step_q.gain);
  assign row_pre = (SHIFT_SH_W + 1)'(shift_q[r_step_q.set].pre) + (SHIFT_SH_W + 1)'(r_step_q.gain);

  always_comb begin
    request         = '0;
    request.valid   = 1'b1;
    request.op      = r_step_q.op;
    request.row_a   = r_step_q.row_a;
    request.row_b   = r_step_q.row_b;
    request.row_w   = r_step_q.row_w;
    request.first   = r_step_q.first;
    request.last    = r_step_q.last;
    request.quarter = r_step_q.quarter;
    request.tag     = r_step_q.tag;
    unique case (r_step_q.coef)
      COEF_FWD_SCALE: begin
        request.coef_re = VEC_ELEM_W'(diag_y);
        request.shift   = (fwd_scale < 0) ? '0 : VEC_SHIFT_W'(fwd_scale);
      end
      COEF_FWD_UPDATE: begin
        request.coef_re = entry.re;
        request.coef_im = entry.im;
        request.shift   = shift_q[r_step_q.set].fwd_update - VEC_SHIFT_W'(r_step_q.gain);
      end
      COEF_BWD_SCALE: begin
        request.coef_re = VEC_ELEM_W'(diag_y);
        request.shift   = VEC_SHIFT_W'(diag_k) + shift_q[r_step_q.set].bwd_scale_base;
      end
      COEF_BWD_UPDATE: begin
        request.coef_re = entry.re;
        request.coef_im = -entry.im;
        request.shift   = shift_q[r_step_q.set].bwd_update;
      end
      COEF_NORM: begin
        if (!norm_zero[r_step_q.layer]) begin
          request.coef_re = VEC_ELEM_W'(norm_y[r_step_q.layer]);
          request.shift   = VEC_SHIFT_W'(norm_k[r_step_q.layer]);
        end
      end
      COEF_BETA: begin
        request.coef_re = VEC_ELEM_W'(beta);
        request.shift   = VEC_SHIFT_W'(16);
      end
      COEF_PRESCALE: begin
        request.coef_re = (row_pre > 0) ? VEC_ELEM_W'(1) << row_pre : VEC_ELEM_W'(1);
        request.shift   = (shift_q[r_step_q.set].prescale_shift > VEC_SHIFT_W'(r_step_q.gain))
                        ? shift_q[r_step_q.set].prescale_shift - VEC_SHIFT_W'(r_step_q.gain) : '0;
      end
      COEF_RESCALE: begin
        request.coef_re = VEC_ELEM_W'(1);
        request.shift   = VEC_SHIFT_W'(BWD_HEADROOM);
      end
      COEF_CAL: begin
        request.shift = shift_q[SET_DL].cal_shift;
      end
      default: ;
    endcase
  end

  // --------------------------------------------------------------------------
  // Requests to the vector engine
  // --------------------------------------------------------------------------

  logic [PENDING_W-1:0] pending_q;

  // The factor macro holds its read data while the coefficient stage waits
  assign accepted = vop_req_o.valid && vop_rsp_i.ready;
  assign r_move   = r_valid_q && (!vop_req_o.valid || accepted);
  assign settled  = !r_valid_q && !vop_req_o.valid && (pending_q == '0) && !post_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vop_req_o <= '0;
    end else if (r_move) begin
      vop_req_o <= request;
    end else if (accepted) begin
      vop_req_o.valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_q + PENDING_W'(accepted) - PENDING_W'(vop_rsp_i.valid);
    end
  end

  // --------------------------------------------------------------------------
  // Calibration row reads
  // --------------------------------------------------------------------------

  // High once the vector engine has taken the last calibrated prescale of
  // the job, after which its calibration row may be rewritten
  logic cal_pending;

  assign cal_pending = stream_prescale[SET_DL] || (r_valid_q && (r_step_q.op == VOP_CMUL))
                    || (vop_req_o.valid && (vop_req_o.op == VOP_CMUL));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cal_read_done_o <= 1'b0;
    end else begin
      cal_read_done_o <= (job_state_q inside {JOB_RUN, JOB_DRAIN, JOB_SIDE}) && !cal_pending;
    end
  end

  // --------------------------------------------------------------------------
  // Results and write-out
  // --------------------------------------------------------------------------

  ivm_solve_post #(
      .CFG      (CFG),
      .ctrl_t   (ctrl_t),
      .vop_rsp_t(vop_rsp_t),
      .ws_wr_t  (ws_wr_t),
      .side_wr_t(side_wr_t)
  ) u_post (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctrl_i      (ctrl_i),
      .start_i     (factor_start),
      .task_i      (group_q.task_info),
      .group_exp_i (group_q.group_exp),
      .ul_row_exp_i(ul_row_exp),
      .collapsed_i (fac_info.collapsed & active_q),
      .active_i    (active_q),
      .vop_rsp_i   (vop_rsp_i),
      .norm_y_o    (norm_y),
      .norm_k_o    (norm_k),
      .norm_zero_o (norm_zero),
      .num_layer_i (layer_count_t'(last_layer_q) + 1'b1),
      .beta_o      (beta),
      .norm_ready_o(norm_ready),
      .beta_ready_o(beta_ready),
      .beta_skip_o (beta_skip),
      .busy_o      (post_busy),
      .side_i      (job_state_q == JOB_SIDE),
      .side_muted_i(group_q.muted),
      .side_hits_i (group_q.muted ? '0 : hits_q),
      .ws_wr_o     (ws_wr_o),
      .side_wr_o   (side_wr_o),
      .pivot_hits_o(pivot_hits_o)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */

  assert property (@(posedge clk) disable iff (!rst_n)
                   vop_req_o.valid && !vop_rsp_i.ready |=> vop_req_o.valid && $stable(
      vop_req_o
  ));

  assert property (@(posedge clk) disable iff (!rst_n)
                   r_valid_q && !r_move |=> r_valid_q && $stable(
      r_step_q
  ));

  // Responses only for requests of this phase, never more than were sent
  assert property (@(posedge clk) disable iff (!rst_n)
                   vop_rsp_i.valid |-> (pending_q != '0) || accepted);

  assert property (@(posedge clk) disable iff (!rst_n)
                   vop_req_o.valid |-> (job_state_q == JOB_RUN) || (job_state_q == JOB_DRAIN));

  // The factorization belongs to the job that is waiting for it
  assert property (@(posedge clk) disable iff (!rst_n)
                   factor_start |-> (fac_info.num_layer == layer_count_t'(last_layer_q) + 1'b1));

  assert property (@(posedge clk) disable iff (!rst_n)
                   job_accept |-> (job_i.group_info.task_info.own_mask & ~LAYER_MASK) == '0
                                  && (job_i.group_info.muted
                                      || (job_i.group_info.task_info.own_mask != '0)));

  assert property (@(posedge clk) disable iff (!rst_n)
                   ws_wr_o.valid |-> (job_state_q == JOB_RUN) || (job_state_q == JOB_DRAIN));

  // Products only for the calibrated downlink prescale
  assert property (@(posedge clk) disable iff (!rst_n)
                   vop_req_o.valid && (vop_req_o.op == VOP_CMUL)
                   |-> group_q.task_info.cal.enable && !group_q.muted
                       && (vop_req_o.row_b == row_t'(ROW_CAL) + row_t'(group_q.task_info.cal.row))
                       && (vop_req_o.row_w >= row_t'(ROW_DL))
                       && (vop_req_o.row_w < row_t'(ROW_DL + NL)));

  assert property (@(posedge clk) disable iff (!rst_n)
                   vop_req_o.valid && (vop_req_o.op == VOP_CMUL) |-> !cal_read_done_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
