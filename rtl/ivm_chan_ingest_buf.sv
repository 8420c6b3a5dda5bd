// ============================================================================
// ivm_chan_ingest_buf.sv
// Four-group channel buffer with normalizing read path
// ============================================================================

module ivm_chan_ingest_buf
  import ivm_pkg::*;
#(
    parameter ivm_cfg_t CFG          = CFG_FULL,
    parameter type      buf_rd_req_t = ivm_pkg::ivm_buf_rd_req_t,
    parameter type      buf_rd_rsp_t = ivm_pkg::ivm_buf_rd_rsp_t
) (
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic                                      wr_valid_i,
    input  logic        [             1:0]            wr_entry_i,
    input  logic        [  CHAN_ROW_W-1:0]            wr_row_i,
    input  logic        [             1:0]            wr_beat_i,
    input  logic signed [   ROW_EXP_W-1:0]            wr_row_exp_i,
    input  logic        [ CHAN_DATA_W-1:0]            wr_data_i,
    input  logic                                      fin_valid_i,
    input  logic        [             1:0]            fin_entry_i,
    input  logic signed [       EXP_W-1:0]            fin_exp_i,
    input  logic                                      null_valid_i,
    input  logic        [             1:0]            null_entry_i,
    input  logic        [      NULL_W-1:0]            null_index_i,
    input  logic signed [NULL_SHIFT_W-1:0]            null_shift_i,
    input  logic                                      release_valid_i,
    input  logic        [             1:0]            release_entry_i,
    input  buf_rd_req_t                               buf_rd_req_i,
    output buf_rd_rsp_t                               buf_rd_rsp_o,
    output logic        [             3:0]            ready_o,
    output logic        [             3:0][EXP_W-1:0] group_exp_o
);

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------

  localparam int NUM_ENTRY = 4;
  localparam int BEATS_PER_ROW = CFG.NUM_ANT / CHAN_ANT_BEAT;
  localparam int NUM_BUF_ROW = MAX_NULL + CFG.NUM_LAYER;
  localparam int RAM_DEPTH = NUM_BUF_ROW * BEATS_PER_ROW;
  localparam int RAM_AW = $clog2(RAM_DEPTH);
  localparam int ROW_INDEX_W = $clog2(NUM_BUF_ROW);
  localparam int NUM_COMPONENT = 2 * CHAN_ANT_BEAT;
  localparam int SHIFT_W = 6;
  localparam int WIDE_W = SAMPLE_W + 1;

  typedef logic [RAM_AW-1:0] addr_t;
  typedef logic [ROW_INDEX_W-1:0] row_index_t;
  typedef logic signed [SHIFT_W-1:0] shift_t;
  typedef logic signed [EXP_W:0] diff_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  // Net shifts beyond these limits only ever meet zero rows or give zero
  localparam shift_t SHIFT_MIN = shift_t'(-16);
  localparam shift_t SHIFT_MAX = shift_t'(15);

  function automatic addr_t row_addr(logic [CHAN_ROW_W-1:0] row, logic [1:0] beat);
    return addr_t'(32'(row) * BEATS_PER_ROW + 32'(beat));
  endfunction

  // --------------------------------------------------------------------------
  // Entry side state
  // --------------------------------------------------------------------------

  logic signed [   ROW_EXP_W-1:0] row_exp_q   [NUM_ENTRY] [NUM_BUF_ROW];
  logic signed [       EXP_W-1:0] group_exp_q [NUM_ENTRY];
  logic signed [NULL_SHIFT_W-1:0] null_shift_q[NUM_ENTRY] [   MAX_NULL];
  logic        [   NUM_ENTRY-1:0] ready_q;

  always_ff @(posedge clk) begin
    if (wr_valid_i) begin
      row_exp_q[wr_entry_i][row_index_t'(wr_row_i)] <= wr_row_exp_i;
    end
    if (fin_valid_i) begin
      group_exp_q[fin_entry_i] <= fin_exp_i;
    end
    if (null_valid_i) begin
      null_shift_q[null_entry_i][null_index_i] <= null_shift_i;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else begin
      for (int entry = 0; entry < NUM_ENTRY; entry++) begin
        if (fin_valid_i && (fin_entry_i == 2'(entry))) begin
          ready_q[entry] <= 1'b1;
        end else if (release_valid_i && (release_entry_i == 2'(entry))) begin
          ready_q[entry] <= 1'b0;
        end
      end
    end
  end

  assign ready_o = ready_q;

  always_comb begin
    for (int entry = 0; entry < NUM_ENTRY; entry++) begin
      group_exp_o[entry] = group_exp_q[entry];
    end
  end

  // --------------------------------------------------------------------------
  // Group RAMs
  // --------------------------------------------------------------------------

  logic                                   rd_valid;
  addr_t                                  rd_addr;
  addr_t                                  wr_addr;
  logic  [NUM_ENTRY-1:0]                  ram_read;
  logic  [NUM_ENTRY-1:0]                  ram_write;
  logic  [NUM_ENTRY-1:0][CHAN_DATA_W-1:0] ram_rdata;

  assign rd_valid = buf_rd_req_i.valid && (32'(buf_rd_req_i.row) < NUM_BUF_ROW);
  assign rd_addr  = row_addr(buf_rd_req_i.row, buf_rd_req_i.beat);
  assign wr_addr  = row_addr(wr_row_i, wr_beat_i);

  for (genvar entry = 0; entry < NUM_ENTRY; entry++) begin : g_entry
    assign ram_read[entry]  = rd_valid && (buf_rd_req_i.buf_index == 2'(entry));
    assign ram_write[entry] = wr_valid_i && (wr_entry_i == 2'(entry));

    // Write wins should a read ever land on the entry being filled
    ivm_ram_1rw #(
        .WIDTH(CHAN_DATA_W),
        .DEPTH(RAM_DEPTH)
    ) u_ram (
        .clk  (clk),
        .cs   (ram_read[entry] || ram_write[entry]),
        .we   (ram_write[entry]),
        .addr (ram_write[entry] ? wr_addr : rd_addr),
        .wdata(wr_data_i),
        .rdata(ram_rdata[entry])
    );
  end

  // --------------------------------------------------------------------------
  // Read stage A: net shift of the row
  // --------------------------------------------------------------------------

  // Own rows align to the group exponent, neighbor rows take their own shift
  row_index_t rd_row;
  logic       rd_neighbor;
  diff_t      shift_diff;
  shift_t     shift_clamped;
  shift_t     rd_shift;

  assign rd_row = rd_valid ? row_index_t'(buf_rd_req_i.row) : '0;
  assign rd_neighbor = (32'(rd_row) < MAX_NULL);
  assign shift_diff = diff_t'(row_exp_q[buf_rd_req_i.buf_index][rd_row])
                      - diff_t'(group_exp_q[buf_rd_req_i.buf_index]);

  always_comb begin
    if (shift_diff < diff_t'(SHIFT_MIN)) begin
      shift_clamped = SHIFT_MIN;
    end else if (shift_diff > diff_t'(SHIFT_MAX)) begin
      shift_clamped = SHIFT_MAX;
    end else begin
      shift_clamped = shift_t'(shift_diff);
    end
  end

  assign rd_shift = rd_neighbor ? shift_t'(null_shift_q[buf_rd_req_i.buf_index][NULL_W'(rd_row)])
                                : shift_clamped;

  logic         a_valid_q;
  logic   [1:0] a_entry_q;
  shift_t       a_shift_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
    end else begin
      a_valid_q <= buf_rd_req_i.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (buf_rd_req_i.valid) begin
      a_entry_q <= buf_rd_req_i.buf_index;
      a_shift_q <= rd_shift;
    end
  end

  // --------------------------------------------------------------------------
  // Read stage B: rounding offset
  // --------------------------------------------------------------------------

  logic [CHAN_DATA_W-1:0] a_data;
  logic [            4:0] a_right;

  assign a_data  = ram_rdata[a_entry_q];
  assign a_right = 5'(-a_shift_q);

  logic   b_valid_q;
  shift_t b_shift_q;
  wide_t  b_value_q [NUM_COMPONENT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= a_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q) begin
      b_shift_q <= a_shift_q;
      for (int i = 0; i < NUM_COMPONENT; i++) begin
        wide_t value;
        value = wide_t'($signed(a_data[SAMPLE_W*i+:SAMPLE_W]));
        if (a_shift_q < 0) begin
          b_value_q[i] <= value + (wide_t'(1) <<< (a_right - 5'd1));
        end else begin
          b_value_q[i] <= value;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read stage C: shift and response
  // --------------------------------------------------------------------------

  logic [4:0] b_right;
  logic [3:0] b_left;

  assign b_right = 5'(-b_shift_q);
  assign b_left  = 4'(b_shift_q);

  logic                   c_valid_q;
  logic [CHAN_DATA_W-1:0] c_data_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid_q <= 1'b0;
    end else begin
      c_valid_q <= b_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_q) begin
      for (int i = 0; i < NUM_COMPONENT; i++) begin
        if (b_shift_q < 0) begin
          c_data_q[SAMPLE_W*i+:SAMPLE_W] <= SAMPLE_W'(b_value_q[i] >>> b_right);
        end else begin
          c_data_q[SAMPLE_W*i+:SAMPLE_W] <= SAMPLE_W'(b_value_q[i] <<< b_left);
        end
      end
    end
  end

  always_comb begin
    buf_rd_rsp_o       = '0;
    buf_rd_rsp_o.valid = c_valid_q;
    buf_rd_rsp_o.data  = c_data_q;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (CFG.NUM_ANT % CHAN_ANT_BEAT == 0 && BEATS_PER_ROW <= 4)
    else $error("ivm_chan_ingest_buf: NUM_ANT must be 16, 32, 48 or 64");
  end

  for (genvar entry = 0; entry < NUM_ENTRY; entry++) begin : g_assert
    assert property (@(posedge clk) disable iff (!rst_n) !(ram_read[entry] && ram_write[entry]));
  end

  assert property (@(posedge clk) disable iff (!rst_n)
                   buf_rd_req_i.valid |-> (32'(buf_rd_req_i.row) < NUM_BUF_ROW));

  assert property (@(posedge clk) disable iff (!rst_n)
                   buf_rd_req_i.valid |-> (32'(buf_rd_req_i.beat) < BEATS_PER_ROW));

  assert property (@(posedge clk) disable iff (!rst_n)
                   buf_rd_req_i.valid |-> ready_q[buf_rd_req_i.buf_index]);

  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_i |-> !ready_q[wr_entry_i]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   wr_valid_i |-> (32'(wr_row_i) < NUM_BUF_ROW));

  assert property (@(posedge clk) disable iff (!rst_n)
                   buf_rd_req_i.valid |-> ##BUF_READ_LATENCY buf_rd_rsp_o.valid);

  // Neighbor shifts are written only while their entry is being filled, and a
  // neighbor row is read only after its shift was written
  logic [NUM_ENTRY-1:0][MAX_NULL-1:0] null_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      null_written_q <= '0;
    end else begin
      if (null_valid_i) begin
        null_written_q[null_entry_i][null_index_i] <= 1'b1;
      end
      if (release_valid_i) begin
        null_written_q[release_entry_i] <= '0;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n) null_valid_i |-> !ready_q[null_entry_i]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   buf_rd_req_i.valid && rd_neighbor |->
                   null_written_q[buf_rd_req_i.buf_index][NULL_W'(rd_row)]);

  assert property (@(posedge clk) disable iff (!rst_n)
                   buf_rd_req_i.valid && rd_neighbor |-> (rd_shift >= shift_t'(-1))
                   && (rd_shift <= shift_t'(SAMPLE_W - 3)));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
