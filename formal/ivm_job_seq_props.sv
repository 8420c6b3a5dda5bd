// ============================================================================
// ivm_job_seq_props.sv
// Bounded proof harness for the job sequencer
// ============================================================================

module ivm_job_seq_props
  import ivm_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input ivm_ctrl_t          ctrl_i,
    input ivm_desc_push_t     desc_push_i,
    input ivm_task_rsp_t      task_rsp_i,
    input ivm_group_done_t    group_done_i,
    input ivm_sym_req_t       sym_req_i,
    input ivm_sym_end_t       sym_end_i
);

  localparam int NUM_DIR       = 2;
  localparam int OUTSTANDING_W = 3;

  ivm_desc_push_rsp_t      desc_push_rsp;
  ivm_task_req_t           task_req;
  ivm_abandon_t            abandon;
  ivm_bank_ctrl_t    [1:0] bank_ctrl;
  ivm_sym_rsp_t            sym_rsp;
  ivm_seq_status_t         status;

  ivm_job_seq #(
      .CFG(CFG_LAYOUT)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl_i         (ctrl_i),
      .desc_push_i    (desc_push_i),
      .desc_push_rsp_o(desc_push_rsp),
      .desc_take_o    (),
      .task_req_o     (task_req),
      .task_rsp_i     (task_rsp_i),
      .abandon_o      (abandon),
      .bank_ctrl_o    (bank_ctrl),
      .group_done_i   (group_done_i),
      .sym_req_i      (sym_req_i),
      .sym_rsp_o      (sym_rsp),
      .sym_end_i      (sym_end_i),
      .bank_release_i ('0),
      .status_o       (status)
  );

  // --------------------------------------------------------------------------
  // History
  // --------------------------------------------------------------------------

  logic                                            first_q = 1'b1;
  ivm_sym_req_t                                    req_q;
  logic                                            req_wait_q;
  logic           [1:0]                            rsp_pending_q;
  logic           [NUM_DIR-1:0][OUTSTANDING_W-1:0] outstanding_q;
  logic           [NUM_DIR-1:0]                    bank_valid_q;
  logic           [NUM_DIR-1:0]                    bank_q;
  logic           [NUM_DIR-1:0][SLOT_W-1:0]        slot_q;
  ivm_bank_ctrl_t [1:0]                            bank_ctrl_q;

  logic [NUM_DIR-1:0]              bank_valid;
  logic [NUM_DIR-1:0]              bank;
  logic [NUM_DIR-1:0][SLOT_W-1:0]  slot;
  logic                            req_taken;

  assign bank_valid = {status.ul_bank_valid, status.dl_bank_valid};
  assign bank       = {status.ul_bank, status.dl_bank};
  assign slot       = {status.ul_slot, status.dl_slot};
  assign req_taken  = sym_req_i.valid && sym_rsp.ready;

  always_ff @(posedge clk) begin
    first_q      <= 1'b0;
    req_q        <= sym_req_i;
    req_wait_q   <= sym_req_i.valid && !sym_rsp.ready;
    bank_valid_q <= bank_valid;
    bank_q       <= bank;
    slot_q       <= slot;
    bank_ctrl_q  <= bank_ctrl;
    if (!rst_n) begin
      rsp_pending_q <= '0;
      outstanding_q <= '0;
    end else begin
      rsp_pending_q <= rsp_pending_q + 2'(req_taken) - 2'(sym_rsp.valid);
      for (int d = 0; d < NUM_DIR; d++) begin
        outstanding_q[d] <= outstanding_q[d]
            + OUTSTANDING_W'(req_taken && (sym_req_i.dir == ivm_dir_e'(d)))
            - OUTSTANDING_W'(sym_end_i.valid && (sym_end_i.dir == ivm_dir_e'(d)));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Environment
  // --------------------------------------------------------------------------

  // Start in reset, then run with occasional resets
  assume property (@(posedge clk) !first_q || !rst_n);

  // The register file pushes only into a queue that is not full
  assume property (@(posedge clk) !desc_push_i.valid || desc_push_rsp.ready);

  // Short group ranges keep whole slots inside the bound
  assume property (@(posedge clk) desc_push_i.desc.last_group < 7'd3);

  // A symbol request holds until it is taken
  assume property (@(posedge clk) !(rst_n && req_wait_q) || (sym_req_i == req_q));

  // A symbol ends only after it has started, and at most four are open
  assume property (@(posedge clk) !sym_end_i.valid || (outstanding_q[sym_end_i.dir] != '0));

  assume property (@(posedge clk) outstanding_q[0] <= 3'd4);

  assume property (@(posedge clk) outstanding_q[1] <= 3'd4);

  // The weight store reports only groups written into the writing bank of their slot
  assume property (@(posedge clk) !group_done_i.valid
                   || ((bank_ctrl[group_done_i.bank].state == BANK_WRITING)
                   && (bank_ctrl[group_done_i.bank].slot == group_done_i.slot)));

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // Never two banks complete, or in use at all, for one slot
  assert property (@(posedge clk) !rst_n
                   || !((bank_ctrl[0].state != BANK_FREE)
                   && (bank_ctrl[1].state != BANK_FREE)
                   && (bank_ctrl[0].slot == bank_ctrl[1].slot)));

  // A stream is served only from a complete bank
  assert property (@(posedge clk) !rst_n || !bank_valid[0]
                   || (bank_ctrl[bank[0]].state == BANK_COMPLETE));

  assert property (@(posedge clk) !rst_n || !bank_valid[1]
                   || (bank_ctrl[bank[1]].state == BANK_COMPLETE));

  // A response that names a bank names a complete one
  assert property (@(posedge clk) !rst_n || !(sym_rsp.valid && sym_rsp.bank_valid)
                   || (bank_ctrl[sym_rsp.bank].state == BANK_COMPLETE));

  // No slot mixes banks
  assert property (@(posedge clk) !rst_n || first_q || !(bank_valid_q[0] && bank_valid[0]
                   && (slot[0] == slot_q[0]) && (bank[0] != bank_q[0])));

  assert property (@(posedge clk) !rst_n || first_q || !(bank_valid_q[1] && bank_valid[1]
                   && (slot[1] == slot_q[1]) && (bank[1] != bank_q[1])));

  // One response per request, in order
  assert property (@(posedge clk) !rst_n || !sym_rsp.valid || (rsp_pending_q != '0));

  assert property (@(posedge clk) !rst_n || (rsp_pending_q <= 2'd2));

  // Tasks go only into the writing bank of their slot
  assert property (@(posedge clk) !rst_n || !(task_req.valid && task_rsp_i.ready)
                   || ((bank_ctrl[task_req.task_info.bank].state == BANK_WRITING)
                   && (bank_ctrl[task_req.task_info.bank].slot == task_req.task_info.slot)));

  // No task of a slot in the cycle in which that slot is abandoned
  assert property (@(posedge clk) !rst_n || !(abandon.valid && task_req.valid
                   && (task_req.task_info.slot == abandon.slot)));

  // A bank is cleared only as it is handed to a slot
  assert property (@(posedge clk) !rst_n || !bank_ctrl[0].clear
                   || (bank_ctrl[0].state == BANK_WRITING));

  assert property (@(posedge clk) !rst_n || !bank_ctrl[1].clear
                   || (bank_ctrl[1].state == BANK_WRITING));

  // A bank being cleared serves no stream
  assert property (@(posedge clk) !rst_n || !bank_ctrl[0].clear
                   || !((bank_valid[0] && !bank[0]) || (bank_valid[1] && !bank[1])));

  assert property (@(posedge clk) !rst_n || !bank_ctrl[1].clear
                   || !((bank_valid[0] && bank[0]) || (bank_valid[1] && bank[1])));

  // A response names a bank that was complete when its symbol was decided
  assert property (@(posedge clk) !rst_n || first_q || !(sym_rsp.valid && sym_rsp.bank_valid)
                   || (bank_ctrl_q[sym_rsp.bank].state == BANK_COMPLETE));

  // The queue never holds more than its depth
  assert property (@(posedge clk) !rst_n
                   || (desc_push_rsp.level <= DESC_LEVEL_W'(DESC_QUEUE_DEPTH)));

  // Reachability within the bound
  cover property (@(posedge clk) rst_n && status.dl_swap);

  cover property (@(posedge clk) rst_n && status.late_job
                  && (status.dl_bank_valid || status.ul_bank_valid));

  logic abandon_writing;

  assign abandon_writing = abandon.valid
      && (((bank_ctrl_q[0].state == BANK_WRITING) && (bank_ctrl_q[0].slot == abandon.slot))
      || ((bank_ctrl_q[1].state == BANK_WRITING) && (bank_ctrl_q[1].slot == abandon.slot)));

  cover property (@(posedge clk) rst_n && abandon_writing);

  // A slot abandoned without a late declaration was behind both streams when
  // it was decided. Streams can move on by up to 127 slots in that cycle.
  assert property (@(posedge clk) !rst_n || first_q || !(abandon.valid && !status.late_job)
                   || (slot_later(slot_q[0], abandon.slot) && slot_later(slot_q[1], abandon.slot)));

  cover property (@(posedge clk) rst_n && abandon_writing && !status.late_job);

endmodule
