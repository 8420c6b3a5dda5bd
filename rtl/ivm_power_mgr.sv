// ============================================================================
// ivm_power_mgr.sv
// Column and engine clock enables, enable counters
// ============================================================================

module ivm_power_mgr
  import ivm_pkg::*;
#(
    parameter  ivm_cfg_t CFG          = CFG_FULL,
    parameter  bit       COLUMN_GATES = 1'b1,
    parameter  type      pm_ctrl_t    = ivm_pkg::ivm_pm_ctrl_t,
    parameter  type      pm_status_t  = ivm_pkg::ivm_pm_status_t,
    parameter  int       COUNT_W      = PM_COUNT_W,
    localparam int       NUM_GATE     = COLUMN_GATES ? CFG.NUM_COLUMN : 0,
    localparam int       COLUMN_PORTS = COLUMN_GATES ? CFG.NUM_COLUMN : 1
) (
    input logic     clk,
    input logic     rst_n,
    input pm_ctrl_t ctrl_i,

    // Apply array columns
    input  logic [COLUMN_PORTS-1:0] column_active_i,
    output logic [COLUMN_PORTS-1:0] column_clk_o,

    // Engine units, gated inside the engine
    input  logic [NUM_ENG_UNIT-1:0] unit_active_i,
    output logic [NUM_ENG_UNIT-1:0] unit_clk_en_o,

    output pm_status_t status_o
);

  typedef logic [COUNT_W-1:0] count_t;

  // --------------------------------------------------------------------------
  // Column clock gates
  // --------------------------------------------------------------------------

  logic [MAX_COLUMN-1:0] column_clk_en;

  for (genvar c = 0; c < MAX_COLUMN; c++) begin : g_column_enable
    if (c < NUM_GATE) begin : g_used
      assign column_clk_en[c] = column_active_i[c] || ctrl_i.force_on;
    end else begin : g_unused
      assign column_clk_en[c] = 1'b0;
    end
  end

  for (genvar c = 0; c < NUM_GATE; c++) begin : g_column
    ivm_clock_gate u_column_gate (
        .clk    (clk),
        .en     (column_clk_en[c]),
        .test_en(1'b0),
        .gclk   (column_clk_o[c])
    );
  end

  if (!COLUMN_GATES) begin : g_no_column
    assign column_clk_o = '0;

    // The weights-only build has no columns, so the activity input is left open
    /* verilator lint_off UNUSEDSIGNAL */
    logic column_active_unused;
    assign column_active_unused = ^column_active_i;
    /* verilator lint_on UNUSEDSIGNAL */
  end

  // --------------------------------------------------------------------------
  // Engine unit enables
  // --------------------------------------------------------------------------

  assign unit_clk_en_o = unit_active_i | {NUM_ENG_UNIT{ctrl_i.force_on}};

  // --------------------------------------------------------------------------
  // Enable counters
  // --------------------------------------------------------------------------

  // Enables are registered before they are counted, so the counters lag the
  // gates by one cycle and the routes from the gates end at a flop.
  logic [  MAX_COLUMN-1:0] column_enable_q;
  logic [NUM_ENG_UNIT-1:0] unit_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_enable_q <= '0;
      unit_enable_q   <= '0;
    end else begin
      column_enable_q <= column_clk_en;
      unit_enable_q   <= unit_clk_en_o;
    end
  end

  count_t                    window_q;
  logic                      window_full;
  logic                      counting;
  count_t [  MAX_COLUMN-1:0] column_cycles;
  count_t [NUM_ENG_UNIT-1:0] unit_cycles_q;

  // Every counter stops with the window, so no enable counter can run past
  // the window or wrap, and a full window still gives the duty
  assign window_full = (window_q == '1);
  assign counting    = !ctrl_i.freeze && !window_full;

  // A clear wins over counting in its cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q      <= '0;
      unit_cycles_q <= '0;
    end else if (ctrl_i.clear) begin
      window_q      <= '0;
      unit_cycles_q <= '0;
    end else if (counting) begin
      window_q <= window_q + 1'b1;
      for (int unit = 0; unit < NUM_ENG_UNIT; unit++) begin
        unit_cycles_q[unit] <= unit_cycles_q[unit] + count_t'(unit_enable_q[unit]);
      end
    end
  end

  for (genvar c = 0; c < MAX_COLUMN; c++) begin : g_column_count
    if (c < NUM_GATE) begin : g_used
      count_t cycles_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cycles_q <= '0;
        end else if (ctrl_i.clear) begin
          cycles_q <= '0;
        end else if (counting) begin
          cycles_q <= cycles_q + count_t'(column_enable_q[c]);
        end
      end

      assign column_cycles[c] = cycles_q;
    end else begin : g_unused
      assign column_cycles[c] = '0;
    end
  end

  always_comb begin
    status_o               = '0;
    status_o.column_enable = column_enable_q;
    status_o.unit_enable   = unit_enable_q;
    status_o.window        = PM_COUNT_W'(window_q);
    for (int c = 0; c < MAX_COLUMN; c++) begin
      status_o.column_cycles[c] = PM_COUNT_W'(column_cycles[c]);
    end
    for (int unit = 0; unit < NUM_ENG_UNIT; unit++) begin
      status_o.unit_cycles[unit] = PM_COUNT_W'(unit_cycles_q[unit]);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

`ifndef SYNTHESIS
  // disable iff samples the asynchronous reset on purpose
  /* verilator lint_off SYNCASYNCNET */
  initial begin
    assert (NUM_GATE <= MAX_COLUMN)
    else $error("ivm_power_mgr: more columns than counter registers");
    assert (COUNT_W >= 2 && COUNT_W <= PM_COUNT_W)
    else $error("ivm_power_mgr: counter width out of range");
  end

  // Gates open for every reported activity, and only for it unless forced
  assert property (@(posedge clk) disable iff (!rst_n)
                   !ctrl_i.force_on |-> (column_clk_en == MAX_COLUMN'(column_active_i) ||
                                         !COLUMN_GATES) && (unit_clk_en_o == unit_active_i));

  // No enable counts more cycles than the window
  for (genvar c = 0; c < MAX_COLUMN; c++) begin : g_column_assert
    assert property (@(posedge clk) disable iff (!rst_n) column_cycles[c] <= window_q);
  end

  for (genvar unit = 0; unit < NUM_ENG_UNIT; unit++) begin : g_unit_assert
    assert property (@(posedge clk) disable iff (!rst_n) unit_cycles_q[unit] <= window_q);
  end

  // A full window holds every counter until a clear
  assert property (@(posedge clk) disable iff (!rst_n) window_full && !ctrl_i.clear |=> $stable(
      window_q
  ) && $stable(
      column_cycles
  ) && $stable(
      unit_cycles_q
  ));
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
