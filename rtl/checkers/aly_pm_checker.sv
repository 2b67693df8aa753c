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
    input logic                   load_high,
    input logic [  NUM_GATED-1:0] unit_wake,
    input logic [  NUM_GATED-1:0] unit_busy,
    input logic [  NUM_GATED-1:0] unit_gate_open,
    input logic [  NUM_GATED-1:0] unit_fed,
    input logic [  NUM_GATED-1:0] unit_quiesce,
    input logic [  NUM_GATED-1:0] unit_open_request,
    input logic [  NUM_GATED-1:0] unit_close_request,
    input logic [  NUM_GATED-1:0] group_active,
    input logic [ENGINES_MAX-1:0] pm_array_engine_enable,
    input logic                   pm_all_dfts_enable,
    input logic [            1:0] pm_cfg_engines_active,
    input logic                   pm_cfg_quiesce
);

  localparam logic [1:0] ENGINE_MODE_AUTO = 2'd0;
  localparam logic [1:0] ENGINE_MODE_ONE = 2'd1;
  localparam int unsigned QUIESCE_BOUND = 2;
  localparam int unsigned COUNT_W = 4;

  localparam logic [NUM_GATED-1:0] UNITS_ABSENT = NUM_GATED'(
      (int'(NUM_ENGINES < 2) << UNIT_KB1) | (int'(!DFTS_EN) << UNIT_IDFT) |
      (int'(!DFTS_EN) << UNIT_WHITE));
  localparam logic [NUM_GATED-1:0] UNITS_QUIESCED = NUM_GATED'(
      (int'(NUM_ENGINES > 1) << UNIT_KB1) | (int'(DFTS_EN) << UNIT_IDFT) |
      (int'(DFTS_EN) << UNIT_WHITE));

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

    if (UNITS_QUIESCED[unit]) begin : g_quiesced
      logic [COUNT_W-1:0] idle_quiesce_count_q;

      // Count the cycles of a quiesce or reopen in which the group holds
      // nothing; this is the form SymbiYosys proves.
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          idle_quiesce_count_q <= '0;
        end else if (!unit_quiesce[unit]) begin
          idle_quiesce_count_q <= '0;
        end else if (!group_active[unit] && idle_quiesce_count_q != '1) begin
          idle_quiesce_count_q <= idle_quiesce_count_q + 1'b1;
        end
      end

      a_quiesce_bound_count :
      assert property (@(posedge clk) idle_quiesce_count_q <= COUNT_W'(QUIESCE_BOUND))
      else $error("aly_pm: quiesce of unit %0d past its bound", unit);

      // the same bound as sequences
      a_drain_ends :
      assert property (@(posedge clk) disable iff (!rst_n)
          unit_quiesce[unit] && unit_close_request[unit] && !group_active[unit] |=>
          !unit_quiesce[unit])
      else $error("aly_pm: quiesce of idle unit %0d did not end", unit);

      a_reopen_opens :
      assert property (@(posedge clk) disable iff (!rst_n)
          unit_open_request[unit] |=> unit_gate_open[unit])
      else $error("aly_pm: reopen of unit %0d did not open its gate", unit);

      a_reopen_ends :
      assert property (@(posedge clk) disable iff (!rst_n)
          unit_open_request[unit] |-> ##[1:2] !unit_quiesce[unit])
      else $error("aly_pm: reopen of unit %0d past its bound", unit);

      // nothing is dispatched to a unit that is off or reopening
      a_off_idle :
      assert property (@(posedge clk) disable iff (!rst_n)
          !unit_fed[unit] && (!unit_quiesce[unit] || unit_open_request[unit]) |->
          !unit_wake[unit] && !unit_busy[unit])
      else $error("aly_pm: unit %0d given work while not fed", unit);

      a_fed_settled :
      assert property (@(posedge clk) disable iff (!rst_n)
          unit_fed[unit] |-> !unit_quiesce[unit] && !unit_close_request[unit])
      else $error("aly_pm: unit %0d fed during its quiesce", unit);

      a_fed_opened :
      assert property (@(posedge clk) disable iff (!rst_n) $rose(
          unit_fed[unit]
      ) |-> unit_gate_open[unit])
      else $error("aly_pm: unit %0d fed before its gate opened", unit);

      a_closed_after_drain :
      assert property (@(posedge clk) disable iff (!rst_n) $fell(
          unit_quiesce[unit]
      ) && !unit_fed[unit] && cfg_pm_gate_en && $past(
          cfg_pm_gate_en
      ) |-> !unit_gate_open[unit])
      else $error("aly_pm: gate of unit %0d open after its quiesce", unit);
    end else begin : g_fixed
      a_no_quiesce :
      assert property (@(posedge clk) disable iff (!rst_n)
          !unit_quiesce[unit] && !unit_open_request[unit] && !unit_close_request[unit])
      else $error("aly_pm: unit %0d has quiesce requests", unit);
    end
  end

  // engine selection
  a_engine0_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) pm_array_engine_enable[0])
  else $error("aly_pm: engine 0 disabled");

  a_engine_enable :
  assert property (@(posedge clk) disable iff (!rst_n)
      pm_array_engine_enable[1] == unit_fed[UNIT_KB1])
  else $error("aly_pm: engine 1 enable differs from its quiesce state");

  a_mode_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_pm_engine_mode == ENGINE_MODE_ONE && !unit_quiesce[UNIT_KB1] |=>
      !pm_array_engine_enable[1])
  else $error("aly_pm: ONE mode feeds engine 1");

  a_auto_low :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_pm_engine_mode == ENGINE_MODE_AUTO && !load_high && !unit_quiesce[UNIT_KB1] |=>
      !pm_array_engine_enable[1])
  else $error("aly_pm: load-driven mode feeds engine 1 at low load");

  a_engine_count :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(pm_cfg_engines_active) == $countones(
      pm_array_engine_enable
  ))
  else $error("aly_pm: engines active disagrees with the enables");

  a_quiesce_status :
  assert property (@(posedge clk) disable iff (!rst_n) pm_cfg_quiesce == |unit_quiesce)
  else $error("aly_pm: QUIESCE disagrees with the quiesce states");

  a_dfts_enable :
  assert property (@(posedge clk) disable iff (!rst_n) pm_all_dfts_enable == unit_fed[UNIT_IDFT])
  else $error("aly_pm: DFT-spread enable disagrees with its quiesce state");

endmodule
