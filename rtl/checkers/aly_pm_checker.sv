// Power manager checker

module aly_pm_checker
  import aly_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = 2,
    parameter bit DFTS_EN = 1'b1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic [            1:0] cfg_pm_engine_mode,
    input logic                   cfg_pm_gate_en,
    input logic [  NUM_GATED-1:0] unit_wake,
    input logic [  NUM_GATED-1:0] unit_busy,
    input logic [  NUM_GATED-1:0] unit_gate_open,
    input logic [ENGINES_MAX-1:0] pm_array_engine_enable,
    input logic [            1:0] pm_cfg_engines_active,
    input logic                   pm_cfg_quiesce
);

  localparam logic [1:0] ENGINE_MODE_ONE = 2'd1;

  localparam logic [NUM_GATED-1:0] UNITS_ABSENT = NUM_GATED'(
      (int'(NUM_ENGINES < 2) << UNIT_KB1) | (int'(!DFTS_EN) << UNIT_IDFT) |
      (int'(!DFTS_EN) << UNIT_WHITE));

  for (genvar unit = 0; unit < NUM_GATED; unit++) begin : g_unit
    if (!UNITS_ABSENT[unit]) begin : g_built
      // never close under work
      a_no_close_busy :
      assert property (@(posedge clk) disable iff (!rst_n)
          unit_gate_open[unit] && (unit_busy[unit] || unit_wake[unit]) |=> unit_gate_open[unit])
      else $error("aly_pm: gate of unit %0d closed while busy or woken", unit);

      a_wake_opens :
      assert property (@(posedge clk) disable iff (!rst_n) unit_wake[unit] |=> unit_gate_open[unit])
      else $error("aly_pm: unit %0d not opened by its wake", unit);

      a_gate_disabled_open :
      assert property (@(posedge clk) disable iff (!rst_n) !cfg_pm_gate_en |=> unit_gate_open[unit])
      else $error("aly_pm: gate of unit %0d closed with GATE_EN clear", unit);
    end else begin : g_absent
      a_absent_closed :
      assert property (@(posedge clk) !unit_gate_open[unit])
      else $error("aly_pm: gate of absent unit %0d open", unit);
    end
  end

  // engine selection
  a_engine0_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) pm_array_engine_enable[0])
  else $error("aly_pm: engine 0 disabled");

  a_mode_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_pm_engine_mode == ENGINE_MODE_ONE |=> pm_array_engine_enable == ENGINES_MAX'(1))
  else $error("aly_pm: ONE mode enables more than engine 0");

  a_mode_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_pm_engine_mode != ENGINE_MODE_ONE |=>
      pm_array_engine_enable == ENGINES_MAX'((1 << NUM_ENGINES) - 1))
  else $error("aly_pm: engines of the build not all enabled");

  a_engine_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pm_cfg_engines_active) == $countones(
      pm_array_engine_enable
  ))
  else $error("aly_pm: engines active disagrees with the enables");

  a_no_quiesce :
  assert property (@(posedge clk) !pm_cfg_quiesce)
  else $error("aly_pm: quiesce raised");

endmodule
