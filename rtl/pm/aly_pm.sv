// Clock gates and engine enables

module aly_pm
  import aly_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 2,
    parameter bit DFTS_EN = 1'b1,
    localparam int unsigned PM_IDLE_W = 16,
    localparam int unsigned ENGINE_MODE_W = 2,
    localparam int unsigned ENGINE_COUNT_W = 2
) (
    input logic clk,
    input logic rst_n,
    input logic test_en,

    input logic [ENGINE_MODE_W-1:0] cfg_pm_engine_mode,
    input logic                     cfg_pm_gate_en,
    input logic [    PM_IDLE_W-1:0] cfg_pm_idle,

    input  logic [NUM_GATED-1:0] unit_wake,
    input  logic [NUM_GATED-1:0] unit_busy,
    output logic [NUM_GATED-1:0] unit_clk,
    output logic [NUM_GATED-1:0] unit_gate_open,

    output logic [ENGINES_MAX-1:0] pm_array_engine_enable,

    output logic [     NUM_GATED-1:0] pm_cfg_gate_open,
    output logic [ENGINE_COUNT_W-1:0] pm_cfg_engines_active,
    output logic                      pm_cfg_quiesce
);

  localparam logic [ENGINE_MODE_W-1:0] ENGINE_MODE_ONE = 2'd1;
  localparam logic [ENGINES_MAX-1:0] ENGINES_BUILT = ENGINES_MAX'((1 << NUM_ENGINES) - 1);
  localparam logic [ENGINES_MAX-1:0] ENGINES_FIRST = ENGINES_MAX'(1);

  // units present in this build
  localparam logic [NUM_GATED-1:0] UNITS_BUILT = NUM_GATED'(
      (1 << UNIT_RD) | (1 << UNIT_MMSE) | (1 << UNIT_QR) | (1 << UNIT_LIN) | (1 << UNIT_KB0) |
      (int'(NUM_ENGINES > 1) << UNIT_KB1) | (1 << UNIT_LLR) | (1 << UNIT_WR) |
      (int'(DFTS_EN) << UNIT_IDFT) | (int'(DFTS_EN) << UNIT_WHITE));

  logic [ENGINES_MAX-1:0] engine_enable_q;
  logic [ENGINES_MAX-1:0] engine_enable_next;

  // Load-driven mode is not built, so every mode other than ONE enables
  // every engine of the build.
  assign engine_enable_next = (cfg_pm_engine_mode == ENGINE_MODE_ONE) ? ENGINES_FIRST :
      ENGINES_BUILT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_enable_q <= ENGINES_BUILT;
    end else begin
      engine_enable_q <= engine_enable_next;
    end
  end

  assign pm_array_engine_enable = engine_enable_q;
  assign pm_cfg_engines_active = (engine_enable_q == ENGINES_FIRST) ? ENGINE_COUNT_W'(1) :
      ENGINE_COUNT_W'(NUM_ENGINES);

  // quiesce is not built
  assign pm_cfg_quiesce = 1'b0;

  // one gate per unit
  for (genvar unit = 0; unit < NUM_GATED; unit++) begin : g_unit
    if (UNITS_BUILT[unit]) begin : g_built
      aly_pm_gate u_gate (
          .clk           (clk),
          .rst_n         (rst_n),
          .test_en       (test_en),
          .cfg_gate_en   (cfg_pm_gate_en),
          .cfg_idle      (cfg_pm_idle),
          .unit_wake     (unit_wake[unit]),
          .unit_busy     (unit_busy[unit]),
          .unit_clk      (unit_clk[unit]),
          .unit_gate_open(unit_gate_open[unit])
      );
    end else begin : g_absent
      assign unit_clk[unit] = 1'b0;
      assign unit_gate_open[unit] = 1'b0;
    end
  end

  assign pm_cfg_gate_open = unit_gate_open;

endmodule
