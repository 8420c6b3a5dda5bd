// ============================================================================
// ivm_pkg.sv
// Configuration, field and handshake types
// ============================================================================

package ivm_pkg;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------

  typedef struct packed {
    int unsigned NUM_ANT;
    int unsigned NUM_LAYER;
    int unsigned NUM_NULL;
    int unsigned NUM_GROUP;
    int unsigned NUM_COLUMN;
    int unsigned GROUP_SUBCARRIERS;
  } ivm_cfg_t;

  localparam ivm_cfg_t CFG_FULL = '{
      NUM_ANT: 64,
      NUM_LAYER: 16,
      NUM_NULL: 8,
      NUM_GROUP: 68,
      NUM_COLUMN: 6,
      GROUP_SUBCARRIERS: 48
  };

  // Selected by the layout flow and the tests, never inside the RTL
  /* verilator lint_off UNUSEDPARAM */
  localparam ivm_cfg_t CFG_LAYOUT = '{
      NUM_ANT: 16,
      NUM_LAYER: 4,
      NUM_NULL: 8,
      NUM_GROUP: 68,
      NUM_COLUMN: 2,
      GROUP_SUBCARRIERS: 48
  };
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Fixed widths
  // --------------------------------------------------------------------------

  // Upper bounds over every preset, so that field types stay preset-free
  localparam int MAX_LAYER = 16;
  localparam int MAX_NULL = 8;
  localparam int MAX_ANT_PORT = 8;

  localparam int SLOT_W = 8;
  localparam int GROUP_W = 7;
  localparam int LAYER_W = 4;
  localparam int LANE_W = 4;
  localparam int NUM_LANE = 16;
  localparam int NULL_W = 3;
  localparam int SYMBOL_CNT_W = 8;
  localparam int SLOT_TIMEOUT_W = 28;

  localparam int SAMPLE_W = 16;
  localparam int IQ_W = 2 * SAMPLE_W;
  localparam int WEIGHT_W = 12;
  localparam int WEIGHT_IQ_W = 2 * WEIGHT_W;
  localparam int EXP_W = 8;
  localparam int ROW_EXP_W = 6;
  localparam int NULL_SHIFT_W = 5;
  localparam int REG_TERM_W = 32;
  localparam int GAIN_W = 24;
  localparam int GAIN_SUM_W = 32;
  localparam int SINR_W = 8;

  // Stream beats
  localparam int CHAN_DATA_W = 512;
  localparam int CHAN_USER_W = 32;
  localparam int CHAN_ANT_BEAT = CHAN_DATA_W / IQ_W;
  // The weights-only build has no sample streams and leaves some unused
  /* verilator lint_off UNUSEDPARAM */
  localparam int LAYER_DATA_W = 512;
  localparam int LAYER_USER_W = 16;
  localparam int MLAYER_USER_W = LAYER_USER_W + NUM_LANE * SINR_W;
  localparam int ANT_DATA_W = 256;
  localparam int ANT_USER_W = 16;
  /* verilator lint_on UNUSEDPARAM */
  localparam int ANT_PER_PORT = ANT_DATA_W / IQ_W;

  // Weight store word: one layer, sixteen antennas
  localparam int WS_ANT_WORD = 16;
  localparam int WS_WORD_W = WS_ANT_WORD * WEIGHT_IQ_W;
  localparam int WS_QUARTER_W = 2;

  // Channel rows held per group: neighbor rows first, then own rows
  localparam int CHAN_ROWS = MAX_NULL + MAX_LAYER;
  localparam int CHAN_ROW_W = 5;

  // Fixed read latencies, in cycles from request to response
  localparam int WS_READ_LATENCY = 2;
  localparam int BUF_READ_LATENCY = 3;

  // AXI4-Lite
  localparam int AXIL_ADDR_W = 12;
  localparam int AXIL_DATA_W = 32;

  // Descriptor
  localparam int DESC_W = 512;
  localparam int DESC_WORDS = DESC_W / 32;
  localparam int DESC_QUEUE_DEPTH = 16;
  localparam int DESC_LEVEL_W = 5;
  localparam int DESC_SEQ_W = 5;

  // Output FIFOs of the apply array, in beats, which the weights-only build
  // leaves unused
  /* verilator lint_off UNUSEDPARAM */
  localparam int APPLY_OUT_DEPTH = 16;
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Derived sizes
  // --------------------------------------------------------------------------

  // Each function reads only the configuration fields it needs
  /* verilator lint_off UNUSEDSIGNAL */

  function automatic int num_ant_port(ivm_cfg_t cfg);
    return cfg.NUM_ANT / ANT_PER_PORT;
  endfunction

  function automatic int chan_beats_per_row(ivm_cfg_t cfg);
    return cfg.NUM_ANT / CHAN_ANT_BEAT;
  endfunction

  function automatic int ws_words_per_layer(ivm_cfg_t cfg);
    return cfg.NUM_ANT / WS_ANT_WORD;
  endfunction

  function automatic int num_pass(ivm_cfg_t cfg);
    return (cfg.NUM_LAYER + cfg.NUM_COLUMN - 1) / cfg.NUM_COLUMN;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Index of the lowest set bit, zero for an empty mask
  function automatic int unsigned lowest_set(logic [31:0] mask);
    lowest_set = 0;
    for (int n = 31; n >= 0; n--) begin
      if (mask[n]) begin
        lowest_set = n;
      end
    end
  endfunction

  // Serial comparison of slot numbers modulo 2^SLOT_W
  function automatic logic slot_later(logic [SLOT_W-1:0] a, logic [SLOT_W-1:0] b);
    logic [SLOT_W-1:0] diff;
    diff = a - b;
    return (diff != '0) && !diff[SLOT_W-1];
  endfunction

  // --------------------------------------------------------------------------
  // Errors
  // --------------------------------------------------------------------------

  typedef enum logic [3:0] {
    ERR_NONE            = 4'd0,
    ERR_LATE_JOB        = 4'd1,
    ERR_DESC_REJECT     = 4'd2,
    ERR_QUEUE_FULL      = 4'd3,
    ERR_GROUP_MALFORMED = 4'd4,
    ERR_GROUP_ORDER     = 4'd5,
    ERR_SYMBOL_LENGTH   = 4'd6,
    ERR_PORT_MISMATCH   = 4'd7,
    ERR_STALE_SLOT      = 4'd8,
    ERR_SYMBOL_COUNT    = 4'd9,
    ERR_WATCHDOG        = 4'd10,
    ERR_AXI             = 4'd11,
    ERR_CAL_RANGE       = 4'd12,
    ERR_CAL_PENDING     = 4'd13
  } ivm_err_code_e;

  localparam int NUM_ERR_CODE = 14;

  typedef struct packed {
    logic               valid;
    ivm_err_code_e      code;
    logic [SLOT_W-1:0]  slot;
    logic [GROUP_W-1:0] group;
  } ivm_err_evt_t;

  // Interrupt sources
  localparam int IRQ_ERROR = 0;
  localparam int IRQ_SLOT_READY = 1;
  localparam int IRQ_DL_SWAP = 2;
  localparam int IRQ_UL_SWAP = 3;
  localparam int NUM_IRQ = 4;

  // --------------------------------------------------------------------------
  // Descriptor, one 512-bit word as pushed through the register window
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [191:0]                     reserved_hi;
    logic [63:0]                      dest_addr;
    logic [31:0]                      reserved_w7;
    logic [15:0]                      reserved_w6;
    logic [SYMBOL_CNT_W-1:0]          num_ul_symbols;
    logic [SYMBOL_CNT_W-1:0]          num_dl_symbols;
    logic [MAX_LAYER-1:0][LANE_W-1:0] layer_map;
    logic [REG_TERM_W-1:0]            ul_noise;
    logic [REG_TERM_W-1:0]            dl_reg;
    logic [7:0]                       reserved_w1;
    logic [MAX_NULL-1:0]              null_mask;
    logic [MAX_LAYER-1:0]             own_mask;
    logic                             reserved_w0b;
    logic [GROUP_W-1:0]               last_group;
    logic                             reserved_w0a;
    logic [GROUP_W-1:0]               first_group;
    logic [6:0]                       reserved_w0;
    logic                             end_of_slot;
    logic [SLOT_W-1:0]                slot;
  } ivm_desc_t;

  typedef struct packed {
    logic      valid;
    ivm_desc_t desc;
  } ivm_desc_push_t;

  typedef struct packed {
    logic                    ready;
    logic [DESC_LEVEL_W-1:0] level;
  } ivm_desc_push_rsp_t;

  // Outcome of a descriptor taken from the head of the queue
  typedef enum logic [2:0] {
    TAKE_ACCEPTED    = 3'd0,
    TAKE_FIELD       = 3'd1,
    TAKE_SLOT_ORDER  = 3'd2,
    TAKE_GROUP_ORDER = 3'd3,
    TAKE_STARTED     = 3'd4,
    TAKE_DISCARDED   = 3'd5
  } ivm_take_e;

  // One response per popped descriptor, in queue order, with the push count
  // of that descriptor modulo 2^DESC_SEQ_W
  typedef struct packed {
    logic                  valid;
    ivm_take_e             outcome;
    logic [DESC_SEQ_W-1:0] seq;
  } ivm_desc_take_t;

  // --------------------------------------------------------------------------
  // Control from the registers, static between reconfigurations
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic                      enable;
    logic [GROUP_W-1:0]        num_group_active;
    logic [15:0]               rank_threshold;
    logic [15:0]               collapse_ratio;
    logic [31:0]               pivot_floor;
    logic [15:0]               dl_power_limit;
    logic [23:0]               watchdog_limit;
    logic [SLOT_TIMEOUT_W-1:0] slot_timeout;
  } ivm_ctrl_t;

  // --------------------------------------------------------------------------
  // Register bus between the bridge and the register file
  // --------------------------------------------------------------------------

  // One request in flight, response exactly once, at least one cycle later
  typedef struct packed {
    logic                   valid;
    logic                   write;
    logic [AXIL_ADDR_W-1:0] addr;
    logic [AXIL_DATA_W-1:0] wdata;
    logic [3:0]             wstrb;
  } ivm_reg_req_t;

  typedef struct packed {
    logic                   valid;
    logic [AXIL_DATA_W-1:0] rdata;
    logic                   err;
  } ivm_reg_rsp_t;

  // --------------------------------------------------------------------------
  // Reciprocity calibration
  // --------------------------------------------------------------------------

  // Coefficients are signed Q2.14 I and Q, at most 1.0 in magnitude
  localparam int CAL_W = 16;
  localparam int CAL_IQ_W = 2 * CAL_W;
  localparam int CAL_FRAC = 14;
  localparam int CAL_COUNT_W = 8;
  localparam logic [CAL_IQ_W-1:0] CAL_ONE = {16'h0000, 16'h4000};
  localparam logic [2*CAL_W-1:0] CAL_MAG_LIMIT = 32'h1000_0000;
  localparam int CAL_SHIFT_W = 2;

  // Shadow enable and a commit not yet taken, from the registers
  typedef struct packed {
    logic enable;
    logic commit;
  } ivm_cal_ctrl_t;

  // Table binding of a job. take marks the first job of a bank that took a
  // commit, whose group copies the shadow table into calibration row row.
  typedef struct packed {
    logic                   take;
    logic                   row;
    logic                   enable;
    logic [CAL_COUNT_W-1:0] count;
  } ivm_cal_bind_t;

  // --------------------------------------------------------------------------
  // Jobs: sequencer to ingest to engine
  // --------------------------------------------------------------------------

  typedef struct packed {
    logic [SLOT_W-1:0]                slot;
    logic [GROUP_W-1:0]               group;
    logic                             bank;
    logic [MAX_LAYER-1:0]             own_mask;
    logic [MAX_NULL-1:0]              null_mask;
    logic [REG_TERM_W-1:0]            dl_reg;
    logic [REG_TERM_W-1:0]            ul_noise;
    logic [MAX_LAYER-1:0][LANE_W-1:0] layer_map;
    logic                             order_start;
    ivm_cal_bind_t                    cal;
  } ivm_task_t;

  typedef struct packed {
    logic      valid;
    ivm_task_t task_info;
  } ivm_task_req_t;

  typedef struct packed {logic ready;} ivm_task_rsp_t;

  // Slot abandoned by a late decision, a passed or dropped bank or a
  // discarded descriptor (valid), or a slot given a bank by an accepted
  // descriptor (renew), never both, and the expiry of the slot records. A
  // slot that the sequencer can accept anew, named by a descriptor pushed in
  // the cycle before (forget), comes beside them.
  typedef struct packed {
    logic              forget;
    logic [SLOT_W-1:0] forget_slot;
    logic              valid;
    logic              renew;
    logic              expire;
    logic [SLOT_W-1:0] slot;
  } ivm_abandon_t;

  // One buffered group, handed to the engine in task order
  typedef struct packed {
    ivm_task_t               task_info;
    logic                    muted;
    logic [1:0]              buf_index;
    logic signed [EXP_W-1:0] group_exp;
  } ivm_group_t;

  typedef struct packed {
    logic       valid;
    ivm_group_t group_info;
  } ivm_group_req_t;

  typedef struct packed {logic ready;} ivm_group_rsp_t;

  // Normalized row beat read from the four-group buffer
  typedef struct packed {
    logic                  valid;
    logic [1:0]            buf_index;
    logic [CHAN_ROW_W-1:0] row;
    logic [1:0]            beat;
  } ivm_buf_rd_req_t;

  typedef struct packed {
    logic                   valid;
    logic [CHAN_DATA_W-1:0] data;
  } ivm_buf_rd_rsp_t;

  // Buffer entry handed back once its rows are loaded, in order
  typedef struct packed {
    logic       valid;
    logic [1:0] buf_index;
  } ivm_buf_release_t;

  // --------------------------------------------------------------------------
  // Weight store
  // --------------------------------------------------------------------------

  typedef enum logic {
    DIR_DL = 1'b0,
    DIR_UL = 1'b1
  } ivm_dir_e;

  typedef logic signed [EXP_W-1:0] ivm_exp_t;

  // One uplink exponent per active layer, indexed by k
  typedef struct packed {
    logic                             muted;
    logic [MAX_LAYER-1:0]             own_mask;
    logic [MAX_LAYER-1:0][LANE_W-1:0] layer_map;
    ivm_exp_t                         dl_exp;
    ivm_exp_t [MAX_LAYER-1:0]         ul_exp;
    logic [MAX_LAYER-1:0]             collapsed;
    logic [NULL_W:0]                  rank;
    logic                             cal_enable;
    logic [CAL_COUNT_W-1:0]           cal_count;
  } ivm_side_t;

  localparam int SIDE_W = $bits(ivm_side_t);

  typedef struct packed {
    logic                    valid;
    logic                    bank;
    logic [SLOT_W-1:0]       slot;
    ivm_dir_e                dir;
    logic [GROUP_W-1:0]      group;
    logic [LAYER_W-1:0]      layer;
    logic [WS_QUARTER_W-1:0] quarter;
    logic [WS_WORD_W-1:0]    data;
  } ivm_ws_wr_t;

  // Written last for a group, it marks the group scheduled in the bank
  typedef struct packed {
    logic                             valid;
    logic                             bank;
    logic [SLOT_W-1:0]                slot;
    logic [GROUP_W-1:0]               group;
    ivm_side_t                        side;
    logic [MAX_LAYER-1:0][GAIN_W-1:0] gain;
    logic [MAX_LAYER-1:0][GAIN_W-1:0] error;
  } ivm_side_wr_t;

  typedef struct packed {
    logic                    valid;
    logic                    bank;
    ivm_dir_e                dir;
    logic [GROUP_W-1:0]      group;
    logic [LAYER_W-1:0]      layer;
    logic [WS_QUARTER_W-1:0] quarter;
  } ivm_ws_rd_req_t;

  typedef struct packed {
    logic                 valid;
    logic [WS_WORD_W-1:0] data;
  } ivm_ws_rd_rsp_t;

  typedef struct packed {
    logic               valid;
    logic               bank;
    logic [GROUP_W-1:0] group;
  } ivm_side_rd_req_t;

  typedef struct packed {
    logic      valid;
    logic      scheduled;
    ivm_side_t side;
  } ivm_side_rd_rsp_t;

  // Per-bank sums of the uplink gain and error by stream lane, and the lanes
  // that two users share in the bank
  typedef struct packed {
    logic [NUM_LANE-1:0][GAIN_SUM_W-1:0] gain_sum;
    logic [NUM_LANE-1:0][GAIN_SUM_W-1:0] error_sum;
    logic [NUM_LANE-1:0]                 mixed;
  } ivm_gain_sum_t;

  // --------------------------------------------------------------------------
  // Banks and stream pointers
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    BANK_FREE     = 2'd0,
    BANK_WRITING  = 2'd1,
    BANK_COMPLETE = 2'd2
  } ivm_bank_state_e;

  typedef struct packed {
    ivm_bank_state_e   state;
    logic [SLOT_W-1:0] slot;
    logic              clear;
  } ivm_bank_ctrl_t;

  // Group written into a bank, as accepted by the weight store
  typedef struct packed {
    logic               valid;
    logic               bank;
    logic [SLOT_W-1:0]  slot;
    logic [GROUP_W-1:0] group;
  } ivm_group_done_t;

  // Weights-only build: every write of the bank's slot has been answered
  typedef struct packed {
    logic valid;
    logic bank;
  } ivm_bank_release_t;

  // Symbol start on one stream, asking which bank serves it
  typedef struct packed {
    logic              valid;
    ivm_dir_e          dir;
    logic [SLOT_W-1:0] slot;
  } ivm_sym_req_t;

  typedef struct packed {
    logic ready;
    logic valid;
    logic bank_valid;
    logic bank;
    logic stale;
  } ivm_sym_rsp_t;

  // Symbol finished on one stream, after its last weight read
  typedef struct packed {
    logic     valid;
    ivm_dir_e dir;
  } ivm_sym_end_t;

  // --------------------------------------------------------------------------
  // AXI4 memory port of the weights-only build
  // --------------------------------------------------------------------------

  // Read only by the weights-only build, so the inline build leaves them unused
  /* verilator lint_off UNUSEDPARAM */
  localparam int AXI_ADDR_W = 64;
  localparam int AXI_DATA_W = 512;
  localparam int AXI_STRB_W = AXI_DATA_W / 8;
  localparam int AXI_ID_W = 4;
  localparam int AXI_LEN_W = 8;
  localparam int AXI_BEAT_SHIFT = 6;
  localparam int AXI_LINE_W = AXI_ADDR_W - AXI_BEAT_SHIFT;
  localparam int AXI_PAGE_BEATS = 4096 >> AXI_BEAT_SHIFT;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_BUF = 4'b0011;
  localparam logic [3:0] AXI_CACHE_WRITE = 4'b0010;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;

  localparam int AXI_WRITE_BURST = 16;
  localparam int AXI_WRITE_OUTSTANDING = 8;
  localparam int AXI_READ_BURST = 4;
  localparam int RING_INDEX_W = 16;
  localparam int DESC_TRACK_DEPTH = 32;

  // Status record outcomes
  localparam logic [1:0] AXIM_STATUS_OK = 2'd0;
  localparam logic [1:0] AXIM_STATUS_WRITE_FAIL = 2'd1;
  localparam logic [1:0] AXIM_STATUS_FETCH_FAIL = 2'd2;
  localparam logic [1:0] AXIM_STATUS_INCOMPLETE = 2'd3;

  // Group numbers logged with AXI errors that hit no group record
  localparam logic [GROUP_W-1:0] AXIM_GROUP_FETCH = 7'd126;
  localparam logic [GROUP_W-1:0] AXIM_GROUP_STATUS = 7'd127;
  /* verilator lint_on UNUSEDPARAM */

  typedef struct packed {
    logic [AXI_ID_W-1:0]   id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  len;
    logic [2:0]            size;
    logic [1:0]            burst;
    logic                  lock;
    logic [3:0]            cache;
    logic [2:0]            prot;
    logic [3:0]            qos;
  } ivm_axi_addr_t;

  typedef struct packed {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } ivm_axi_wdata_t;

  typedef struct packed {
    logic           aw_valid;
    ivm_axi_addr_t  aw;
    logic           w_valid;
    ivm_axi_wdata_t w;
    logic           b_ready;
    logic           ar_valid;
    ivm_axi_addr_t  ar;
    logic           r_ready;
  } ivm_axi_req_t;

  typedef struct packed {
    logic                  aw_ready;
    logic                  w_ready;
    logic                  b_valid;
    logic [AXI_ID_W-1:0]   b_id;
    logic [1:0]            b_resp;
    logic                  ar_ready;
    logic                  r_valid;
    logic [AXI_ID_W-1:0]   r_id;
    logic [AXI_DATA_W-1:0] r_data;
    logic [1:0]            r_resp;
    logic                  r_last;
  } ivm_axi_rsp_t;

  // Beats of a group record, and the status record beat
  typedef enum logic [2:0] {
    BEAT_SIDE   = 3'd0,
    BEAT_GAIN   = 3'd1,
    BEAT_ERROR  = 3'd2,
    BEAT_ZERO   = 3'd3,
    BEAT_WEIGHT = 3'd4,
    BEAT_STATUS = 3'd5
  } ivm_axim_beat_e;

  typedef struct packed {
    logic           valid;
    ivm_axim_beat_e kind;
    logic           read;
    logic           last;
  } ivm_axim_beat_t;

  // Fields of a status record
  typedef struct packed {
    logic                    phase;
    logic [SLOT_W-1:0]       slot;
    logic [1:0]              status;
    logic [GROUP_W:0]        groups;
    logic [31:0]             number;
    logic [RING_INDEX_W-1:0] ring_index;
    logic [1:0]              resp;
    logic [RING_INDEX_W-1:0] first_index;
    logic [RING_INDEX_W-1:0] last_index;
    logic [RING_INDEX_W-1:0] rejected;
    logic [RING_INDEX_W-1:0] lost;
  } ivm_axim_record_t;

  // Ring and status area set up by software
  typedef struct packed {
    logic [AXI_LINE_W-1:0]   ring_base;
    logic [RING_INDEX_W-1:0] ring_size;
    logic [RING_INDEX_W-1:0] ring_prod;
    logic                    ring_reset;
    logic [AXI_LINE_W-1:0]   status_base;
    logic [RING_INDEX_W-1:0] status_size;
    logic                    status_reset;
    logic                    stop;
  } ivm_axim_ctrl_t;

  typedef struct packed {
    ivm_err_evt_t            err;
    ivm_err_evt_t            fetch_err;
    logic [RING_INDEX_W-1:0] ring_cons;
    logic [31:0]             status_count;
    logic [3:0]              write_outstanding;
    logic                    read_outstanding;
    logic                    slot_busy;
    logic                    status_pending;
    logic                    quiet;
  } ivm_axim_status_t;

  // --------------------------------------------------------------------------
  // Vector engine operations
  // --------------------------------------------------------------------------

  localparam int VEC_ELEM_W = 18;
  localparam int VEC_DOT_W = 48;
  localparam int VEC_POWER_W = 40;
  localparam int VEC_ROW_W = 7;
  localparam int VEC_SHIFT_W = 6;
  localparam int VEC_TAG_W = 8;
  localparam int VEC_LANE_Q = 16;

  // Row file map
  localparam int ROW_BASIS = 0;
  localparam int ROW_OWN0 = 8;
  localparam int ROW_OWN1 = 24;
  localparam int ROW_DL = 40;
  localparam int ROW_UL = 56;
  localparam int ROW_CAL = 72;
  localparam int NUM_ROW = 74;

  typedef enum logic [2:0] {
    VOP_DOT    = 3'd0,
    VOP_UPDATE = 3'd1,
    VOP_SCALE  = 3'd2,
    VOP_POWER  = 3'd3,
    VOP_WRITE  = 3'd4,
    VOP_READ   = 3'd5,
    VOP_COPY   = 3'd6,
    VOP_CMUL   = 3'd7
  } ivm_vop_e;

  typedef struct packed {
    logic                                    valid;
    ivm_vop_e                                op;
    logic [VEC_ROW_W-1:0]                    row_a;
    logic [VEC_ROW_W-1:0]                    row_b;
    logic [VEC_ROW_W-1:0]                    row_w;
    logic signed [VEC_ELEM_W-1:0]            coef_re;
    logic signed [VEC_ELEM_W-1:0]            coef_im;
    logic [VEC_SHIFT_W-1:0]                  shift;
    logic                                    first;
    logic                                    last;
    logic [1:0]                              quarter;
    logic [VEC_LANE_Q-1:0][2*VEC_ELEM_W-1:0] data;
    logic [VEC_TAG_W-1:0]                    tag;
  } ivm_vop_req_t;

  typedef struct packed {
    logic                                    ready;
    logic                                    valid;
    ivm_vop_e                                op;
    logic [VEC_TAG_W-1:0]                    tag;
    logic signed [VEC_DOT_W-1:0]             dot_re;
    logic signed [VEC_DOT_W-1:0]             dot_im;
    logic [VEC_POWER_W-1:0]                  power_max;
    logic [VEC_LANE_Q-1:0][2*VEC_ELEM_W-1:0] data;
    logic                                    sat;
  } ivm_vop_rsp_t;

  // --------------------------------------------------------------------------
  // Engine units, each behind its own clock gate
  // --------------------------------------------------------------------------

  /* verilator lint_off UNUSEDPARAM */
  localparam int ENG_VEC = 0;
  localparam int ENG_LOAD = 1;
  localparam int ENG_ORTH = 2;
  localparam int ENG_PROJ = 3;
  localparam int ENG_GRAM = 4;
  localparam int ENG_CHOL = 5;
  localparam int ENG_SOLVE = 6;
  localparam int NUM_ENG_UNIT = 7;
  /* verilator lint_on UNUSEDPARAM */

  // --------------------------------------------------------------------------
  // Power manager
  // --------------------------------------------------------------------------

  // Register space for column counters, above any preset's NUM_COLUMN
  localparam int MAX_COLUMN = 8;
  localparam int PM_COUNT_W = 32;

  typedef struct packed {
    logic force_on;
    logic freeze;
    logic clear;
  } ivm_pm_ctrl_t;

  typedef struct packed {
    logic [MAX_COLUMN-1:0]                   column_enable;
    logic [NUM_ENG_UNIT-1:0]                 unit_enable;
    logic [PM_COUNT_W-1:0]                   window;
    logic [MAX_COLUMN-1:0][PM_COUNT_W-1:0]   column_cycles;
    logic [NUM_ENG_UNIT-1:0][PM_COUNT_W-1:0] unit_cycles;
  } ivm_pm_status_t;

  // --------------------------------------------------------------------------
  // Engine phases: load, gram and solve take one group each
  // --------------------------------------------------------------------------

  // copy selects the own-row copy (ROW_OWN0 or ROW_OWN1) of the group
  typedef struct packed {
    logic       valid;
    ivm_group_t group_info;
    logic       copy;
  } ivm_engine_job_t;

  // --------------------------------------------------------------------------
  // Gram to Cholesky
  // --------------------------------------------------------------------------

  localparam int GRAM_W = 48;

  typedef struct packed {
    logic [LAYER_W:0]  num_layer;
    logic [GRAM_W-1:0] dl_reg;
    logic [GRAM_W-1:0] ul_noise;
  } ivm_gram_hdr_t;

  // Upper triangle, row-major, diagonal entries real
  typedef struct packed {
    logic                     valid;
    logic                     first;
    logic                     last;
    logic [LAYER_W-1:0]       row;
    logic [LAYER_W-1:0]       col;
    logic signed [GRAM_W-1:0] re;
    logic signed [GRAM_W-1:0] im;
    ivm_gram_hdr_t            hdr;
  } ivm_gram_entry_t;

  // --------------------------------------------------------------------------
  // Status and counter events towards the registers
  // --------------------------------------------------------------------------

  typedef struct packed {
    ivm_err_evt_t            err;
    logic                    late_job;
    logic                    desc_reject;
    logic                    slot_ready;
    logic                    dl_swap;
    logic                    ul_swap;
    logic [DESC_LEVEL_W-1:0] queue_level;
    ivm_bank_state_e [1:0]   bank_state;
    logic [1:0][SLOT_W-1:0]  bank_slot;
    logic                    dl_bank_valid;
    logic                    dl_bank;
    logic                    ul_bank_valid;
    logic                    ul_bank;
    logic [SLOT_W-1:0]       dl_slot;
    logic [SLOT_W-1:0]       ul_slot;
    logic                    cal_take;
    logic [CAL_COUNT_W-1:0]  cal_count;
    logic [CAL_COUNT_W-1:0]  dl_cal_count;
    logic [CAL_COUNT_W-1:0]  ul_cal_count;
  } ivm_seq_status_t;

  typedef struct packed {
    ivm_err_evt_t err;
    logic         malformed;
  } ivm_ingest_status_t;

  typedef struct packed {
    logic               busy;
    logic [NULL_W:0]    rank_drops;
    logic [LAYER_W:0]   collapsed_layers;
    logic [LAYER_W+1:0] pivot_hits;
    logic               solve_sat;
    logic               basis_sat;
    logic               cal_loaded;
  } ivm_engine_status_t;

  typedef struct packed {
    ivm_err_evt_t                    err;
    logic [MAX_ANT_PORT-1:0]         sat_ant;
    logic [NUM_LANE-1:0]             sat_layer;
    logic                            sinr_valid;
    logic [NUM_LANE-1:0][SINR_W-1:0] sinr;
  } ivm_apply_status_t;

endpackage
