// ============================================================================
// ivm_regs_env.sv
// Formal environment of the log, counters and calibration
// ============================================================================

module ivm_regs_env
  import ivm_pkg::*;
#(
    parameter bit WEIGHTS_ONLY = 1'b0
) (
    input logic               clk,
    input logic               rst_n,
    input ivm_reg_req_t       reg_req_i,
    input ivm_seq_status_t    seq_status_i,
    input ivm_ingest_status_t ingest_status_i,
    input ivm_engine_status_t engine_status_i,
    input ivm_apply_status_t  apply_status_i,
    input ivm_axim_status_t   axim_status_i,
    input ivm_pm_status_t     pm_status_i,
    input ivm_desc_push_t     ring_push_i,
    input logic               head_take_i
);

  typedef logic [AXIL_ADDR_W-1:0] addr_t;
  typedef logic [AXIL_DATA_W-1:0] word_t;

  localparam addr_t ADDR_STATUS = 12'h00C;
  localparam addr_t ADDR_IRQ_ENABLE = 12'h030;
  localparam addr_t ADDR_IRQ_STATUS = 12'h034;
  localparam addr_t ADDR_ERR_STATUS = 12'h040;
  localparam addr_t ADDR_ERR_FIRST = 12'h044;
  localparam addr_t ADDR_ERR_COUNT = 12'h048;
  localparam addr_t ADDR_SAT_ANT = 12'h100;
  localparam addr_t ADDR_SAT_LANE = 12'h140;
  localparam addr_t ADDR_DESC_DATA = 12'h200;
  localparam addr_t ADDR_DESC_PUSH = 12'h240;
  localparam addr_t ADDR_DESC_LEVEL = 12'h244;
  localparam addr_t ADDR_CAL_CTRL = 12'h260;
  localparam addr_t ADDR_CAL_STATUS = 12'h264;
  localparam addr_t ADDR_CAL_COEF = 12'h300;

  // Counters in offset order, ERR_COUNT to CNT_SOLVE_SAT, SAT_ANT, SAT_LANE
  localparam int NUM_EVENT_CNT = 10;
  localparam int NUM_CNT = NUM_EVENT_CNT + MAX_ANT_PORT + NUM_LANE;
  localparam int CNT_ERR = 0;
  localparam int CNT_BASIS_SAT = 1;
  localparam int CNT_LATE_JOB = 2;
  localparam int CNT_DESC_REJECT = 3;
  localparam int CNT_GROUP_MALFORMED = 4;
  localparam int CNT_RANK_DROP = 5;
  localparam int CNT_LAYER_COLLAPSE = 6;
  localparam int CNT_PIVOT_FLOOR = 7;
  localparam int CNT_SATURATION = 8;
  localparam int CNT_SOLVE_SAT = 9;
  localparam int CNT_SAT_ANT = NUM_EVENT_CNT;
  localparam int CNT_SAT_LANE = NUM_EVENT_CNT + MAX_ANT_PORT;

  localparam int NUM_SOURCE = 6;
  localparam int SRC_SEQ = 0;
  localparam int SRC_INGEST = 1;
  localparam int SRC_APPLY = 2;
  localparam int SRC_REGS = 3;
  localparam int SRC_WRITE_OUT = 4;
  localparam int SRC_FETCH = 5;

  localparam word_t COUNT_MAX = '1;

  localparam int NUM_COEF = CFG_LAYOUT.NUM_ANT;
  localparam int COEF_INDEX_W = $clog2(NUM_COEF);

  typedef logic [CAL_IQ_W-1:0] coef_t;

  // --------------------------------------------------------------------------
  // Register file and descriptor queue
  // --------------------------------------------------------------------------

  ivm_reg_rsp_t                         reg_rsp;
  ivm_ctrl_t                            ctrl;
  ivm_desc_push_t                       regs_push;
  ivm_desc_push_t                       queue_push;
  ivm_desc_push_rsp_t                   queue_rsp;
  ivm_desc_push_rsp_t                   regs_push_rsp;
  ivm_apply_status_t                    apply_status;
  ivm_axim_status_t                     axim_status;
  ivm_axim_ctrl_t                       axim_ctrl;
  ivm_pm_ctrl_t                         pm_ctrl;
  logic                                 irq;
  ivm_cal_ctrl_t                        cal_ctrl;
  coef_t              [   NUM_COEF-1:0] cal_table;
  logic               [CAL_SHIFT_W-1:0] cal_shift;
  ivm_desc_push_t                       head;
  logic                                 head_fault;
  logic               [ DESC_SEQ_W-1:0] head_seq;

  // Build glue as in ivm_core and the two tops
  always_comb begin
    queue_push          = WEIGHTS_ONLY ? ring_push_i : regs_push;
    regs_push_rsp       = queue_rsp;
    regs_push_rsp.ready = queue_rsp.ready && !WEIGHTS_ONLY;
    apply_status        = WEIGHTS_ONLY ? '0 : apply_status_i;
    axim_status         = WEIGHTS_ONLY ? axim_status_i : '0;
  end

  ivm_regs #(
      .CFG         (CFG_LAYOUT),
      .WEIGHTS_ONLY(WEIGHTS_ONLY)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp),
      .ctrl_o         (ctrl),
      .desc_push_o    (regs_push),
      .desc_push_rsp_i(regs_push_rsp),
      .seq_status_i   (seq_status_i),
      .ingest_status_i(ingest_status_i),
      .engine_status_i(engine_status_i),
      .apply_status_i (apply_status),
      .axim_ctrl_o    (axim_ctrl),
      .axim_status_i  (axim_status),
      .pm_ctrl_o      (pm_ctrl),
      .pm_status_i    (pm_status_i),
      .cal_ctrl_o     (cal_ctrl),
      .cal_table_o    (cal_table),
      .cal_shift_o    (cal_shift),
      .irq_o          (irq)
  );

  ivm_job_seq_intake #(
      .CFG(CFG_LAYOUT)
  ) u_queue (
      .clk            (clk),
      .rst_n          (rst_n),
      .desc_push_i    (queue_push),
      .desc_push_rsp_o(queue_rsp),
      .head_o         (head),
      .head_fault_o   (head_fault),
      .head_seq_o     (head_seq),
      .head_take_i    (head_take_i)
  );

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

`ifdef FREE_START
  // Covers of the 32-bit limits start from any state that the proof allows
  assume property (@(posedge clk) rst_n);
`else
  assume property (@(posedge clk) !first_q || !rst_n);
`endif

  // One request in flight on the register bus. The next one may be presented
  // in the cycle of the response, one cycle earlier than the bridge does it.
  logic outstanding_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
    end else if (reg_req_i.valid) begin
      outstanding_q <= 1'b1;
    end else if (reg_rsp.valid) begin
      outstanding_q <= 1'b0;
    end
  end

  assume property (@(posedge clk) !reg_req_i.valid || !outstanding_q || reg_rsp.valid);

  // Each source reports only its own codes
  function automatic logic code_in(ivm_err_evt_t event_in, logic [NUM_ERR_CODE-1:0] codes);
    return !event_in.valid || ((event_in.code < NUM_ERR_CODE) && codes[event_in.code]);
  endfunction

  localparam logic [NUM_ERR_CODE-1:0] SEQ_CODES = 14'b00_0011_0000_0110;
  localparam logic [NUM_ERR_CODE-1:0] INGEST_CODES = 14'b00_0000_0011_0000;
  localparam logic [NUM_ERR_CODE-1:0] APPLY_CODES = 14'b00_0100_1100_0000;
  localparam logic [NUM_ERR_CODE-1:0] AXI_CODES = 14'b00_1000_0000_0000;

  assume property (@(posedge clk) code_in(seq_status_i.err, SEQ_CODES));
  assume property (@(posedge clk) code_in(ingest_status_i.err, INGEST_CODES));
  assume property (@(posedge clk) code_in(apply_status_i.err, APPLY_CODES));
  assume property (@(posedge clk) code_in(axim_status_i.err, AXI_CODES));
  assume property (@(posedge clk) code_in(axim_status_i.fetch_err, AXI_CODES));

  // The sequencer takes only a valid head, and the ring pushes only into a
  // queue that is not full
  assume property (@(posedge clk) !head_take_i || head.valid);
  assume property (@(posedge clk) !ring_push_i.valid || (WEIGHTS_ONLY && queue_rsp.ready));

  // The sequencer takes only a waiting commit, and the engine reports one
  // copy for each take
  logic copy_due_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_due_q <= 1'b0;
    end else if (seq_status_i.cal_take) begin
      copy_due_q <= 1'b1;
    end else if (engine_status_i.cal_loaded) begin
      copy_due_q <= 1'b0;
    end
  end

  assume property (@(posedge clk) !seq_status_i.cal_take || cal_ctrl.commit);
  assume property (@(posedge clk) !engine_status_i.cal_loaded || copy_due_q);

  // --------------------------------------------------------------------------
  // Access cycle
  // --------------------------------------------------------------------------

  // The register file acts on a request in the cycle after the bus presents
  // it and answers in the cycle after that
  ivm_reg_req_t access_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_q <= '0;
    end else begin
      access_q <= reg_req_i;
    end
  end

  logic  write_access;
  logic  read_access;
  addr_t access_addr;
  word_t strobe_mask;
  word_t written_ones;

  assign write_access = access_q.valid && access_q.write;
  assign read_access  = access_q.valid && !access_q.write;
  assign access_addr  = {access_q.addr[AXIL_ADDR_W-1:2], 2'b00};

  always_comb begin
    for (int lane = 0; lane < 4; lane++) begin
      strobe_mask[8*lane+:8] = {8{access_q.wstrb[lane]}};
    end
  end

  assign written_ones = access_q.wdata & strobe_mask;

  function automatic logic writes(addr_t offset);
    return write_access && (access_addr == offset);
  endfunction

  // --------------------------------------------------------------------------
  // Unit reports, one cycle late at the log
  // --------------------------------------------------------------------------

  ivm_seq_status_t                                seq_q;
  ivm_ingest_status_t                             ingest_q;
  ivm_engine_status_t                             engine_q;
  ivm_apply_status_t                              apply_q;
  ivm_axim_status_t                               axim_q;
  logic               [MAX_ANT_PORT+NUM_LANE-1:0] sat_late_q[2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q      <= '0;
      ingest_q   <= '0;
      engine_q   <= '0;
      apply_q    <= '0;
      axim_q     <= '0;
      sat_late_q <= '{default: '0};
    end else begin
      seq_q         <= seq_status_i;
      ingest_q      <= ingest_status_i;
      engine_q      <= engine_status_i;
      apply_q       <= apply_status;
      axim_q        <= axim_status;
      sat_late_q[0] <= {apply_q.sat_layer, apply_q.sat_ant};
      sat_late_q[1] <= sat_late_q[0];
    end
  end

  // --------------------------------------------------------------------------
  // Descriptor queue
  // --------------------------------------------------------------------------

  // Descriptors in the queue, and an accepted push on its way into it
  logic  [DESC_LEVEL_W-1:0] held_q;
  logic                     pending_q;
  word_t                    staged_q;
  logic                     push_access;
  logic                     queue_full;
  logic                     push_refused;
  logic                     push_accepted;
  logic                     ring_push;

  assign push_access   = writes(ADDR_DESC_PUSH);
  assign queue_full    = (held_q + DESC_LEVEL_W'(pending_q)) == DESC_LEVEL_W'(DESC_QUEUE_DEPTH);
  assign push_refused  = push_access && (queue_full || WEIGHTS_ONLY);
  assign push_accepted = push_access && !push_refused;
  assign ring_push     = ring_push_i.valid && WEIGHTS_ONLY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q    <= '0;
      pending_q <= 1'b0;
      staged_q  <= '0;
    end else begin
      pending_q <= push_accepted;
      held_q    <= held_q + DESC_LEVEL_W'(pending_q) + DESC_LEVEL_W'(ring_push)
          - DESC_LEVEL_W'(head_take_i);
      if (writes(ADDR_DESC_DATA)) begin
        staged_q <= (staged_q & ~strobe_mask) | written_ones;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Calibration
  // --------------------------------------------------------------------------

  // A window write is merged at its access, judged in the next cycle and
  // takes effect in the cycle after, when the register file answers it. A
  // write while PENDING is refused at once.
  coef_t [    NUM_COEF-1:0] coef_q;
  logic                     cal_enable_q;
  logic                     cal_pending_q;
  logic                     cal_commit_q;
  logic                     cal_commit_enable_q;

  logic  [COEF_INDEX_W-1:0] coef_index;
  logic                     coef_mapped;
  logic                     coef_write;
  logic                     ctrl_write;
  logic                     pending_refused;
  logic                     commit_write;
  coef_t                    coef_merged;
  logic  [            31:0] wait_power;

  logic  [             1:0] coef_wait_q;
  logic  [COEF_INDEX_W-1:0] wait_index_q;
  coef_t                    wait_value_q;
  logic                     wait_accepted_q;
  logic                     coef_answer;

  // Table scale: headroom bits of every entry and the shift they give
  localparam int SCALE_STEPS = (1 << CAL_SHIFT_W) - 1;

  typedef logic [SCALE_STEPS-1:0] headroom_t;

  headroom_t                   wait_headroom;
  headroom_t                   wait_headroom_q;
  headroom_t [   NUM_COEF-1:0] headroom_q;
  headroom_t                   table_headroom;
  logic                        headroom_ordered;
  logic      [CAL_SHIFT_W-1:0] table_shift;
  logic      [CAL_SHIFT_W-1:0] shift_q;

  assign coef_index = access_addr[2+:COEF_INDEX_W];
  assign coef_mapped = (access_addr >= ADDR_CAL_COEF)
      && (access_addr < ADDR_CAL_COEF + addr_t'(4 * NUM_COEF));
  assign coef_write = write_access && coef_mapped;
  assign ctrl_write = writes(ADDR_CAL_CTRL);
  assign pending_refused = (coef_write || ctrl_write) && cal_pending_q;
  assign commit_write = ctrl_write && !cal_pending_q && access_q.wstrb[0] && access_q.wdata[1];

  assign coef_merged = (coef_q[coef_index] & ~strobe_mask) | written_ones;
  assign coef_answer = coef_wait_q[1];

  // The two squares are taken from the register file, whose pipeline holds
  // the same value as the model (cal_check_stages). Squares computed here
  // again left the induction undecided after 15 minutes, so the squaring is
  // checked by the register testbench and not in this proof.
  assign wait_power = 32'(u_dut.u_cal.square_re) + 32'(u_dut.u_cal.square_im);

  assign wait_headroom = {
    wait_power <= 32'h0040_0000, wait_power <= 32'h0100_0000, wait_power <= 32'h0400_0000
  };

  always_comb begin
    table_headroom   = '1;
    headroom_ordered = 1'b1;
    for (int entry = 0; entry < NUM_COEF; entry++) begin
      table_headroom &= headroom_q[entry];
      headroom_ordered &= (headroom_q[entry] & (headroom_q[entry] + 1'b1)) == '0;
    end
  end

  always_comb begin
    case (table_headroom)
      3'b001:  table_shift = 2'd1;
      3'b011:  table_shift = 2'd2;
      3'b111:  table_shift = 2'd3;
      default: table_shift = 2'd0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_headroom_q <= '0;
      headroom_q      <= '0;
      shift_q         <= '0;
    end else begin
      if (coef_wait_q[0]) begin
        wait_headroom_q <= wait_headroom;
      end
      if (coef_answer && wait_accepted_q) begin
        headroom_q[wait_index_q] <= wait_headroom_q;
      end
      shift_q <= table_shift;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef_q              <= {NUM_COEF{CAL_ONE}};
      cal_enable_q        <= 1'b0;
      cal_pending_q       <= 1'b0;
      cal_commit_q        <= 1'b0;
      cal_commit_enable_q <= 1'b0;
      coef_wait_q         <= '0;
      wait_index_q        <= '0;
      wait_value_q        <= '0;
      wait_accepted_q     <= 1'b0;
    end else begin
      coef_wait_q <= {coef_wait_q[0], coef_write && !cal_pending_q};
      if (coef_write && !cal_pending_q) begin
        wait_index_q <= coef_index;
        wait_value_q <= coef_merged;
      end
      if (coef_wait_q[0]) begin
        wait_accepted_q <= wait_power <= CAL_MAG_LIMIT;
      end
      if (coef_answer && wait_accepted_q) begin
        coef_q[wait_index_q] <= wait_value_q;
      end

      if (ctrl_write && !cal_pending_q && access_q.wstrb[0]) begin
        cal_enable_q <= access_q.wdata[0];
      end
      if (commit_write) begin
        cal_commit_enable_q <= access_q.wdata[0];
        cal_commit_q        <= 1'b1;
        cal_pending_q       <= 1'b1;
      end
      if (seq_status_i.cal_take) begin
        cal_commit_q <= 1'b0;
      end
      if (engine_q.cal_loaded) begin
        cal_pending_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Error events of the cycle
  // --------------------------------------------------------------------------

  ivm_err_evt_t [NUM_SOURCE-1:0] source_event;

  always_comb begin
    source_event             = '0;
    source_event[SRC_SEQ]    = seq_q.err;
    source_event[SRC_INGEST] = ingest_q.err;
    source_event[SRC_APPLY]  = apply_q.err;
    if (push_refused) begin
      source_event[SRC_REGS].valid = 1'b1;
      source_event[SRC_REGS].code  = ERR_QUEUE_FULL;
      source_event[SRC_REGS].slot  = staged_q[7:0];
      source_event[SRC_REGS].group = staged_q[22:16];
    end else if (pending_refused) begin
      source_event[SRC_REGS].valid = 1'b1;
      source_event[SRC_REGS].code  = ERR_CAL_PENDING;
      source_event[SRC_REGS].group = coef_write ? GROUP_W'(coef_index) : '0;
    end else if (coef_answer && !wait_accepted_q) begin
      source_event[SRC_REGS].valid = 1'b1;
      source_event[SRC_REGS].code  = ERR_CAL_RANGE;
      source_event[SRC_REGS].group = GROUP_W'(wait_index_q);
    end
    source_event[SRC_WRITE_OUT] = axim_q.err;
    source_event[SRC_FETCH]     = axim_q.fetch_err;
  end

  // Bits to set, number of events, and the lowest code. Two events can share
  // the lowest code only as AXI errors of the write-out and the fetch, and
  // the record may then hold either, so both are kept.
  logic         [NUM_ERR_CODE-1:0] event_bits;
  logic         [             2:0] event_count;
  logic         [             3:0] lowest_code;
  ivm_err_evt_t                    lowest_event;
  ivm_err_evt_t                    lowest_other;

  always_comb begin
    event_bits  = '0;
    event_count = '0;
    lowest_code = 4'hF;
    for (int source = 0; source < NUM_SOURCE; source++) begin
      if (source_event[source].valid) begin
        event_bits[source_event[source].code] = 1'b1;
        event_count += 3'd1;
        if (source_event[source].code < lowest_code) begin
          lowest_code = source_event[source].code;
        end
      end
    end
    lowest_event = '0;
    lowest_other = '0;
    for (int source = NUM_SOURCE - 1; source >= 0; source--) begin
      if (source_event[source].valid && (source_event[source].code == lowest_code)) begin
        lowest_event = source_event[source];
      end
    end
    for (int source = 0; source < NUM_SOURCE; source++) begin
      if (source_event[source].valid && (source_event[source].code == lowest_code)) begin
        lowest_other = source_event[source];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Expected log, interrupt and counters
  // --------------------------------------------------------------------------

  logic         [NUM_ERR_CODE-1:0] err_status_q;
  logic                            err_write;
  logic         [NUM_ERR_CODE-1:0] err_clear;
  logic                            rearm;
  ivm_err_evt_t                    record_q;
  ivm_err_evt_t                    record_other_q;
  logic         [     NUM_IRQ-1:0] irq_status_q;
  logic         [     NUM_IRQ-1:0] irq_enable_q;
  logic         [     NUM_IRQ-1:0] irq_set;
  logic         [     NUM_IRQ-1:0] irq_clear;
  logic                            irq_q;

  assign err_write = writes(ADDR_ERR_STATUS);
  assign err_clear = err_write ? written_ones[NUM_ERR_CODE-1:0] : '0;
  assign rearm     = err_write && ((err_status_q & ~err_clear) == '0);

  assign irq_set   = {seq_q.ul_swap, seq_q.dl_swap, seq_q.slot_ready, event_count != '0};
  assign irq_clear = writes(ADDR_IRQ_STATUS) ? written_ones[NUM_IRQ-1:0] : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_status_q   <= '0;
      record_q       <= '0;
      record_other_q <= '0;
      irq_status_q   <= '0;
      irq_enable_q   <= '0;
      irq_q          <= 1'b0;
    end else begin
      err_status_q <= (err_status_q & ~err_clear) | event_bits;
      if (rearm || (!record_q.valid && (event_count != '0))) begin
        record_q       <= lowest_event;
        record_other_q <= lowest_other;
      end
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
      if (writes(ADDR_IRQ_ENABLE)) begin
        irq_enable_q <= (irq_enable_q & ~strobe_mask[NUM_IRQ-1:0]) | written_ones[NUM_IRQ-1:0];
      end
      irq_q <= (irq_status_q & irq_enable_q) != '0;
    end
  end

  function automatic addr_t counter_offset(int index);
    if (index < CNT_SAT_ANT) begin
      return ADDR_ERR_COUNT + addr_t'(4 * index);
    end else if (index < CNT_SAT_LANE) begin
      return ADDR_SAT_ANT + addr_t'(4 * (index - CNT_SAT_ANT));
    end
    return ADDR_SAT_LANE + addr_t'(4 * (index - CNT_SAT_LANE));
  endfunction

  word_t [NUM_CNT-1:0] increment;

  always_comb begin
    increment                      = '0;
    increment[CNT_ERR]             = word_t'(event_count);
    increment[CNT_BASIS_SAT]       = word_t'(engine_q.basis_sat);
    increment[CNT_LATE_JOB]        = word_t'(seq_q.late_job);
    increment[CNT_DESC_REJECT]     = word_t'(seq_q.desc_reject);
    increment[CNT_GROUP_MALFORMED] = word_t'(ingest_q.malformed);
    increment[CNT_RANK_DROP]       = word_t'(engine_q.rank_drops);
    increment[CNT_LAYER_COLLAPSE]  = word_t'(engine_q.collapsed_layers);
    increment[CNT_PIVOT_FLOOR]     = word_t'(engine_q.pivot_hits);
    increment[CNT_SATURATION]      = word_t'($countones(sat_late_q[1]));
    increment[CNT_SOLVE_SAT]       = word_t'(engine_q.solve_sat);
    for (int port = 0; port < MAX_ANT_PORT; port++) begin
      increment[CNT_SAT_ANT+port] = word_t'(apply_q.sat_ant[port]);
    end
    for (int lane = 0; lane < NUM_LANE; lane++) begin
      increment[CNT_SAT_LANE+lane] = word_t'(apply_q.sat_layer[lane]);
    end
  end

  word_t [NUM_CNT-1:0] count_q;
  logic  [NUM_CNT-1:0] count_clear;

  always_comb begin
    for (int index = 0; index < NUM_CNT; index++) begin
      count_clear[index] = writes(counter_offset(index));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      for (int index = 0; index < NUM_CNT; index++) begin
        if (count_clear[index]) begin
          count_q[index] <= increment[index];
        end else if (count_q[index] > COUNT_MAX - increment[index]) begin
          count_q[index] <= COUNT_MAX;
        end else begin
          count_q[index] <= count_q[index] + increment[index];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Register reads and responses
  // --------------------------------------------------------------------------

  function automatic word_t record_word(ivm_err_evt_t record);
    word_t value;
    value        = '0;
    value[3:0]   = record.code;
    value[15:8]  = record.slot;
    value[22:16] = record.group;
    value[31]    = record.valid;
    return value;
  endfunction

  word_t expected_word;
  word_t expected_other;
  logic  expected_known;
  logic  status_read;

  always_comb begin
    expected_word  = '0;
    expected_known = 1'b1;
    status_read    = 1'b0;
    case (access_addr)
      ADDR_STATUS: begin
        status_read    = 1'b1;
        expected_known = 1'b0;
      end
      ADDR_IRQ_ENABLE: expected_word = word_t'(irq_enable_q);
      ADDR_IRQ_STATUS: expected_word = word_t'(irq_status_q);
      ADDR_ERR_STATUS: expected_word = word_t'(err_status_q);
      ADDR_ERR_FIRST:  expected_word = record_word(record_q);
      ADDR_DESC_DATA:  expected_word = staged_q;
      ADDR_DESC_LEVEL: expected_word = word_t'(held_q);
      ADDR_CAL_CTRL:   expected_word = word_t'(cal_enable_q);
      ADDR_CAL_STATUS: begin
        expected_word[0]     = cal_pending_q;
        expected_word[15:8]  = seq_q.cal_count;
        expected_word[23:16] = (seq_q.dl_bank_valid && !WEIGHTS_ONLY) ? seq_q.dl_cal_count : '0;
        expected_word[31:24] = (seq_q.ul_bank_valid && !WEIGHTS_ONLY) ? seq_q.ul_cal_count : '0;
      end
      default: begin
        expected_known = coef_mapped;
        expected_word  = coef_mapped ? coef_q[coef_index] : '0;
        for (int index = 0; index < NUM_CNT; index++) begin
          if (access_addr == counter_offset(index)) begin
            expected_word  = count_q[index];
            expected_known = 1'b1;
          end
        end
      end
    endcase
    expected_other = (access_addr == ADDR_ERR_FIRST) ? record_word(record_other_q) : expected_word;
  end

  logic  check_read_q;
  logic  check_status_q;
  logic  check_push_q;
  logic  check_cal_q;
  logic  cal_refused_q;
  logic  refused_q;
  logic  full_q;
  word_t expected_q;
  word_t expected_other_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_read_q     <= 1'b0;
      check_status_q   <= 1'b0;
      check_push_q     <= 1'b0;
      check_cal_q      <= 1'b0;
      cal_refused_q    <= 1'b0;
      refused_q        <= 1'b0;
      full_q           <= 1'b0;
      expected_q       <= '0;
      expected_other_q <= '0;
    end else begin
      check_read_q     <= read_access && expected_known;
      check_status_q   <= read_access && status_read;
      check_push_q     <= push_access;
      check_cal_q      <= ctrl_write || (coef_write && cal_pending_q) || coef_answer;
      cal_refused_q    <= pending_refused || (coef_answer && !wait_accepted_q);
      refused_q        <= push_refused;
      full_q           <= queue_full || WEIGHTS_ONLY;
      expected_q       <= expected_word;
      expected_other_q <= expected_other;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // Every request is answered once, and only one is in flight. A window
  // write is answered two cycles later than other accesses.
  bus_response :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (outstanding_q == (access_q.valid || (coef_wait_q != '0) || reg_rsp.valid))
                   && ($countones(
      {access_q.valid, coef_wait_q, reg_rsp.valid}
  ) <= 1));

  // Register reads return the expected values, unused bits zero
  register_read :
  assert property (@(posedge clk) disable iff (!rst_n) !check_read_q
                   || (reg_rsp.valid && !reg_rsp.err
                       && ((reg_rsp.rdata == expected_q) || (reg_rsp.rdata == expected_other_q))));

  status_full_bit :
  assert property (@(posedge clk) disable iff (!rst_n) !check_status_q
                   || (reg_rsp.valid && !reg_rsp.err && (reg_rsp.rdata[5] == full_q)));

  // A push into a full queue is refused even beside a pop, any other push is
  // taken, and a refused push leaves the queue as it was
  push_response :
  assert property (@(posedge clk) disable iff (!rst_n) !check_push_q
                   || (reg_rsp.valid && (reg_rsp.err == refused_q)));

  queue_level :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (u_queue.level_q == held_q) && (u_dut.push_valid_q == pending_q));

  // --------------------------------------------------------------------------
  // Calibration properties
  // --------------------------------------------------------------------------

  coef_t [NUM_COEF-1:0] table_past_q;
  logic                 pending_past_q;
  logic                 pending_held_q;
  logic                 take_past_q;
  logic                 commit_past_q;
  logic                 commit_write_past_q;
  logic                 loaded_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_past_q        <= {NUM_COEF{CAL_ONE}};
      pending_past_q      <= 1'b0;
      pending_held_q      <= 1'b0;
      take_past_q         <= 1'b0;
      commit_past_q       <= 1'b0;
      commit_write_past_q <= 1'b0;
      loaded_seen_q       <= 1'b0;
    end else begin
      table_past_q        <= cal_table;
      pending_past_q      <= u_dut.u_cal.pending_q;
      pending_held_q      <= u_dut.u_cal.pending_q && !engine_q.cal_loaded;
      take_past_q         <= seq_status_i.cal_take;
      commit_past_q       <= cal_ctrl.commit;
      commit_write_past_q <= commit_write;
      loaded_seen_q       <= loaded_seen_q || engine_q.cal_loaded;
    end
  end

  // Shadow table and control state follow the written values
  cal_table_value :
  assert property (@(posedge clk) disable iff (!rst_n) cal_table == coef_q);

  cal_control_value :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (u_dut.u_cal.enable_q == cal_enable_q)
                   && (u_dut.u_cal.pending_q == cal_pending_q)
                   && (cal_ctrl.commit == cal_commit_q)
                   && (cal_ctrl.enable == cal_commit_enable_q));

  // The range check pipeline holds the write that the model holds
  cal_check_stages :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (u_dut.u_cal.merge_valid_q == coef_wait_q[0])
                   && (u_dut.u_cal.check_valid_q == coef_wait_q[1])
                   && (!coef_wait_q[0] || ((u_dut.u_cal.merge_value_q == wait_value_q)
                                           && (u_dut.u_cal.merge_index_q == wait_index_q)))
                   && (!coef_wait_q[1] || ((u_dut.u_cal.check_value_q == wait_value_q)
                                           && (u_dut.u_cal.check_index_q == wait_index_q))));

  // The scale follows the table one cycle late, with the headroom of every
  // entry as the model holds it. The headroom bits are checked to be ordered
  // here because the thermometer check of ivm_regs_cal stays out of the
  // formal runs, and the induction needs it.
  cal_scale_value :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (u_dut.u_cal.headroom_q == headroom_q) && (cal_shift == shift_q)
                   && headroom_ordered
                   && (!coef_wait_q[1] || (u_dut.u_cal.check_headroom == wait_headroom_q)));

  // A copy is due only for a taken commit that is still pending
  cal_copy_due :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (!copy_due_q || (cal_pending_q && !cal_commit_q))
                   && (!engine_q.cal_loaded || (cal_pending_q && !cal_commit_q && !copy_due_q)));

  // CAL_CTRL and window writes are answered SLVERR exactly when refused
  cal_write_response :
  assert property (@(posedge clk) disable iff (!rst_n) !check_cal_q
                   || (reg_rsp.valid && (reg_rsp.err == cal_refused_q)));

  // No write changes the table while a commit is pending
  cal_table_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !pending_past_q
                   || (cal_table == table_past_q));

  // PENDING falls only on a copy reported by the engine
  cal_pending_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !pending_held_q || u_dut.u_cal.pending_q);

  // The sequencer sees a commit only from its write until its take
  cal_commit_take :
  assert property (@(posedge clk) disable iff (!rst_n) !take_past_q || !cal_ctrl.commit);

  cal_commit_start :
  assert property (@(posedge clk) disable iff (!rst_n) commit_past_q || !cal_ctrl.commit
                   || commit_write_past_q);

  cal_commit_pending :
  assert property (@(posedge clk) disable iff (!rst_n) !cal_ctrl.commit || u_dut.u_cal.pending_q);

  // A W1C bit set by hardware in the cycle of its clear stays set
  err_status_clear :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.err_status_q == err_status_q);

  irq_status_clear :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.irq_status_q == irq_status_q);

  irq_output :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (u_dut.irq_enable_q == word_t'(irq_enable_q)) && (irq == irq_q));

  // The first record, re-armed by a write that leaves ERR_STATUS at zero,
  // holds the lowest code of its cycle
  err_first_record :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((u_dut.err_first_q == record_q) || (u_dut.err_first_q == record_other_q))
                   && (record_other_q.valid == record_q.valid)
                   && (record_other_q.code == record_q.code));

  // Every counter clears to the increment of its write cycle, and stops at
  // 0xFFFF_FFFF
  for (genvar index = 0; index < NUM_CNT; index++) begin : g_counter
    counter_value :
    assert property (@(posedge clk) disable iff (!rst_n) u_dut.counter_q[index] == count_q[index]);
  end

  // The staged word 0 gives the slot and group of a refused push
  staged_word :
  assert property (@(posedge clk) disable iff (!rst_n) u_dut.desc_data_q[0] == staged_q);

  // --------------------------------------------------------------------------
  // Reachability of every case
  // --------------------------------------------------------------------------

  logic [NUM_SOURCE-1:0] source_valid;

  always_comb begin
    for (int source = 0; source < NUM_SOURCE; source++) begin
      source_valid[source] = source_event[source].valid;
    end
  end

`ifdef FREE_START
  // Counters at the limit, and a clear while at the limit
  for (genvar index = 0; index < NUM_CNT; index++) begin : g_saturation_cover
    cover property (@(posedge clk) disable iff (!rst_n) !count_clear[index]
                    && (increment[index] != '0) && (count_q[index] > COUNT_MAX - increment[index]));
  end

  cover property (@(posedge clk) disable iff (!rst_n) count_clear[CNT_ERR]
                  && (count_q[CNT_ERR] == COUNT_MAX) && (increment[CNT_ERR] != '0));
`elsif QUEUE_COVER
  cover property (@(posedge clk) disable iff (!rst_n) push_access && queue_full && head_take_i);

  cover property (@(posedge clk) disable iff (!rst_n) push_accepted && head_take_i
                  && (held_q == DESC_LEVEL_W'(DESC_QUEUE_DEPTH - 1)));

  // A refused push beside a sequencer event of a lower and of a higher code
  cover property (@(posedge clk) disable iff (!rst_n) source_valid[SRC_REGS]
                  && source_valid[SRC_SEQ] && (seq_q.err.code < ERR_QUEUE_FULL) && !record_q.valid);

  cover property (@(posedge clk) disable iff (!rst_n) source_valid[SRC_REGS]
                  && source_valid[SRC_SEQ] && (seq_q.err.code > ERR_QUEUE_FULL) && !record_q.valid);
`else
  // Clears against hardware updates of the same field
  cover property (@(posedge clk) disable iff (!rst_n) (err_clear & event_bits) != '0);

  cover property (@(posedge clk) disable iff (!rst_n) (irq_clear & irq_set & 4'b1110) != '0);

  cover property (@(posedge clk) disable iff (!rst_n) irq_clear[IRQ_ERROR] && irq_set[IRQ_ERROR]);

  cover property (@(posedge clk) disable iff (!rst_n) rearm && (err_status_q != '0)
                  && (event_count != '0));

  cover property (@(posedge clk) disable iff (!rst_n) err_write && !rearm && record_q.valid
                  && (event_count != '0));

  cover property (@(posedge clk) disable iff (!rst_n) count_clear[CNT_ERR]
                  && (increment[CNT_ERR] != '0));

  cover property (@(posedge clk) disable iff (!rst_n) count_clear[CNT_PIVOT_FLOOR]
                  && (increment[CNT_PIVOT_FLOOR] != '0) && (access_q.wstrb == '0));

  // Several sources in one cycle
  cover property (@(posedge clk) disable iff (!rst_n) (event_count >= 3'd3) && !record_q.valid);

  // Calibration: refusals, the boundary, a commit through to its copy
  cover property (@(posedge clk) disable iff (!rst_n) coef_answer && !wait_accepted_q);

  cover property (@(posedge clk) disable iff (!rst_n) coef_wait_q[0]
                  && (wait_power == CAL_MAG_LIMIT) && (wait_value_q != CAL_ONE));

  cover property (@(posedge clk) disable iff (!rst_n) coef_wait_q[0]
                  && (wait_power == CAL_MAG_LIMIT + 32'd1));

  cover property (@(posedge clk) disable iff (!rst_n) coef_write && pending_refused);

  cover property (@(posedge clk) disable iff (!rst_n) coef_answer && wait_accepted_q
                  && (wait_headroom_q == 3'b011));

  cover property (@(posedge clk) disable iff (!rst_n) ctrl_write && pending_refused
                  && !cal_commit_q);

  cover property (@(posedge clk) disable iff (!rst_n) commit_write && !access_q.wdata[0]);

  cover property (@(posedge clk) disable iff (!rst_n) engine_q.cal_loaded);

  cover property (@(posedge clk) disable iff (!rst_n) coef_answer && wait_accepted_q
                  && loaded_seen_q);

  if (WEIGHTS_ONLY) begin : g_weights_cover
    cover property (@(posedge clk) disable iff (!rst_n) source_valid[SRC_REGS]
                    && source_valid[SRC_SEQ] && (seq_q.err.code < ERR_QUEUE_FULL)
                    && !record_q.valid);

    cover property (@(posedge clk) disable iff (!rst_n) source_valid[SRC_REGS]
                    && source_valid[SRC_SEQ] && (seq_q.err.code > ERR_QUEUE_FULL)
                    && !record_q.valid);

    cover property (@(posedge clk) disable iff (!rst_n) source_valid[SRC_WRITE_OUT]
                    && source_valid[SRC_FETCH] && !record_q.valid
                    && (lowest_event.slot != lowest_other.slot));

    cover property (@(posedge clk) disable iff (!rst_n) push_access);
  end else begin : g_inline_cover
    cover property (@(posedge clk) disable iff (!rst_n) count_clear[CNT_SATURATION]
                    && (increment[CNT_SATURATION] > 32'd1));
  end
`endif

endmodule
