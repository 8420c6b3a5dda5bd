// ============================================================================
// ivm_regs.sv
// Register file, counters, error log and interrupt
// ============================================================================

module ivm_regs
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG             = CFG_FULL,
    parameter bit       WEIGHTS_ONLY    = 1'b0,
    parameter type      reg_req_t       = ivm_pkg::ivm_reg_req_t,
    parameter type      reg_rsp_t       = ivm_pkg::ivm_reg_rsp_t,
    parameter type      ctrl_t          = ivm_pkg::ivm_ctrl_t,
    parameter type      desc_push_t     = ivm_pkg::ivm_desc_push_t,
    parameter type      desc_push_rsp_t = ivm_pkg::ivm_desc_push_rsp_t,
    parameter type      seq_status_t    = ivm_pkg::ivm_seq_status_t,
    parameter type      ingest_status_t = ivm_pkg::ivm_ingest_status_t,
    parameter type      engine_status_t = ivm_pkg::ivm_engine_status_t,
    parameter type      apply_status_t  = ivm_pkg::ivm_apply_status_t,
    parameter type      axim_ctrl_t     = ivm_pkg::ivm_axim_ctrl_t,
    parameter type      axim_status_t   = ivm_pkg::ivm_axim_status_t,
    parameter type      pm_ctrl_t       = ivm_pkg::ivm_pm_ctrl_t,
    parameter type      pm_status_t     = ivm_pkg::ivm_pm_status_t,
    parameter type      cal_ctrl_t      = ivm_pkg::ivm_cal_ctrl_t
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  reg_req_t                                       reg_req_i,
    output reg_rsp_t                                       reg_rsp_o,
    output ctrl_t                                          ctrl_o,
    output desc_push_t                                     desc_push_o,
    input  desc_push_rsp_t                                 desc_push_rsp_i,
    input  seq_status_t                                    seq_status_i,
    input  ingest_status_t                                 ingest_status_i,
    input  engine_status_t                                 engine_status_i,
    input  apply_status_t                                  apply_status_i,
    output axim_ctrl_t                                     axim_ctrl_o,
    input  axim_status_t                                   axim_status_i,
    output pm_ctrl_t                                       pm_ctrl_o,
    input  pm_status_t                                     pm_status_i,
    output cal_ctrl_t                                      cal_ctrl_o,
    output logic           [CFG.NUM_ANT-1:0][CAL_IQ_W-1:0] cal_table_o,
    output logic           [CAL_SHIFT_W-1:0]               cal_shift_o,
    output logic                                           irq_o
);

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  typedef logic [AXIL_ADDR_W-1:0] addr_t;
  typedef logic [AXIL_DATA_W-1:0] word_t;

  localparam addr_t ADDR_ID = 12'h000;
  localparam addr_t ADDR_BUILD = 12'h004;
  localparam addr_t ADDR_CTRL = 12'h008;
  localparam addr_t ADDR_STATUS = 12'h00C;
  localparam addr_t ADDR_GROUP_ACTIVE = 12'h010;
  localparam addr_t ADDR_RANK_THRESHOLD = 12'h014;
  localparam addr_t ADDR_COLLAPSE_RATIO = 12'h018;
  localparam addr_t ADDR_PIVOT_FLOOR = 12'h01C;
  localparam addr_t ADDR_DL_POWER_LIMIT = 12'h020;
  localparam addr_t ADDR_WATCHDOG = 12'h024;
  localparam addr_t ADDR_SLOT_STATUS = 12'h028;
  localparam addr_t ADDR_SLOT_TIMEOUT = 12'h02C;
  localparam addr_t ADDR_IRQ_ENABLE = 12'h030;
  localparam addr_t ADDR_IRQ_STATUS = 12'h034;
  localparam addr_t ADDR_ERR_STATUS = 12'h040;
  localparam addr_t ADDR_ERR_FIRST = 12'h044;
  localparam addr_t ADDR_ERR_COUNT = 12'h048;
  localparam addr_t ADDR_PM_CTRL = 12'h070;
  localparam addr_t ADDR_PM_WINDOW = 12'h074;
  localparam addr_t ADDR_PM_CLEAR = 12'h078;
  localparam addr_t ADDR_PM_STATUS = 12'h07C;
  localparam addr_t ADDR_PM_COLUMN = 12'h0C0;
  localparam addr_t ADDR_PM_UNIT = 12'h0E0;
  localparam addr_t ADDR_SAT_ANT = 12'h100;
  localparam addr_t ADDR_SAT_LANE = 12'h140;
  localparam addr_t ADDR_SINR = 12'h180;
  localparam addr_t ADDR_DESC_DATA = 12'h200;
  localparam addr_t ADDR_DESC_PUSH = 12'h240;
  localparam addr_t ADDR_DESC_LEVEL = 12'h244;

  // Weights-only build
  localparam addr_t ADDR_RING_BASE_LO = 12'h080;
  localparam addr_t ADDR_RING_BASE_HI = 12'h084;
  localparam addr_t ADDR_RING_SIZE = 12'h088;
  localparam addr_t ADDR_RING_PROD = 12'h08C;
  localparam addr_t ADDR_RING_CONS = 12'h090;
  localparam addr_t ADDR_STATUS_BASE_LO = 12'h094;
  localparam addr_t ADDR_STATUS_BASE_HI = 12'h098;
  localparam addr_t ADDR_STATUS_SIZE = 12'h09C;
  localparam addr_t ADDR_STATUS_COUNT = 12'h0A0;
  localparam addr_t ADDR_AXI_STATUS = 12'h0A4;
  localparam addr_t ADDR_AXI_CTRL = 12'h0A8;

  localparam word_t ID_VALUE = 32'h4956_0100;

  localparam word_t RANK_THRESHOLD_RESET = 32'h0000_0100;
  localparam word_t COLLAPSE_RATIO_RESET = 32'h0000_0100;
  localparam word_t PIVOT_FLOOR_RESET = 32'h0000_0100;
  localparam word_t DL_POWER_LIMIT_RESET = 32'h0000_4000;
  localparam word_t WATCHDOG_RESET = 32'h0000_4000;
  localparam word_t SLOT_TIMEOUT_RESET = 32'h005A_0000;
  localparam word_t PM_CTRL_RESET = 32'h0000_0002;

  // Counters in address order: ERR_COUNT and nine event counters from 0x048
  // on, then SAT_ANT and SAT_LANE
  localparam int CNT_ERR = 0;
  localparam int CNT_BASIS_SAT = 1;
  localparam int CNT_LATE = 2;
  localparam int CNT_REJECT = 3;
  localparam int CNT_MALFORMED = 4;
  localparam int CNT_RANK = 5;
  localparam int CNT_COLLAPSE = 6;
  localparam int CNT_PIVOT = 7;
  localparam int CNT_SAT = 8;
  localparam int CNT_SOLVE_SAT = 9;
  localparam int CNT_SAT_ANT = 10;
  localparam int CNT_SAT_LANE = CNT_SAT_ANT + MAX_ANT_PORT;
  localparam int NUM_CNT = CNT_SAT_LANE + NUM_LANE;
  localparam int INC_W = 6;

  localparam int NUM_ERR_SOURCE = 6;
  localparam int WORD_BYTES = AXIL_DATA_W / 8;

  typedef logic [INC_W-1:0] inc_t;

  // --------------------------------------------------------------------------
  // Status input stage
  // --------------------------------------------------------------------------

  // Status and events from the units are registered once, so the long routes
  // from the datapath end at a flop. Counters and the log see them a cycle late.
  seq_status_t    seq_q;
  ingest_status_t ingest_q;
  engine_status_t engine_q;
  apply_status_t  apply_q;
  axim_status_t   axim_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q    <= '0;
      ingest_q <= '0;
      engine_q <= '0;
      apply_q  <= '0;
      axim_q   <= '0;
    end else begin
      seq_q    <= seq_status_i;
      ingest_q <= ingest_status_i;
      engine_q <= engine_status_i;
      apply_q  <= apply_status_i;
      axim_q   <= WEIGHTS_ONLY ? axim_status_i : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Request decode
  // --------------------------------------------------------------------------

  // The request is registered before decode, because its valid bit fans out
  // to every register and counter. The response follows a cycle later.
  reg_req_t request_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else begin
      request_q <= reg_req_i;
    end
  end

  logic  write;
  logic  read;
  addr_t addr;
  word_t write_mask;

  assign write = request_q.valid && request_q.write;
  assign read  = request_q.valid && !request_q.write;
  assign addr  = {request_q.addr[AXIL_ADDR_W-1:2], 2'b00};

  always_comb begin
    for (int lane = 0; lane < WORD_BYTES; lane++) begin
      write_mask[8*lane+:8] = {8{request_q.wstrb[lane]}};
    end
  end

  function automatic word_t merge(word_t old_value, word_t new_value, word_t mask);
    return (old_value & ~mask) | (new_value & mask);
  endfunction

  logic write_ctrl;
  logic write_group_active;
  logic write_rank_threshold;
  logic write_collapse_ratio;
  logic write_pivot_floor;
  logic write_dl_power_limit;
  logic write_watchdog;
  logic write_slot_timeout;
  logic write_irq_enable;
  logic write_irq_status;
  logic write_err_status;
  logic write_desc_push;
  logic write_pm_ctrl;
  logic write_pm_clear;

  assign write_ctrl           = write && (addr == ADDR_CTRL);
  assign write_group_active   = write && (addr == ADDR_GROUP_ACTIVE);
  assign write_rank_threshold = write && (addr == ADDR_RANK_THRESHOLD);
  assign write_collapse_ratio = write && (addr == ADDR_COLLAPSE_RATIO);
  assign write_pivot_floor    = write && (addr == ADDR_PIVOT_FLOOR);
  assign write_dl_power_limit = write && (addr == ADDR_DL_POWER_LIMIT);
  assign write_watchdog       = write && (addr == ADDR_WATCHDOG);
  assign write_slot_timeout   = write && (addr == ADDR_SLOT_TIMEOUT);
  assign write_irq_enable     = write && (addr == ADDR_IRQ_ENABLE);
  assign write_irq_status     = write && (addr == ADDR_IRQ_STATUS);
  assign write_err_status     = write && (addr == ADDR_ERR_STATUS);
  assign write_desc_push      = write && (addr == ADDR_DESC_PUSH);
  assign write_pm_ctrl        = write && (addr == ADDR_PM_CTRL);
  assign write_pm_clear       = write && (addr == ADDR_PM_CLEAR);

  // --------------------------------------------------------------------------
  // Control registers
  // --------------------------------------------------------------------------

  word_t ctrl_q;
  word_t group_active_q;
  word_t rank_threshold_q;
  word_t collapse_ratio_q;
  word_t pivot_floor_q;
  word_t dl_power_limit_q;
  word_t watchdog_q;
  word_t slot_timeout_q;
  word_t irq_enable_q;
  word_t pm_ctrl_q;

  // Only the defined bits are kept, so unused bits read as zero
  localparam word_t CTRL_BITS = 32'h0000_0001;
  localparam word_t GROUP_ACTIVE_BITS = 32'h0000_007F;
  localparam word_t HALF_BITS = 32'h0000_FFFF;
  localparam word_t WATCHDOG_BITS = 32'h00FF_FFFF;
  localparam word_t SLOT_TIMEOUT_BITS = 32'h0FFF_FFFF;
  localparam word_t IRQ_BITS = 32'h0000_000F;
  localparam word_t PM_CTRL_BITS = 32'h0000_0003;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q           <= '0;
      group_active_q   <= word_t'(CFG.NUM_GROUP);
      rank_threshold_q <= RANK_THRESHOLD_RESET;
      collapse_ratio_q <= COLLAPSE_RATIO_RESET;
      pivot_floor_q    <= PIVOT_FLOOR_RESET;
      dl_power_limit_q <= DL_POWER_LIMIT_RESET;
      watchdog_q       <= WATCHDOG_RESET;
      slot_timeout_q   <= SLOT_TIMEOUT_RESET;
      irq_enable_q     <= '0;
      pm_ctrl_q        <= PM_CTRL_RESET;
    end else begin
      if (write_ctrl) begin
        ctrl_q <= merge(ctrl_q, request_q.wdata, write_mask & CTRL_BITS);
      end
      if (write_group_active) begin
        group_active_q <= merge(group_active_q, request_q.wdata, write_mask & GROUP_ACTIVE_BITS);
      end
      if (write_rank_threshold) begin
        rank_threshold_q <= merge(rank_threshold_q, request_q.wdata, write_mask & HALF_BITS);
      end
      if (write_collapse_ratio) begin
        collapse_ratio_q <= merge(collapse_ratio_q, request_q.wdata, write_mask & HALF_BITS);
      end
      if (write_pivot_floor) begin
        pivot_floor_q <= merge(pivot_floor_q, request_q.wdata, write_mask);
      end
      if (write_dl_power_limit) begin
        dl_power_limit_q <= merge(dl_power_limit_q, request_q.wdata, write_mask & HALF_BITS);
      end
      if (write_watchdog) begin
        watchdog_q <= merge(watchdog_q, request_q.wdata, write_mask & WATCHDOG_BITS);
      end
      if (write_slot_timeout) begin
        slot_timeout_q <= merge(slot_timeout_q, request_q.wdata, write_mask & SLOT_TIMEOUT_BITS);
      end
      if (write_irq_enable) begin
        irq_enable_q <= merge(irq_enable_q, request_q.wdata, write_mask & IRQ_BITS);
      end
      if (write_pm_ctrl) begin
        pm_ctrl_q <= merge(pm_ctrl_q, request_q.wdata, write_mask & PM_CTRL_BITS);
      end
    end
  end

  always_comb begin
    ctrl_o                  = '0;
    ctrl_o.enable           = ctrl_q[0];
    ctrl_o.num_group_active = group_active_q[GROUP_W-1:0];
    ctrl_o.rank_threshold   = rank_threshold_q[15:0];
    ctrl_o.collapse_ratio   = collapse_ratio_q[15:0];
    ctrl_o.pivot_floor      = pivot_floor_q;
    ctrl_o.dl_power_limit   = dl_power_limit_q[15:0];
    ctrl_o.watchdog_limit   = watchdog_q[23:0];
    ctrl_o.slot_timeout     = slot_timeout_q[SLOT_TIMEOUT_W-1:0];
  end

  // A clear acts on any write to its offset, whatever its strobes
  always_comb begin
    pm_ctrl_o          = '0;
    pm_ctrl_o.force_on = pm_ctrl_q[0];
    pm_ctrl_o.freeze   = pm_ctrl_q[1];
    pm_ctrl_o.clear    = write_pm_clear;
  end

  // --------------------------------------------------------------------------
  // Descriptor staging and push
  // --------------------------------------------------------------------------

  logic [DESC_WORDS-1:0][AXIL_DATA_W-1:0] desc_data_q;
  logic                                   push_valid_q;
  logic                                   push_refused;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      desc_data_q <= '0;
    end else begin
      for (int word = 0; word < DESC_WORDS; word++) begin
        if (write && (addr == ADDR_DESC_DATA + addr_t'(4 * word))) begin
          desc_data_q[word] <= merge(desc_data_q[word], request_q.wdata, write_mask);
        end
      end
    end
  end

  // The queue only fills through this port, so a push judged ready here is
  // still ready when it is presented in the next cycle
  assign push_refused = write_desc_push && !desc_push_rsp_i.ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_valid_q <= 1'b0;
    end else begin
      push_valid_q <= write_desc_push && desc_push_rsp_i.ready;
    end
  end

  always_comb begin
    desc_push_o       = '0;
    desc_push_o.valid = push_valid_q;
    desc_push_o.desc  = desc_data_q;
  end

  // --------------------------------------------------------------------------
  // Ring and status area, weights-only build
  // --------------------------------------------------------------------------

  localparam word_t LINE_BITS = 32'hFFFF_FFC0;
  localparam word_t INDEX_BITS = 32'h0000_FFFF;
  localparam word_t AXI_CTRL_BITS = 32'h0000_0001;

  logic write_ring_base_lo;
  logic write_ring_base_hi;
  logic write_ring_size;
  logic write_ring_prod;
  logic write_status_base_lo;
  logic write_status_base_hi;
  logic write_status_size;
  logic write_axi_ctrl;

  assign write_ring_base_lo   = write && WEIGHTS_ONLY && (addr == ADDR_RING_BASE_LO);
  assign write_ring_base_hi   = write && WEIGHTS_ONLY && (addr == ADDR_RING_BASE_HI);
  assign write_ring_size      = write && WEIGHTS_ONLY && (addr == ADDR_RING_SIZE);
  assign write_ring_prod      = write && WEIGHTS_ONLY && (addr == ADDR_RING_PROD);
  assign write_status_base_lo = write && WEIGHTS_ONLY && (addr == ADDR_STATUS_BASE_LO);
  assign write_status_base_hi = write && WEIGHTS_ONLY && (addr == ADDR_STATUS_BASE_HI);
  assign write_status_size    = write && WEIGHTS_ONLY && (addr == ADDR_STATUS_SIZE);
  assign write_axi_ctrl       = write && WEIGHTS_ONLY && (addr == ADDR_AXI_CTRL);

  word_t ring_base_lo_q;
  word_t ring_base_hi_q;
  word_t ring_size_q;
  word_t ring_prod_q;
  word_t status_base_lo_q;
  word_t status_base_hi_q;
  word_t status_size_q;
  word_t axi_ctrl_q;
  logic  ring_reset_q;
  logic  status_reset_q;

  // A size write also restarts its ring, so the producer index is cleared too
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_base_lo_q   <= '0;
      ring_base_hi_q   <= '0;
      ring_size_q      <= '0;
      ring_prod_q      <= '0;
      status_base_lo_q <= '0;
      status_base_hi_q <= '0;
      status_size_q    <= '0;
      axi_ctrl_q       <= '0;
      ring_reset_q     <= 1'b0;
      status_reset_q   <= 1'b0;
    end else begin
      ring_reset_q   <= write_ring_size;
      status_reset_q <= write_status_size;
      if (write_ring_base_lo) begin
        ring_base_lo_q <= merge(ring_base_lo_q, request_q.wdata, write_mask & LINE_BITS);
      end
      if (write_ring_base_hi) begin
        ring_base_hi_q <= merge(ring_base_hi_q, request_q.wdata, write_mask);
      end
      if (write_ring_size) begin
        ring_size_q <= merge(ring_size_q, request_q.wdata, write_mask & INDEX_BITS);
        ring_prod_q <= '0;
      end else if (write_ring_prod) begin
        ring_prod_q <= merge(ring_prod_q, request_q.wdata, write_mask & INDEX_BITS);
      end
      if (write_status_base_lo) begin
        status_base_lo_q <= merge(status_base_lo_q, request_q.wdata, write_mask & LINE_BITS);
      end
      if (write_status_base_hi) begin
        status_base_hi_q <= merge(status_base_hi_q, request_q.wdata, write_mask);
      end
      if (write_status_size) begin
        status_size_q <= merge(status_size_q, request_q.wdata, write_mask & INDEX_BITS);
      end
      if (write_axi_ctrl) begin
        axi_ctrl_q <= merge(axi_ctrl_q, request_q.wdata, write_mask & AXI_CTRL_BITS);
      end
    end
  end

  always_comb begin
    axim_ctrl_o              = '0;
    axim_ctrl_o.ring_base    = {ring_base_hi_q, ring_base_lo_q[AXIL_DATA_W-1:AXI_BEAT_SHIFT]};
    axim_ctrl_o.ring_size    = ring_size_q[RING_INDEX_W-1:0];
    axim_ctrl_o.ring_prod    = ring_prod_q[RING_INDEX_W-1:0];
    axim_ctrl_o.ring_reset   = ring_reset_q;
    axim_ctrl_o.status_base  = {status_base_hi_q, status_base_lo_q[AXIL_DATA_W-1:AXI_BEAT_SHIFT]};
    axim_ctrl_o.status_size  = status_size_q[RING_INDEX_W-1:0];
    axim_ctrl_o.status_reset = status_reset_q;
    axim_ctrl_o.stop         = axi_ctrl_q[0];
  end

  word_t axi_status_value;

  always_comb begin
    axi_status_value      = '0;
    axi_status_value[3:0] = axim_q.write_outstanding;
    axi_status_value[4]   = axim_q.read_outstanding;
    axi_status_value[5]   = axim_q.slot_busy;
    axi_status_value[6]   = axim_q.status_pending;
    axi_status_value[7]   = axim_q.quiet;
  end

  // --------------------------------------------------------------------------
  // Calibration registers
  // --------------------------------------------------------------------------

  logic                           cal_mapped;
  word_t                          cal_read_data;
  logic                           cal_defer;
  logic                           cal_answer;
  logic                           cal_refused;
  ivm_err_evt_t                   cal_err;
  logic         [CAL_COUNT_W-1:0] cal_dl_count;
  logic         [CAL_COUNT_W-1:0] cal_ul_count;

  // Stream counts read zero without a bank in force, and always in the
  // weights-only build, which has no streams
  assign cal_dl_count = seq_q.dl_cal_count & {CAL_COUNT_W{seq_q.dl_bank_valid && !WEIGHTS_ONLY}};
  assign cal_ul_count = seq_q.ul_cal_count & {CAL_COUNT_W{seq_q.ul_bank_valid && !WEIGHTS_ONLY}};

  // The take is used before its status flop, so that the commit has fallen
  // by the cycle after the take and the sequencer cannot take it twice
  ivm_regs_cal #(
      .CFG       (CFG),
      .reg_req_t (reg_req_t),
      .cal_ctrl_t(cal_ctrl_t)
  ) u_cal (
      .clk        (clk),
      .rst_n      (rst_n),
      .request_i  (request_q),
      .take_i     (seq_status_i.cal_take),
      .loaded_i   (engine_q.cal_loaded),
      .count_i    (seq_q.cal_count),
      .dl_count_i (cal_dl_count),
      .ul_count_i (cal_ul_count),
      .mapped_o   (cal_mapped),
      .read_data_o(cal_read_data),
      .defer_o    (cal_defer),
      .answer_o   (cal_answer),
      .refused_o  (cal_refused),
      .err_o      (cal_err),
      .cal_ctrl_o (cal_ctrl_o),
      .cal_table_o(cal_table_o),
      .cal_shift_o(cal_shift_o)
  );

  // --------------------------------------------------------------------------
  // Error events
  // --------------------------------------------------------------------------

  // Slot and first group of the staged descriptor, word 0
  localparam int FIRST_GROUP_LSB = 16;

  ivm_err_evt_t [NUM_ERR_SOURCE-1:0] err_event;

  always_comb begin
    err_event[0] = seq_q.err;
    err_event[1] = ingest_q.err;
    err_event[2] = apply_q.err;
    err_event[3] = cal_err;
    if (push_refused) begin
      err_event[3].valid = 1'b1;
      err_event[3].code  = ERR_QUEUE_FULL;
      err_event[3].slot  = desc_data_q[0][SLOT_W-1:0];
      err_event[3].group = desc_data_q[0][FIRST_GROUP_LSB+:GROUP_W];
    end
    err_event[4] = axim_q.err;
    err_event[5] = axim_q.fetch_err;
  end

  // Bits set this cycle, the event count and the lowest code
  logic         [NUM_ERR_CODE-1:0] err_set;
  logic         [             2:0] err_number;
  logic                            err_any;
  ivm_err_evt_t                    err_lowest;

  always_comb begin
    err_set    = '0;
    err_lowest = '0;
    for (int source = 0; source < NUM_ERR_SOURCE; source++) begin
      if (err_event[source].valid) begin
        err_set[err_event[source].code] = 1'b1;
        if (!err_lowest.valid || (err_event[source].code < err_lowest.code)) begin
          err_lowest = err_event[source];
        end
      end
    end
    err_number = (3'(err_event[0].valid) + 3'(err_event[1].valid)) +
                 (3'(err_event[2].valid) + 3'(err_event[3].valid)) +
                 (3'(err_event[4].valid) + 3'(err_event[5].valid));
    err_any = err_lowest.valid;
  end

  // --------------------------------------------------------------------------
  // Sticky log and first error
  // --------------------------------------------------------------------------

  logic         [NUM_ERR_CODE-1:0] err_status_q;
  logic         [NUM_ERR_CODE-1:0] err_clear;
  ivm_err_evt_t                    err_first_q;
  logic                            err_rearm;

  assign err_clear = write_err_status ? (write_mask[NUM_ERR_CODE-1:0] &
                                         request_q.wdata[NUM_ERR_CODE-1:0]) : '0;

  // A write that leaves the log at zero re-arms the record, not counting
  // bits that hardware sets in the same cycle
  assign err_rearm = write_err_status && ((err_status_q & ~err_clear) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q <= '0;
      err_first_q  <= '0;
    end else begin
      err_status_q <= (err_status_q & ~err_clear) | err_set;

      if (err_rearm || !err_first_q.valid) begin
        err_first_q <= err_lowest;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Interrupt
  // --------------------------------------------------------------------------

  logic [NUM_IRQ-1:0] irq_status_q;
  logic [NUM_IRQ-1:0] irq_set;
  logic [NUM_IRQ-1:0] irq_clear;
  logic               irq_q;

  always_comb begin
    irq_set                 = '0;
    irq_set[IRQ_ERROR]      = err_any;
    irq_set[IRQ_SLOT_READY] = seq_q.slot_ready;
    irq_set[IRQ_DL_SWAP]    = seq_q.dl_swap;
    irq_set[IRQ_UL_SWAP]    = seq_q.ul_swap;
  end

  assign irq_clear = write_irq_status ? (write_mask[NUM_IRQ-1:0] &
                                         request_q.wdata[NUM_IRQ-1:0]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      irq_q        <= |(irq_status_q & irq_enable_q[NUM_IRQ-1:0]);
    end
  end

  assign irq_o = irq_q;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------

  // Saturation flags of all ports and lanes, summed in two registered steps
  // of two adder levels each, so CNT_SATURATION counts two cycles after the
  // per-port and per-lane counters
  localparam int NUM_SAT = MAX_ANT_PORT + NUM_LANE;
  localparam int NUM_SAT_QUAD = NUM_SAT / 4;

  logic [     NUM_SAT-1:0]      sat_flags;
  logic [NUM_SAT_QUAD-1:0][2:0] sat_quad_q;
  logic [             1:0][4:0] sat_half_q;
  inc_t                         sat_total;

  assign sat_flags = {apply_q.sat_layer, apply_q.sat_ant};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sat_quad_q <= '0;
      sat_half_q <= '0;
    end else begin
      for (int quad = 0; quad < NUM_SAT_QUAD; quad++) begin
        sat_quad_q[quad] <= (3'(sat_flags[4*quad]) + 3'(sat_flags[4*quad+1])) +
                            (3'(sat_flags[4*quad+2]) + 3'(sat_flags[4*quad+3]));
      end
      sat_half_q[0] <= (5'(sat_quad_q[0]) + 5'(sat_quad_q[1])) +
                       (5'(sat_quad_q[2]) + 5'(sat_quad_q[3]));
      sat_half_q[1] <= 5'(sat_quad_q[4]) + 5'(sat_quad_q[5]);
    end
  end

  assign sat_total = inc_t'(sat_half_q[0]) + inc_t'(sat_half_q[1]);

  inc_t [NUM_CNT-1:0] increment;

  always_comb begin
    increment                = '0;
    increment[CNT_ERR]       = inc_t'(err_number);
    increment[CNT_BASIS_SAT] = inc_t'(engine_q.basis_sat);
    increment[CNT_LATE]      = inc_t'(seq_q.late_job);
    increment[CNT_REJECT]    = inc_t'(seq_q.desc_reject);
    increment[CNT_MALFORMED] = inc_t'(ingest_q.malformed);
    increment[CNT_RANK]      = inc_t'(engine_q.rank_drops);
    increment[CNT_COLLAPSE]  = inc_t'(engine_q.collapsed_layers);
    increment[CNT_PIVOT]     = inc_t'(engine_q.pivot_hits);
    increment[CNT_SAT]       = sat_total;
    increment[CNT_SOLVE_SAT] = inc_t'(engine_q.solve_sat);
    for (int port = 0; port < MAX_ANT_PORT; port++) begin
      increment[CNT_SAT_ANT+port] = inc_t'(apply_q.sat_ant[port]);
    end
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      increment[CNT_SAT_LANE+lane] = inc_t'(apply_q.sat_layer[lane]);
    end
  end

  function automatic addr_t counter_addr(int index);
    if (index < CNT_SAT_ANT) begin
      return ADDR_ERR_COUNT + addr_t'(4 * index);
    end else if (index < CNT_SAT_LANE) begin
      return ADDR_SAT_ANT + addr_t'(4 * (index - CNT_SAT_ANT));
    end else begin
      return ADDR_SAT_LANE + addr_t'(4 * (index - CNT_SAT_LANE));
    end
  endfunction

  // Any write clears a counter, whatever its strobes. An increment in the
  // same cycle is kept, so no event is lost to the clear.
  word_t [NUM_CNT-1:0] counter_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counter_q <= '0;
    end else begin
      for (int index = 0; index < NUM_CNT; index++) begin
        logic [AXIL_DATA_W:0] sum;
        if (write && (addr == counter_addr(index))) begin
          sum = {1'b0, word_t'(increment[index])};
        end else begin
          sum = {1'b0, counter_q[index]} + {1'b0, word_t'(increment[index])};
        end
        counter_q[index] <= sum[AXIL_DATA_W] ? '1 : sum[AXIL_DATA_W-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // SINR
  // --------------------------------------------------------------------------

  logic [NUM_LANE-1:0][SINR_W-1:0] sinr_q;
  logic                            sinr_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sinr_q       <= '0;
      sinr_valid_q <= 1'b0;
    end else if (apply_q.sinr_valid) begin
      sinr_q       <= apply_q.sinr;
      sinr_valid_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Read mux and response
  // --------------------------------------------------------------------------

  word_t build_value;
  word_t status_value;
  word_t slot_status_value;
  word_t err_first_value;
  word_t pm_status_value;

  always_comb begin
    build_value            = '0;
    build_value[7:0]       = 8'(CFG.NUM_ANT);
    build_value[15:8]      = 8'(CFG.NUM_LAYER);
    build_value[19:16]     = 4'(CFG.NUM_NULL);
    build_value[26:20]     = 7'(CFG.NUM_GROUP);
    build_value[30:28]     = 3'(CFG.NUM_COLUMN);
    build_value[31]        = WEIGHTS_ONLY;

    status_value           = '0;
    status_value[4:0]      = seq_q.queue_level;
    status_value[5]        = !desc_push_rsp_i.ready;
    status_value[7:6]      = seq_q.bank_state[0];
    status_value[9:8]      = seq_q.bank_state[1];
    status_value[10]       = seq_q.dl_bank_valid;
    status_value[11]       = seq_q.dl_bank;
    status_value[12]       = seq_q.ul_bank_valid;
    status_value[13]       = seq_q.ul_bank;
    status_value[14]       = engine_q.busy;

    slot_status_value      = {seq_q.ul_slot, seq_q.dl_slot, seq_q.bank_slot[1], seq_q.bank_slot[0]};

    err_first_value        = '0;
    err_first_value[3:0]   = err_first_q.code;
    err_first_value[15:8]  = err_first_q.slot;
    err_first_value[22:16] = err_first_q.group;
    err_first_value[31]    = err_first_q.valid;

    pm_status_value        = '0;
    pm_status_value[7:0]   = pm_status_i.column_enable;
    pm_status_value[14:8]  = pm_status_i.unit_enable;
  end

  word_t weights_data;
  logic  weights_mapped;

  always_comb begin
    weights_data   = '0;
    weights_mapped = WEIGHTS_ONLY;
    case (addr)
      ADDR_RING_BASE_LO:   weights_data = ring_base_lo_q;
      ADDR_RING_BASE_HI:   weights_data = ring_base_hi_q;
      ADDR_RING_SIZE:      weights_data = ring_size_q;
      ADDR_RING_PROD:      weights_data = ring_prod_q;
      ADDR_RING_CONS:      weights_data = word_t'(axim_q.ring_cons);
      ADDR_STATUS_BASE_LO: weights_data = status_base_lo_q;
      ADDR_STATUS_BASE_HI: weights_data = status_base_hi_q;
      ADDR_STATUS_SIZE:    weights_data = status_size_q;
      ADDR_STATUS_COUNT:   weights_data = axim_q.status_count;
      ADDR_AXI_STATUS:     weights_data = axi_status_value;
      ADDR_AXI_CTRL:       weights_data = axi_ctrl_q;
      default:             weights_mapped = 1'b0;
    endcase
  end

  word_t read_data;
  logic  mapped;

  always_comb begin
    read_data = '0;
    mapped    = 1'b1;
    case (addr)
      ADDR_ID:             read_data = ID_VALUE;
      ADDR_BUILD:          read_data = build_value;
      ADDR_CTRL:           read_data = ctrl_q;
      ADDR_STATUS:         read_data = status_value;
      ADDR_GROUP_ACTIVE:   read_data = group_active_q;
      ADDR_RANK_THRESHOLD: read_data = rank_threshold_q;
      ADDR_COLLAPSE_RATIO: read_data = collapse_ratio_q;
      ADDR_PIVOT_FLOOR:    read_data = pivot_floor_q;
      ADDR_DL_POWER_LIMIT: read_data = dl_power_limit_q;
      ADDR_WATCHDOG:       read_data = watchdog_q;
      ADDR_SLOT_STATUS:    read_data = slot_status_value;
      ADDR_SLOT_TIMEOUT:   read_data = slot_timeout_q;
      ADDR_IRQ_ENABLE:     read_data = irq_enable_q;
      ADDR_IRQ_STATUS:     read_data = word_t'(irq_status_q);
      ADDR_ERR_STATUS:     read_data = word_t'(err_status_q);
      ADDR_ERR_FIRST:      read_data = err_first_value;
      ADDR_DESC_PUSH:      read_data = '0;
      ADDR_DESC_LEVEL:     read_data = word_t'(desc_push_rsp_i.level);
      ADDR_PM_CTRL:        read_data = pm_ctrl_q;
      ADDR_PM_WINDOW:      read_data = pm_status_i.window;
      ADDR_PM_CLEAR:       read_data = '0;
      ADDR_PM_STATUS:      read_data = pm_status_value;
      // Indexed registers, one-hot, so an OR tree rather than a priority chain
      default: begin
        mapped = 1'b0;
        for (int index = 0; index < NUM_CNT; index++) begin
          read_data |= (addr == counter_addr(index)) ? counter_q[index] : '0;
          mapped |= (addr == counter_addr(index));
        end
        for (int lane = 0; lane < NUM_LANE; lane++) begin
          read_data |= (addr == ADDR_SINR + addr_t'(4 * lane)) ?
                       word_t'({sinr_valid_q, sinr_q[lane]}) : '0;
          mapped |= (addr == ADDR_SINR + addr_t'(4 * lane));
        end
        for (int word = 0; word < DESC_WORDS; word++) begin
          read_data |= (addr == ADDR_DESC_DATA + addr_t'(4 * word)) ? desc_data_q[word] : '0;
          mapped |= (addr == ADDR_DESC_DATA + addr_t'(4 * word));
        end
        read_data |= weights_data;
        mapped |= weights_mapped;
        read_data |= cal_read_data;
        mapped |= cal_mapped;
        for (int column = 0; column < MAX_COLUMN; column++) begin
          read_data |= (addr == ADDR_PM_COLUMN + addr_t'(4 * column)) ?
                       pm_status_i.column_cycles[column] : '0;
          mapped |= (addr == ADDR_PM_COLUMN + addr_t'(4 * column));
        end
        for (int unit = 0; unit < NUM_ENG_UNIT; unit++) begin
          read_data |= (addr == ADDR_PM_UNIT + addr_t'(4 * unit)) ?
                       pm_status_i.unit_cycles[unit] : '0;
          mapped |= (addr == ADDR_PM_UNIT + addr_t'(4 * unit));
        end
      end
    endcase
  end

  // A window write is answered when its range check ends, two cycles later
  // than any other access
  reg_rsp_t rsp_q;
  logic     answer_now;

  assign answer_now = request_q.valid && !cal_defer;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_q <= '0;
    end else begin
      rsp_q       <= '0;
      rsp_q.valid <= answer_now || cal_answer;
      rsp_q.err   <= (answer_now && (!mapped || push_refused)) || cal_refused;
      rsp_q.rdata <= (read && mapped) ? read_data : '0;
    end
  end

  assign reg_rsp_o = rsp_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  assert property (@(posedge clk) disable iff (!rst_n) desc_push_o.valid |-> desc_push_rsp_i.ready);

  assert property (@(posedge clk) disable iff (!rst_n) desc_push_o.valid |=> !desc_push_o.valid);

  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_o.valid |-> $past(
      request_q.valid && !cal_defer
  ) || $past(
      cal_answer
  ));

  // The commit has fallen by the cycle after the take
  assert property (@(posedge clk) disable iff (!rst_n) seq_q.cal_take |-> !cal_ctrl_o.commit);

  // The register file reports at most one event per cycle
  assert property (@(posedge clk) disable iff (!rst_n) !(push_refused && cal_err.valid));

  assert property (@(posedge clk) disable iff (!rst_n) (err_status_q == '0) |-> !err_first_q.valid);

  assert property (@(posedge clk) disable iff (!rst_n) !err_status_q[ERR_NONE]);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
