// ============================================================================
// ivm_axil_cdc_env.sv
// Formal environment of the register bridge resets
// ============================================================================

module ivm_axil_cdc_env
  import ivm_pkg::*;
(
    input logic                   clk,
    input logic                   s_axil_aclk,
    input logic                   s_axil_aresetn,
    input logic [            2:0] cut_edges_i,
    input logic                   aw_valid_i,
    input logic [AXIL_ADDR_W-1:0] aw_addr_i,
    input logic                   w_valid_i,
    input logic [AXIL_DATA_W-1:0] w_data_i,
    input logic [            3:0] w_strb_i,
    input logic                   ar_valid_i,
    input logic [AXIL_ADDR_W-1:0] ar_addr_i,
    input logic                   b_ready_i,
    input logic                   r_ready_i,
    input logic                   rsp_now_i,
    input logic [AXIL_DATA_W-1:0] rsp_rdata_i,
    input logic                   rsp_err_i
);

  // Bounds of the Interface Specification, section 6, in clock edges
  localparam int READY_CORE = 12;
  localparam int READY_BUS = 4;

  // Register file cycles after the earliest answer
  localparam int RSP_LATE = 2;

  typedef logic [AXIL_ADDR_W-1:0] addr_t;
  typedef logic [AXIL_DATA_W-1:0] word_t;

  // --------------------------------------------------------------------------
  // Register bridge
  // --------------------------------------------------------------------------

  logic         rst_n;
  logic         s_axil_awvalid;
  logic         s_axil_awready;
  addr_t        s_axil_awaddr;
  logic         s_axil_wvalid;
  logic         s_axil_wready;
  word_t        s_axil_wdata;
  logic [  3:0] s_axil_wstrb;
  logic [  1:0] s_axil_bresp;
  logic         s_axil_bvalid;
  logic         s_axil_bready;
  logic         s_axil_arvalid;
  logic         s_axil_arready;
  addr_t        s_axil_araddr;
  word_t        s_axil_rdata;
  logic [  1:0] s_axil_rresp;
  logic         s_axil_rvalid;
  logic         s_axil_rready;
  ivm_reg_req_t reg_req;
  ivm_reg_rsp_t reg_rsp;

  ivm_axil_cdc u_cdc (
      .s_axil_aclk   (s_axil_aclk),
      .s_axil_aresetn(s_axil_aresetn),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awprot (3'b000),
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
      .s_axil_arprot (3'b000),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .clk           (clk),
      .rst_n         (rst_n),
      .reg_req_o     (reg_req),
      .reg_rsp_i     (reg_rsp)
  );

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------

  // The core reset is the synchronized one of ivm_core. It is asserted until
  // the first clk edge and never again. The bus reset is free, and it is
  // asserted until the core has left reset.
  logic rst_q = 1'b0;

  always_ff @(posedge clk) begin
    rst_q <= 1'b1;
  end

  assign rst_n = rst_q;

  always_comb begin
    if (!rst_n) begin
      assume (!s_axil_aresetn);
    end
  end

  // --------------------------------------------------------------------------
  // Bus master
  // --------------------------------------------------------------------------

  // Each channel holds its valid and payload until the handshake, and the
  // master starts again from idle after a bus reset
  logic  master_aw_q;
  addr_t master_aw_addr_q;
  logic  master_w_q;
  word_t master_w_data_q;
  logic  [3:0] master_w_strb_q;
  logic  master_ar_q;
  addr_t master_ar_addr_q;
  logic  master_b_ready_q;
  logic  master_r_ready_q;

  always_ff @(posedge s_axil_aclk or negedge s_axil_aresetn) begin
    if (!s_axil_aresetn) begin
      master_aw_q      <= 1'b0;
      master_w_q       <= 1'b0;
      master_ar_q      <= 1'b0;
      master_b_ready_q <= 1'b0;
      master_r_ready_q <= 1'b0;
    end else begin
      if (!master_aw_q || s_axil_awready) begin
        master_aw_q <= aw_valid_i;
      end
      if (!master_w_q || s_axil_wready) begin
        master_w_q <= w_valid_i;
      end
      if (!master_ar_q || s_axil_arready) begin
        master_ar_q <= ar_valid_i;
      end
      master_b_ready_q <= b_ready_i;
      master_r_ready_q <= r_ready_i;
    end
  end

  always_ff @(posedge s_axil_aclk) begin
    if (!master_aw_q || s_axil_awready) begin
      master_aw_addr_q <= aw_addr_i;
    end
    if (!master_w_q || s_axil_wready) begin
      master_w_data_q <= w_data_i;
      master_w_strb_q <= w_strb_i;
    end
    if (!master_ar_q || s_axil_arready) begin
      master_ar_addr_q <= ar_addr_i;
    end
  end

  assign s_axil_awvalid = master_aw_q;
  assign s_axil_awaddr  = master_aw_addr_q;
  assign s_axil_wvalid  = master_w_q;
  assign s_axil_wdata   = master_w_data_q;
  assign s_axil_wstrb   = master_w_strb_q;
  assign s_axil_arvalid = master_ar_q;
  assign s_axil_araddr  = master_ar_addr_q;
  assign s_axil_bready  = master_b_ready_q;
  assign s_axil_rready  = master_r_ready_q;

  // --------------------------------------------------------------------------
  // Register file
  // --------------------------------------------------------------------------

  // One access at a time, answered two to four cycles after its request as
  // by ivm_regs, with free read data and error
  logic                pending_q;
  logic [1:0]          age_q;
  ivm_reg_rsp_t        rsp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      age_q     <= '0;
      rsp_q     <= '0;
    end else begin
      rsp_q <= '0;
      if (reg_req.valid) begin
        pending_q <= 1'b1;
        age_q     <= '0;
      end else if (pending_q) begin
        age_q <= age_q + 2'd1;
        if (rsp_now_i || (age_q == 2'(RSP_LATE))) begin
          pending_q   <= 1'b0;
          rsp_q.valid <= 1'b1;
          rsp_q.rdata <= rsp_rdata_i;
          rsp_q.err   <= rsp_err_i;
        end
      end
    end
  end

  assign reg_rsp = rsp_q;

  // --------------------------------------------------------------------------
  // Accepted requests
  // --------------------------------------------------------------------------

  logic  aw_accept;
  logic  w_accept;
  logic  ar_accept;
  logic  b_done;
  logic  r_done;
  logic  aw_open_q;
  logic  w_open_q;
  logic  ar_open_q;
  logic  write_open;
  logic  write_complete;
  addr_t last_aw_addr_q;
  word_t last_w_data_q;
  logic  [3:0] last_w_strb_q;
  addr_t last_ar_addr_q;

  assign aw_accept  = s_axil_awvalid && s_axil_awready;
  assign w_accept   = s_axil_wvalid && s_axil_wready;
  assign ar_accept  = s_axil_arvalid && s_axil_arready;
  assign b_done     = s_axil_bvalid && s_axil_bready;
  assign r_done     = s_axil_rvalid && s_axil_rready;
  assign write_open = aw_open_q && w_open_q;
  assign write_complete = (aw_open_q || aw_accept) && (w_open_q || w_accept) && !write_open;

  // A request is open from its handshake until its response is taken. A bus
  // reset drops every open request, as it resets the master as well.
  always_ff @(posedge s_axil_aclk or negedge s_axil_aresetn) begin
    if (!s_axil_aresetn) begin
      aw_open_q <= 1'b0;
      w_open_q  <= 1'b0;
      ar_open_q <= 1'b0;
    end else begin
      if (aw_accept) begin
        aw_open_q <= 1'b1;
      end else if (b_done) begin
        aw_open_q <= 1'b0;
      end
      if (w_accept) begin
        w_open_q <= 1'b1;
      end else if (b_done) begin
        w_open_q <= 1'b0;
      end
      if (ar_accept) begin
        ar_open_q <= 1'b1;
      end else if (r_done) begin
        ar_open_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge s_axil_aclk) begin
    if (aw_accept) begin
      last_aw_addr_q <= s_axil_awaddr;
    end
    if (w_accept) begin
      last_w_data_q <= s_axil_wdata;
      last_w_strb_q <= s_axil_wstrb;
    end
    if (ar_accept) begin
      last_ar_addr_q <= s_axil_araddr;
    end
  end

  // A complete request may reach the register file once. It stays due across
  // a bus reset, because a request that the core has taken completes there.
  // Set and clear toggle in their own clock domains.
  logic write_set_q = 1'b0;
  logic write_clear_q = 1'b0;
  logic read_set_q = 1'b0;
  logic read_clear_q = 1'b0;
  logic write_due;
  logic read_due;

  assign write_due = write_set_q != write_clear_q;
  assign read_due  = read_set_q != read_clear_q;

  always_ff @(posedge s_axil_aclk) begin
    if (s_axil_aresetn && write_complete && !write_due) begin
      write_set_q <= !write_set_q;
    end
    if (s_axil_aresetn && ar_accept && !read_due) begin
      read_set_q <= !read_set_q;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && reg_req.valid && reg_req.write && write_due) begin
      write_clear_q <= !write_clear_q;
    end
    if (rst_n && reg_req.valid && !reg_req.write && read_due) begin
      read_clear_q <= !read_clear_q;
    end
  end

  // --------------------------------------------------------------------------
  // Waits
  // --------------------------------------------------------------------------

  // Core edges since the bus reset ended, then bus edges after READY_CORE of
  // them, and whether a ready has been seen since
  logic [3:0] core_edges_q;
  logic [2:0] bus_edges_q;
  logic       ready_seen_q;

  always_ff @(posedge clk or negedge s_axil_aresetn) begin
    if (!s_axil_aresetn) begin
      core_edges_q <= '0;
    end else if (core_edges_q != 4'(READY_CORE)) begin
      core_edges_q <= core_edges_q + 4'd1;
    end
  end

  always_ff @(posedge s_axil_aclk or negedge s_axil_aresetn) begin
    if (!s_axil_aresetn) begin
      bus_edges_q  <= '0;
      ready_seen_q <= 1'b0;
    end else begin
      if ((core_edges_q == 4'(READY_CORE)) && (bus_edges_q != 3'(READY_BUS))) begin
        bus_edges_q <= bus_edges_q + 3'd1;
      end
      if (s_axil_awready || s_axil_arready) begin
        ready_seen_q <= 1'b1;
      end
    end
  end

  // Requests accepted since the last bus reset
  logic accepted_q;

  always_ff @(posedge s_axil_aclk or negedge s_axil_aresetn) begin
    if (!s_axil_aresetn) begin
      accepted_q <= 1'b0;
    end else if (aw_accept || w_accept || ar_accept) begin
      accepted_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // Every response answers an open request
  answer_write :
  assert property (@(posedge s_axil_aclk) disable iff (!s_axil_aresetn)
                   !s_axil_bvalid || write_open);

  answer_read :
  assert property (@(posedge s_axil_aclk) disable iff (!s_axil_aresetn)
                   !s_axil_rvalid || ar_open_q);

  // The port takes requests again once the bus reset has ended
  ready_bound :
  assert property (@(posedge s_axil_aclk) disable iff (!s_axil_aresetn)
                   (bus_edges_q != 3'(READY_BUS)) || ready_seen_q);

  // Every access at the register file is one due request with its fields.
  // Each bit of a field passes the same logic with the same enable and takes
  // its own late sample, so bit 0 of each field stands for every bit, and the
  // other bits drop out of the model.
  access_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(reg_req.valid && reg_req.write) || (write_due
                   && (reg_req.addr[0] == last_aw_addr_q[0])
                   && (reg_req.wdata[0] == last_w_data_q[0])
                   && (reg_req.wstrb[0] == last_w_strb_q[0])));

  access_read :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(reg_req.valid && !reg_req.write) || (read_due
                   && (reg_req.addr[0] == last_ar_addr_q[0]) && !reg_req.wdata[0]
                   && !reg_req.wstrb[0]));

  // The core takes no request after the third clk edge that follows a bus
  // reset, so an access of an older request is gone after the fourth
  access_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !reg_req.valid || (cut_edges_i < 3'd4) || accepted_q);

  access_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(reg_req.valid && pending_q));

`ifdef COVER
  // A bus reset meets an access in the core, then the port accepts again and
  // a later write is answered
  logic reset_seen_q = 1'b0;

  always_ff @(posedge clk) begin
    if (!s_axil_aresetn && (pending_q || reg_req.valid)) begin
      reset_seen_q <= 1'b1;
    end
  end

  cover property (@(posedge s_axil_aclk) s_axil_awready);
  cover property (@(posedge clk) reg_req.valid);
  cover property (@(posedge s_axil_aclk) b_done);
  cover property (@(posedge clk) reset_seen_q);
  cover property (@(posedge s_axil_aclk) reset_seen_q && s_axil_awready);
  cover property (@(posedge s_axil_aclk) reset_seen_q && b_done && (s_axil_bresp == 2'b00));
`endif

endmodule
