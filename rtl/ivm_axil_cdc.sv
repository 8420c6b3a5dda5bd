// ============================================================================
// ivm_axil_cdc.sv
// AXI4-Lite register bridge from s_axil_aclk to clk
// ============================================================================

module ivm_axil_cdc
  import ivm_pkg::*;
#(
    // Kept for the common parameter list
    /* verilator lint_off UNUSEDPARAM */
    parameter ivm_cfg_t CFG       = CFG_FULL,
    /* verilator lint_on UNUSEDPARAM */
    parameter type      reg_req_t = ivm_pkg::ivm_reg_req_t,
    parameter type      reg_rsp_t = ivm_pkg::ivm_reg_rsp_t
) (
    input  logic                   s_axil_aclk,
    input  logic                   s_axil_aresetn,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    // Protection bits are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [            3:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [            2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    input  logic     clk,
    input  logic     rst_n,
    output reg_req_t reg_req_o,
    input  reg_rsp_t reg_rsp_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // The request toggle has one stage more than the link synchronizer. A
  // toggle that a bus reset clears, or sets for less than a cycle, then
  // reaches start only after the link has fallen there.
  localparam int SYNC_STAGES = 2;
  localparam int REQUEST_STAGES = SYNC_STAGES + 1;
  localparam int SETTLE = SYNC_STAGES + 2;
  localparam int SETTLE_W = $clog2(SETTLE + 1);

  // --------------------------------------------------------------------------
  // Resets
  // --------------------------------------------------------------------------

  // The link reset is asserted by either reset and released in each clock
  // domain on its own. In the core half it clears only the ready flag and its
  // settle count, which reach the rest of that half through a synchronizer.
  logic bus_rst_n;
  logic link_rst_n_async;
  logic link_bus_rst_n;
  logic link_core_rst_n;

  assign link_rst_n_async = s_axil_aresetn & rst_n;

  ivm_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_bus_reset_sync (
      .clk      (s_axil_aclk),
      .rst_n_in (s_axil_aresetn),
      .rst_n_out(bus_rst_n)
  );

  ivm_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_link_bus_reset_sync (
      .clk      (s_axil_aclk),
      .rst_n_in (link_rst_n_async),
      .rst_n_out(link_bus_rst_n)
  );

  ivm_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_link_core_reset_sync (
      .clk      (clk),
      .rst_n_in (link_rst_n_async),
      .rst_n_out(link_core_rst_n)
  );

  // --------------------------------------------------------------------------
  // Crossing signals
  // --------------------------------------------------------------------------

  // Request fields are held by the bus half from the toggle until the answer.
  // Response fields are held by the core half from the ack until the next one.
  logic                   request_toggle_q;
  logic                   request_write_q;
  logic [AXIL_ADDR_W-1:0] request_addr_q;
  logic [AXIL_DATA_W-1:0] request_wdata_q;
  logic [            3:0] request_wstrb_q;

  logic                   ack_q;
  logic                   core_ready_q;
  logic [AXIL_DATA_W-1:0] response_rdata_q;
  logic                   response_err_q;

  logic                   request_toggle_core;
  logic                   ack_bus;
  logic                   core_ready_bus;
  logic                   link_ready;

  ivm_sync #(
      .WIDTH (1),
      .STAGES(REQUEST_STAGES)
  ) u_request_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (request_toggle_q),
      .q    (request_toggle_core)
  );

  ivm_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_ack_sync (
      .clk  (s_axil_aclk),
      .rst_n(bus_rst_n),
      .d    (ack_q),
      .q    (ack_bus)
  );

  // Cleared at once by either reset, so a ready flag from before a reset is
  // never seen after it
  ivm_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_ready_sync (
      .clk  (s_axil_aclk),
      .rst_n(link_bus_rst_n),
      .d    (core_ready_q),
      .q    (core_ready_bus)
  );

  // The core half sees the link reset only here, synchronously to clk, so no
  // register that samples start meets an asynchronous change
  ivm_sync #(
      .WIDTH (1),
      .STAGES(SYNC_STAGES)
  ) u_link_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (core_ready_q),
      .q    (link_ready)
  );

  // --------------------------------------------------------------------------
  // Bus half: address and data capture
  // --------------------------------------------------------------------------

  logic                   link_up;
  logic                   aw_valid_q;
  logic [AXIL_ADDR_W-1:0] aw_addr_q;
  logic                   w_valid_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic [            3:0] w_strb_q;
  logic                   ar_valid_q;
  logic [AXIL_ADDR_W-1:0] ar_addr_q;

  logic                   aw_accept;
  logic                   w_accept;
  logic                   ar_accept;
  logic                   b_done;
  logic                   r_done;

  // Registered, so the ready outputs never change between clock edges when
  // the core reset arrives. A request taken in that cycle is answered SLVERR.
  always_ff @(posedge s_axil_aclk or negedge bus_rst_n) begin
    if (!bus_rst_n) begin
      link_up <= 1'b0;
    end else begin
      link_up <= core_ready_bus;
    end
  end

  assign s_axil_awready = link_up && !aw_valid_q;
  assign s_axil_wready  = link_up && !w_valid_q;
  assign s_axil_arready = link_up && !ar_valid_q;

  assign aw_accept      = s_axil_awvalid && s_axil_awready;
  assign w_accept       = s_axil_wvalid && s_axil_wready;
  assign ar_accept      = s_axil_arvalid && s_axil_arready;
  assign b_done         = s_axil_bvalid && s_axil_bready;
  assign r_done         = s_axil_rvalid && s_axil_rready;

  // A slot stays taken from its handshake until the response is accepted, so
  // one write and one read can be outstanding
  always_ff @(posedge s_axil_aclk or negedge bus_rst_n) begin
    if (!bus_rst_n) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
      ar_valid_q <= 1'b0;
    end else begin
      if (aw_accept) begin
        aw_valid_q <= 1'b1;
      end else if (b_done) begin
        aw_valid_q <= 1'b0;
      end

      if (w_accept) begin
        w_valid_q <= 1'b1;
      end else if (b_done) begin
        w_valid_q <= 1'b0;
      end

      if (ar_accept) begin
        ar_valid_q <= 1'b1;
      end else if (r_done) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge s_axil_aclk) begin
    if (aw_accept) begin
      aw_addr_q <= s_axil_awaddr;
    end
    if (w_accept) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
    if (ar_accept) begin
      ar_addr_q <= s_axil_araddr;
    end
  end

  // --------------------------------------------------------------------------
  // Bus half: issue, completion and core reset
  // --------------------------------------------------------------------------

  logic                   in_flight_q;
  logic                   in_flight_write_q;
  logic                   write_issued_q;
  logic                   read_issued_q;
  logic                   write_failed_q;
  logic                   last_write_q;
  logic                   bvalid_q;
  logic [            1:0] bresp_q;
  logic                   rvalid_q;
  logic [            1:0] rresp_q;
  logic [AXIL_DATA_W-1:0] rdata_q;

  logic                   write_pending;
  logic                   read_pending;
  logic                   channel_idle;
  logic                   issue_write;
  logic                   issue_read;
  logic                   complete;

  // The channel is idle once the core has answered the last toggle
  assign write_pending = aw_valid_q && w_valid_q && !write_issued_q && !bvalid_q;
  assign read_pending = ar_valid_q && !read_issued_q && !rvalid_q;
  assign channel_idle = link_up && !in_flight_q && (ack_bus == request_toggle_q);
  assign issue_write   = channel_idle && write_pending && !write_failed_q &&
                         (!read_pending || !last_write_q);
  assign issue_read = channel_idle && read_pending && !issue_write;
  assign complete = link_up && in_flight_q && (ack_bus == request_toggle_q);

  always_ff @(posedge s_axil_aclk or negedge bus_rst_n) begin
    if (!bus_rst_n) begin
      request_toggle_q  <= 1'b0;
      in_flight_q       <= 1'b0;
      in_flight_write_q <= 1'b0;
      write_issued_q    <= 1'b0;
      read_issued_q     <= 1'b0;
      write_failed_q    <= 1'b0;
      last_write_q      <= 1'b0;
      bvalid_q          <= 1'b0;
      bresp_q           <= RESP_OKAY;
      rvalid_q          <= 1'b0;
      rresp_q           <= RESP_OKAY;
    end else begin

      // Responses leave on their handshake
      if (b_done) begin
        bvalid_q       <= 1'b0;
        write_issued_q <= 1'b0;
        write_failed_q <= 1'b0;
      end
      if (r_done) begin
        rvalid_q      <= 1'b0;
        read_issued_q <= 1'b0;
      end

      if (!link_up) begin

        // Core in reset: answer everything accepted and unanswered. A write
        // with only one half accepted is answered once the other half arrives.
        in_flight_q <= 1'b0;
        if (aw_valid_q && w_valid_q && !bvalid_q) begin
          bvalid_q       <= 1'b1;
          bresp_q        <= RESP_SLVERR;
          write_issued_q <= 1'b1;
        end else if (aw_valid_q != w_valid_q) begin
          write_failed_q <= 1'b1;
        end
        if (ar_valid_q && !rvalid_q) begin
          rvalid_q      <= 1'b1;
          rresp_q       <= RESP_SLVERR;
          read_issued_q <= 1'b1;
        end

      end else begin

        // Write whose other half arrived after a core reset
        if (write_failed_q && aw_valid_q && w_valid_q && !bvalid_q && !write_issued_q) begin
          bvalid_q       <= 1'b1;
          bresp_q        <= RESP_SLVERR;
          write_issued_q <= 1'b1;
        end

        if (issue_write || issue_read) begin
          request_toggle_q  <= !request_toggle_q;
          in_flight_q       <= 1'b1;
          in_flight_write_q <= issue_write;
          last_write_q      <= issue_write;
          if (issue_write) begin
            write_issued_q <= 1'b1;
          end else begin
            read_issued_q <= 1'b1;
          end
        end

        if (complete) begin
          in_flight_q <= 1'b0;
          if (in_flight_write_q) begin
            bvalid_q <= 1'b1;
            bresp_q  <= response_err_q ? RESP_SLVERR : RESP_OKAY;
          end else begin
            rvalid_q <= 1'b1;
            rresp_q  <= response_err_q ? RESP_SLVERR : RESP_OKAY;
          end
        end

      end
    end
  end

  // Read data is zero on an error, including a core reset
  always_ff @(posedge s_axil_aclk) begin
    if (!link_up && ar_valid_q && !rvalid_q) begin
      rdata_q <= '0;
    end else if (link_up && complete && !in_flight_write_q) begin
      rdata_q <= response_err_q ? '0 : response_rdata_q;
    end
  end

  // Request fields change only while the channel is idle
  always_ff @(posedge s_axil_aclk) begin
    if (issue_write) begin
      request_write_q <= 1'b1;
      request_addr_q  <= aw_addr_q;
      request_wdata_q <= w_data_q;
      request_wstrb_q <= w_strb_q;
    end else if (issue_read) begin
      request_write_q <= 1'b0;
      request_addr_q  <= ar_addr_q;
      request_wdata_q <= '0;
      request_wstrb_q <= '0;
    end
  end

  assign s_axil_bvalid = bvalid_q;
  assign s_axil_bresp  = bresp_q;
  assign s_axil_rvalid = rvalid_q;
  assign s_axil_rresp  = rresp_q;
  assign s_axil_rdata  = rdata_q;

  // --------------------------------------------------------------------------
  // Core half: link start-up
  // --------------------------------------------------------------------------

  // After either reset the core half counts SETTLE cycles from the one in
  // which start sees the link down, and raises its ready flag once no access
  // is open. Until start sees the flag, the ack follows the request toggle,
  // so that whatever toggle the bus half left behind counts as answered.
  logic [SETTLE_W-1:0] settle_count_q;
  logic                busy_q;

  always_ff @(posedge clk or negedge link_core_rst_n) begin
    if (!link_core_rst_n) begin
      settle_count_q <= '0;
      core_ready_q   <= 1'b0;
    end else if (!core_ready_q) begin
      if (link_ready) begin
        settle_count_q <= '0;
      end else if (settle_count_q != SETTLE_W'(SETTLE)) begin
        settle_count_q <= settle_count_q + 1'b1;
      end else if (!busy_q) begin
        core_ready_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Core half: request and response
  // --------------------------------------------------------------------------

  logic                   start;
  logic                   pending_tag_q;
  logic                   core_valid_q;
  logic                   core_write_q;
  logic [AXIL_ADDR_W-1:0] core_addr_q;
  logic [AXIL_DATA_W-1:0] core_wdata_q;
  logic [            3:0] core_wstrb_q;

  assign start = link_ready && !busy_q && (request_toggle_core != ack_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q        <= 1'b0;
      ack_q         <= 1'b0;
      pending_tag_q <= 1'b0;
      core_valid_q  <= 1'b0;
    end else begin
      core_valid_q <= start;

      if (start) begin
        busy_q        <= 1'b1;
        pending_tag_q <= request_toggle_core;
      end else if (busy_q && reg_rsp_i.valid) begin
        busy_q <= 1'b0;
        ack_q  <= pending_tag_q;
      end else if (!link_ready && !busy_q) begin
        ack_q <= request_toggle_core;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      core_write_q <= request_write_q;
      core_addr_q  <= request_addr_q;
      core_wdata_q <= request_wdata_q;
      core_wstrb_q <= request_wstrb_q;
    end
    if (busy_q && reg_rsp_i.valid) begin
      response_rdata_q <= reg_rsp_i.rdata;
      response_err_q   <= reg_rsp_i.err;
    end
  end

  always_comb begin
    reg_req_o       = '0;
    reg_req_o.valid = core_valid_q;
    reg_req_o.write = core_write_q;
    reg_req_o.addr  = core_addr_q;
    reg_req_o.wdata = core_wdata_q;
    reg_req_o.wstrb = core_wstrb_q;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */

  // Bus side holds a response until it is taken
  assert property (@(posedge s_axil_aclk) disable iff (!bus_rst_n)
                   s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ));

  assert property (@(posedge s_axil_aclk) disable iff (!bus_rst_n)
                   s_axil_rvalid && !s_axil_rready |=>
                   s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ));

  // Nothing is accepted while the core is in reset or not yet linked
  assert property (@(posedge s_axil_aclk) disable iff (!bus_rst_n)
                   !link_up |-> !s_axil_awready && !s_axil_wready && !s_axil_arready);

  // A response needs both halves of its write, or its read
  assert property (@(posedge s_axil_aclk) disable iff (!bus_rst_n)
                   s_axil_bvalid |-> aw_valid_q && w_valid_q);

  assert property (@(posedge s_axil_aclk) disable iff (!bus_rst_n) s_axil_rvalid |-> ar_valid_q);

  // Request fields stay put while the toggle crosses
  assert property (@(posedge s_axil_aclk) disable iff (!bus_rst_n)
                   in_flight_q && !complete |=> $stable(
      request_toggle_q
  ) && $stable(
      request_addr_q
  ) && $stable(
      request_wdata_q
  ) && $stable(
      request_write_q
  ) && $stable(
      request_wstrb_q
  ));

  // One request at a time on the core side, one response each
  assert property (@(posedge clk) disable iff (!rst_n) reg_req_o.valid |=> !reg_req_o.valid);

  assert property (@(posedge clk) disable iff (!rst_n)
                   reg_req_o.valid |-> busy_q && !reg_rsp_i.valid);

  assert property (@(posedge clk) disable iff (!rst_n) reg_rsp_i.valid |-> busy_q);

  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> !start);

  // The ready flag rises only after start has seen the link down, with no
  // access open
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      core_ready_q
  ) |-> !link_ready && !busy_q);

  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
