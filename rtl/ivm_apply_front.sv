// ============================================================================
// ivm_apply_front.sv
// Symbol framing, watchdog and group buffer of one stream
// ============================================================================

module ivm_apply_front
  import ivm_pkg::*;
#(
    parameter  ivm_cfg_t CFG        = CFG_FULL,
    parameter  int       DATA_W     = LAYER_DATA_W,
    parameter  int       BEAT_DEPTH = 2 * CFG.GROUP_SUBCARRIERS,
    localparam int       SC_W       = $clog2(CFG.GROUP_SUBCARRIERS),
    localparam int       WATCHDOG_W = 24
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [   GROUP_W-1:0] num_group,
    input logic [WATCHDOG_W-1:0] watchdog_limit,

    // Stream input
    input  logic                    in_valid,
    output logic                    in_ready,
    input  logic [      DATA_W-1:0] in_data,
    input  logic [LAYER_USER_W-1:0] in_user,
    input  logic                    in_last,
    input  logic                    in_mismatch,

    // Buffered subcarriers
    output logic                    beat_valid,
    input  logic                    beat_ready,
    output logic [      DATA_W-1:0] beat_data,
    output logic [LAYER_USER_W-1:0] beat_user,
    output logic                    beat_last,
    output logic                    beat_zero,
    output logic                    beat_push,

    // Complete groups
    output logic               group_valid,
    input  logic               group_ready,
    output logic [GROUP_W-1:0] group_index,
    output logic               group_first,
    output logic [ SLOT_W-1:0] group_slot,

    // Error events
    output logic         err_valid,
    input  logic         err_ready,
    output ivm_err_evt_t err_event
);

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------

  localparam int GROUP_DEPTH = 4;
  localparam int ERR_DEPTH = 4;
  localparam int USER_START = 8;

  typedef logic [SC_W-1:0] sc_t;
  typedef logic [GROUP_W-1:0] group_t;

  localparam sc_t SC_LAST = sc_t'(CFG.GROUP_SUBCARRIERS - 1);
  localparam group_t GROUP_MAX = group_t'(CFG.NUM_GROUP);

  typedef struct packed {
    logic [DATA_W-1:0]       data;
    logic [LAYER_USER_W-1:0] user;
    logic                    last;
    logic                    zero;
  } beat_t;

  typedef struct packed {
    group_t            index;
    logic              first;
    logic [SLOT_W-1:0] slot;
  } group_info_t;

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_OPEN = 2'd1,
    ST_FILL = 2'd2
  } state_e;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------

  state_e                        state_q;
  logic                          started_q;
  sc_t                           sc_q;
  group_t                        group_q;
  group_t                        group_last_q;
  logic         [    SLOT_W-1:0] slot_q;
  logic         [WATCHDOG_W-1:0] watchdog_q;
  logic                          watchdog_due_q;
  logic                          pending_q;
  ivm_err_evt_t                  pending_event_q;

  // --------------------------------------------------------------------------
  // Buffers
  // --------------------------------------------------------------------------

  logic                          beat_in_valid;
  logic                          beat_in_ready;
  beat_t                         beat_in;
  beat_t                         beat_out;
  logic                          group_in_valid;
  logic                          group_in_ready;
  group_info_t                   group_in;
  group_info_t                   group_out;
  logic                          err_in_valid;
  logic                          err_in_ready;
  ivm_err_evt_t                  err_in;

  /* verilator lint_off PINCONNECTEMPTY */
  ivm_apply_buffer #(
      .data_t(beat_t),
      .DEPTH (BEAT_DEPTH)
  ) u_beat_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (beat_in_valid),
      .in_ready (beat_in_ready),
      .in_data  (beat_in),
      .out_valid(beat_valid),
      .out_ready(beat_ready),
      .out_data (beat_out)
  );

  // Queue levels are not needed here

  ivm_fifo #(
      .data_t(group_info_t),
      .DEPTH (GROUP_DEPTH)
  ) u_group_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (group_in_valid),
      .in_ready (group_in_ready),
      .in_data  (group_in),
      .out_valid(group_valid),
      .out_ready(group_ready),
      .out_data (group_out),
      .level    ()
  );

  ivm_fifo #(
      .data_t(ivm_err_evt_t),
      .DEPTH (ERR_DEPTH)
  ) u_err_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (err_in_valid),
      .in_ready (err_in_ready),
      .in_data  (err_in),
      .out_valid(err_valid),
      .out_ready(err_ready),
      .out_data (err_event),
      .level    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign beat_data   = beat_out.data;
  assign beat_user   = beat_out.user;
  assign beat_last   = beat_out.last;
  assign beat_zero   = beat_out.zero;
  assign beat_push   = beat_in_valid;

  assign group_index = group_out.index;
  assign group_first = group_out.first;
  assign group_slot  = group_out.slot;

  // --------------------------------------------------------------------------
  // Symbol position
  // --------------------------------------------------------------------------

  logic   in_start;
  logic   room;
  group_t num_group_clamped;
  sc_t    pos_sc;
  group_t pos_group;
  group_t pos_group_last;
  logic   pos_group_end;
  logic   pos_symbol_end;
  logic   watchdog_expired;
  logic   event_room;

  assign in_start   = in_user[USER_START];

  // Beats, group headers and error events are only taken when every one of
  // them fits, so a subcarrier never has to be split across cycles.
  assign event_room = started_q && err_in_ready && !pending_q;
  assign room       = event_room && beat_in_ready && group_in_ready;

  always_comb begin
    num_group_clamped = num_group;
    if (num_group == '0) begin
      num_group_clamped = group_t'(1);
    end else if (num_group > GROUP_MAX) begin
      num_group_clamped = GROUP_MAX;
    end
  end

  // A symbol start in the idle state opens the symbol at position zero
  assign pos_sc         = (state_q == ST_IDLE) ? '0 : sc_q;
  assign pos_group      = (state_q == ST_IDLE) ? '0 : group_q;
  assign pos_group_last = (state_q == ST_IDLE) ? num_group_clamped - 1'b1 : group_last_q;
  assign pos_group_end  = (pos_sc == SC_LAST);
  assign pos_symbol_end = pos_group_end && (pos_group == pos_group_last);

  // The limit compare is registered a cycle ahead, from the count that the
  // next cycle will hold, so no ready depends on it. The limit is therefore
  // the one of the cycle before.
  logic [WATCHDOG_W-1:0] watchdog_next;

  assign watchdog_next    = watchdog_q + 1'b1;
  assign watchdog_expired = (state_q == ST_OPEN) && watchdog_due_q && event_room;

  // --------------------------------------------------------------------------
  // Beat acceptance
  // --------------------------------------------------------------------------

  logic              accept;
  logic              take_beat;
  logic              fill_beat;
  logic              overrun;
  logic [SLOT_W-1:0] event_slot;

  always_comb begin
    in_ready = 1'b0;
    overrun  = 1'b0;
    case (state_q)
      ST_IDLE: in_ready = started_q && (!in_start || room);
      ST_OPEN: begin
        overrun  = in_valid && in_start && !watchdog_expired && event_room;
        in_ready = room && !in_start && !watchdog_expired;
      end
      default: in_ready = 1'b0;
    endcase
  end

  assign accept     = in_valid && in_ready;
  assign take_beat  = accept && ((state_q == ST_OPEN) || in_start);
  assign fill_beat  = (state_q == ST_FILL) && room;

  assign event_slot = (state_q == ST_IDLE) ? in_user[SLOT_W-1:0] : slot_q;

  // --------------------------------------------------------------------------
  // Pushes
  // --------------------------------------------------------------------------

  always_comb begin
    beat_in_valid = take_beat || fill_beat;
    beat_in.data  = in_data;
    beat_in.user  = in_user;
    beat_in.last  = pos_symbol_end;
    beat_in.zero  = in_mismatch;
    if (fill_beat) begin
      beat_in.data = '0;
      beat_in.user = LAYER_USER_W'(slot_q);
      beat_in.zero = 1'b1;
    end
  end

  assign group_in_valid = beat_in_valid && pos_group_end;
  assign group_in.index = pos_group;
  assign group_in.first = (pos_group == '0);
  assign group_in.slot  = event_slot;

  // --------------------------------------------------------------------------
  // Error events
  // --------------------------------------------------------------------------

  // A mismatched beat with a wrong tlast raises two events in one cycle. The
  // length event then waits one cycle in the pending register.
  logic         event_mismatch;
  logic         event_length;
  ivm_err_evt_t mismatch_event;
  ivm_err_evt_t length_event;

  assign event_mismatch = take_beat && in_mismatch;
  assign event_length   = (take_beat && (pos_symbol_end != in_last)) || overrun || watchdog_expired;

  always_comb begin
    mismatch_event       = '0;
    mismatch_event.valid = 1'b1;
    mismatch_event.code  = ERR_PORT_MISMATCH;
    mismatch_event.slot  = event_slot;
    mismatch_event.group = pos_group;

    length_event         = '0;
    length_event.valid   = 1'b1;
    length_event.code    = watchdog_expired ? ERR_WATCHDOG : ERR_SYMBOL_LENGTH;
    length_event.slot    = event_slot;
    length_event.group   = pos_group;
  end

  always_comb begin
    err_in_valid = pending_q || event_mismatch || event_length;
    err_in       = pending_q ? pending_event_q : (event_mismatch ? mismatch_event : length_event);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q       <= 1'b0;
      pending_event_q <= '0;
    end else if (pending_q) begin
      pending_q <= !err_in_ready;
    end else if (event_mismatch && event_length) begin
      pending_q       <= 1'b1;
      pending_event_q <= length_event;
    end
  end

  // --------------------------------------------------------------------------
  // Framing state
  // --------------------------------------------------------------------------

  logic advance;

  assign advance = take_beat || fill_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= ST_IDLE;
      started_q      <= 1'b0;
      sc_q           <= '0;
      group_q        <= '0;
      group_last_q   <= '0;
      slot_q         <= '0;
      watchdog_q     <= '0;
      watchdog_due_q <= 1'b0;
    end else begin
      started_q <= 1'b1;

      if (accept && (state_q == ST_IDLE) && in_start) begin
        group_last_q <= num_group_clamped - 1'b1;
        slot_q       <= in_user[SLOT_W-1:0];
      end

      if (advance) begin
        sc_q    <= pos_group_end ? '0 : pos_sc + 1'b1;
        group_q <= pos_group_end ? pos_group + 1'b1 : pos_group;
      end

      if ((state_q == ST_OPEN) && !in_valid) begin
        watchdog_q <= watchdog_next;
      end else begin
        watchdog_q <= '0;
      end
      watchdog_due_q <= (state_q == ST_OPEN) && !in_valid && (watchdog_limit != '0)
          && (watchdog_next >= watchdog_limit);

      case (state_q)
        ST_IDLE: begin
          if (take_beat) begin
            if (pos_symbol_end) begin
              state_q <= ST_IDLE;
            end else if (in_last) begin
              state_q <= ST_FILL;
            end else begin
              state_q <= ST_OPEN;
            end
          end
        end
        ST_OPEN: begin
          if (watchdog_expired || overrun) begin
            state_q <= ST_FILL;
          end else if (take_beat) begin
            if (pos_symbol_end) begin
              state_q <= ST_IDLE;
            end else if (in_last) begin
              state_q <= ST_FILL;
            end
          end
        end
        default: begin
          if (fill_beat && pos_symbol_end) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  assert property (@(posedge clk) disable iff (!rst_n) beat_in_valid |-> beat_in_ready);

  assert property (@(posedge clk) disable iff (!rst_n) group_in_valid |-> group_in_ready);

  // A held length event may wait for room, a fresh event never does
  assert property (@(posedge clk) disable iff (!rst_n) err_in_valid && !pending_q |-> err_in_ready);

  assert property (@(posedge clk) disable iff (!rst_n)
                   (state_q != ST_IDLE) |-> (group_q <= group_last_q));

  assert property (@(posedge clk) disable iff (!rst_n) (state_q != ST_IDLE) |-> (sc_q <= SC_LAST));

  // The early compare agrees with the count against the limit of the cycle before
  assert property (@(posedge clk) disable iff (!rst_n) watchdog_due_q == (($past(
      watchdog_limit
  ) != '0) && (watchdog_q >= $past(
      watchdog_limit
  ))));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
