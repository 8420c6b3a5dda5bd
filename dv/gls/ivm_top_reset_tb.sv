// ============================================================================
// ivm_top_reset_tb.sv
// Inline gate netlist leaving reset from unknown state
// ============================================================================

`timescale 1ps / 1ps

module ivm_top_reset_tb;

  // Antenna ports of the layout preset (16 antennas, 8 per port)
  localparam int NUM_PORT = 2;

  localparam int CLK_HIGH_PS = 1356;
  localparam int CLK_LOW_PS = 1357;
  localparam int BUS_HALF_PS = 5000;
  localparam int RESET_CYCLES = 32;
  localparam int CHECK_CYCLES = 1000;
  localparam int LOW_COUNT = 4 + NUM_PORT;
  localparam int CONTROL_COUNT = 14 + 3 * NUM_PORT;

  logic                      clk;
  logic                      rst_n;
  logic                      s_axil_aclk;
  logic                      s_axil_aresetn;

  // --------------------------------------------------------------------------
  // Ports
  // --------------------------------------------------------------------------

  logic [              11:0] s_axil_awaddr;
  logic [               2:0] s_axil_awprot;
  logic                      s_axil_awvalid;
  wire                       s_axil_awready;
  logic [              31:0] s_axil_wdata;
  logic [               3:0] s_axil_wstrb;
  logic                      s_axil_wvalid;
  wire                       s_axil_wready;
  wire  [               1:0] s_axil_bresp;
  wire                       s_axil_bvalid;
  logic                      s_axil_bready;
  logic [              11:0] s_axil_araddr;
  logic [               2:0] s_axil_arprot;
  logic                      s_axil_arvalid;
  wire                       s_axil_arready;
  wire  [              31:0] s_axil_rdata;
  wire  [               1:0] s_axil_rresp;
  wire                       s_axil_rvalid;
  logic                      s_axil_rready;
  wire                       irq;

  logic                      s_chan_tvalid;
  wire                       s_chan_tready;
  logic [             511:0] s_chan_tdata;
  logic [              31:0] s_chan_tuser;
  logic                      s_chan_tlast;

  logic                      s_layer_tvalid;
  wire                       s_layer_tready;
  logic [             511:0] s_layer_tdata;
  logic [              15:0] s_layer_tuser;
  logic                      s_layer_tlast;

  wire                       m_layer_tvalid;
  logic                      m_layer_tready;
  wire  [             511:0] m_layer_tdata;
  wire  [             143:0] m_layer_tuser;
  wire                       m_layer_tlast;

  logic [      NUM_PORT-1:0] s_ant_tvalid;
  wire  [      NUM_PORT-1:0] s_ant_tready;
  logic [NUM_PORT*256-1 : 0] s_ant_tdata;
  logic [ NUM_PORT*16-1 : 0] s_ant_tuser;
  logic [      NUM_PORT-1:0] s_ant_tlast;

  wire  [      NUM_PORT-1:0] m_ant_tvalid;
  logic [      NUM_PORT-1:0] m_ant_tready;
  wire  [NUM_PORT*256-1 : 0] m_ant_tdata;
  wire  [ NUM_PORT*16-1 : 0] m_ant_tuser;
  wire  [      NUM_PORT-1:0] m_ant_tlast;

  ivm_top u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_aclk   (s_axil_aclk),
      .s_axil_aresetn(s_axil_aresetn),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arprot (s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq),
      .s_chan_tvalid (s_chan_tvalid),
      .s_chan_tready (s_chan_tready),
      .s_chan_tdata  (s_chan_tdata),
      .s_chan_tuser  (s_chan_tuser),
      .s_chan_tlast  (s_chan_tlast),
      .s_layer_tvalid(s_layer_tvalid),
      .s_layer_tready(s_layer_tready),
      .s_layer_tdata (s_layer_tdata),
      .s_layer_tuser (s_layer_tuser),
      .s_layer_tlast (s_layer_tlast),
      .m_layer_tvalid(m_layer_tvalid),
      .m_layer_tready(m_layer_tready),
      .m_layer_tdata (m_layer_tdata),
      .m_layer_tuser (m_layer_tuser),
      .m_layer_tlast (m_layer_tlast),
      .s_ant_tvalid  (s_ant_tvalid),
      .s_ant_tready  (s_ant_tready),
      .s_ant_tdata   (s_ant_tdata),
      .s_ant_tuser   (s_ant_tuser),
      .s_ant_tlast   (s_ant_tlast),
      .m_ant_tvalid  (m_ant_tvalid),
      .m_ant_tready  (m_ant_tready),
      .m_ant_tdata   (m_ant_tdata),
      .m_ant_tuser   (m_ant_tuser),
      .m_ant_tlast   (m_ant_tlast)
  );

  // --------------------------------------------------------------------------
  // Clocks and idle inputs
  // --------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever begin
      #CLK_LOW_PS clk = 1'b1;
      #CLK_HIGH_PS clk = 1'b0;
    end
  end

  initial begin
    s_axil_aclk = 1'b0;
    forever #BUS_HALF_PS s_axil_aclk = ~s_axil_aclk;
  end

  initial begin
    s_axil_awaddr  = '0;
    s_axil_awprot  = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata   = '0;
    s_axil_wstrb   = '0;
    s_axil_wvalid  = 1'b0;
    s_axil_bready  = 1'b1;
    s_axil_araddr  = '0;
    s_axil_arprot  = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready  = 1'b1;
    s_chan_tvalid  = 1'b0;
    s_chan_tdata   = '0;
    s_chan_tuser   = '0;
    s_chan_tlast   = 1'b0;
    s_layer_tvalid = 1'b0;
    s_layer_tdata  = '0;
    s_layer_tuser  = '0;
    s_layer_tlast  = 1'b0;
    m_layer_tready = 1'b1;
    s_ant_tvalid   = '0;
    s_ant_tdata    = '0;
    s_ant_tuser    = '0;
    s_ant_tlast    = '0;
    m_ant_tready   = '1;
  end

  // --------------------------------------------------------------------------
  // Control outputs
  // --------------------------------------------------------------------------

  // The low LOW_COUNT bits stay low after reset with no request and no beat
  wire [CONTROL_COUNT-1:0] control = {
    s_axil_awready,
    s_axil_wready,
    s_axil_arready,
    s_chan_tready,
    s_layer_tready,
    s_ant_tready,
    s_axil_bresp,
    s_axil_rresp,
    m_layer_tlast,
    m_ant_tlast,
    s_axil_bvalid,
    s_axil_rvalid,
    irq,
    m_layer_tvalid,
    m_ant_tvalid
  };

  string control_name[CONTROL_COUNT];

  initial begin
    for (int port = 0; port < NUM_PORT; port++) begin
      control_name[port]              = $sformatf("m_ant_tvalid[%0d]", port);
      control_name[LOW_COUNT+port]    = $sformatf("m_ant_tlast[%0d]", port);
      control_name[2*NUM_PORT+9+port] = $sformatf("s_ant_tready[%0d]", port);
    end
    control_name[NUM_PORT]      = "m_layer_tvalid";
    control_name[NUM_PORT+1]    = "irq";
    control_name[NUM_PORT+2]    = "s_axil_rvalid";
    control_name[NUM_PORT+3]    = "s_axil_bvalid";
    control_name[2*NUM_PORT+4]  = "m_layer_tlast";
    control_name[2*NUM_PORT+5]  = "s_axil_rresp[0]";
    control_name[2*NUM_PORT+6]  = "s_axil_rresp[1]";
    control_name[2*NUM_PORT+7]  = "s_axil_bresp[0]";
    control_name[2*NUM_PORT+8]  = "s_axil_bresp[1]";
    control_name[3*NUM_PORT+9]  = "s_layer_tready";
    control_name[3*NUM_PORT+10] = "s_chan_tready";
    control_name[3*NUM_PORT+11] = "s_axil_arready";
    control_name[3*NUM_PORT+12] = "s_axil_wready";
    control_name[3*NUM_PORT+13] = "s_axil_awready";
  end

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  bit checking;
  int unknown_count[CONTROL_COUNT];
  int first_unknown[CONTROL_COUNT];
  int high_count   [CONTROL_COUNT];
  int cycle;
  int failures;

  // Sampled on the falling edge, half a period after every register update
  always @(negedge clk) begin
    if (checking) begin
      for (int index = 0; index < CONTROL_COUNT; index++) begin
        if (control[index] !== 1'b0 && control[index] !== 1'b1) begin
          if (unknown_count[index] == 0) first_unknown[index] = cycle;
          unknown_count[index]++;
        end else if (index < LOW_COUNT && control[index]) begin
          high_count[index]++;
        end
      end
      cycle++;
    end
  end

  task automatic report_data(string name, logic parity);
    if (parity === 1'bx) $display("gls reset: data output %s carries X or Z", name);
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  initial begin
    checking       = 1'b0;
    cycle          = 0;
    failures       = 0;
    rst_n          = 1'b0;
    s_axil_aresetn = 1'b0;
    for (int index = 0; index < CONTROL_COUNT; index++) begin
      unknown_count[index] = 0;
      high_count[index]    = 0;
    end

    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge s_axil_aclk);
    s_axil_aresetn = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    $display("gls reset: resets released at %0t ps", $time);

    checking = 1'b1;
    repeat (CHECK_CYCLES) @(posedge clk);
    @(negedge clk);
    checking = 1'b0;

    for (int index = CONTROL_COUNT - 1; index >= 0; index--) begin
      if (unknown_count[index] != 0) begin
        $display(
            "gls reset: FAIL %s unknown in %0d of %0d cycles, first in cycle %0d after release",
            control_name[index], unknown_count[index], CHECK_CYCLES, first_unknown[index]);
        failures++;
      end
      if (high_count[index] != 0) begin
        $display("gls reset: FAIL %s high in %0d cycles with no request", control_name[index],
                 high_count[index]);
        failures++;
      end
    end

    report_data("s_axil_rdata", ^s_axil_rdata);
    report_data("m_layer_tdata", ^m_layer_tdata);
    report_data("m_layer_tuser", ^m_layer_tuser);
    report_data("m_ant_tdata", ^m_ant_tdata);
    report_data("m_ant_tuser", ^m_ant_tuser);

    if (failures != 0) begin
      $fatal(1, "gls reset: %0d control checks failed over %0d cycles", failures, CHECK_CYCLES);
    end
    $display("gls reset: PASS, %0d control outputs known over %0d cycles after release",
             CONTROL_COUNT, CHECK_CYCLES);
    $finish;
  end

endmodule
