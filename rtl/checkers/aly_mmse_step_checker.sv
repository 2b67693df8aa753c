// Cholesky step schedule checker

module aly_mmse_step_checker
  import aly_pkg::*;
#(
    parameter int unsigned STEP_LATENCY = 12,
    parameter int unsigned GROUP_INTERVAL = 6,
    parameter int unsigned LAST_PHASE = 6,
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned STEP = 0,
    parameter int unsigned SCALE_MULTS = 2,
    parameter int unsigned SCALE_SLOTS = 3,
    parameter int unsigned SOURCE_DEPTH = 6,
    parameter int unsigned LANE_DEPTH = 1,
    parameter int unsigned FIRST_SLOT = 2,
    parameter int unsigned LAST_SLOT = 5
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic                            start,
    input logic                            done,
    input logic         [    LAST_PHASE:0] phase,
    input layer_count_t                    layers_in,
    input layer_count_t                    layers_out,
    input logic                            pivot_start,
    input logic                            rsqrt_valid,
    input logic         [SOURCE_DEPTH-1:0] source_load,
    input logic         [SOURCE_DEPTH-1:0] source_shift,
    input logic         [ SCALE_MULTS-1:0] product_load,
    input logic         [  LANE_DEPTH-1:0] lane_load,
    input logic         [  LAYERS_MAX-1:0] row_load,
    input logic                            inverse_load,
    input logic         [  LAYERS_MAX-1:0] carry_load,
    input logic         [  LAYERS_MAX-1:0] out_load
);

  // history index of the lead stage and of phase 0
  localparam int unsigned LEAD_AT = RSQRT_LATENCY - 2;
  localparam int unsigned PHASE_AT = RSQRT_LATENCY - 1;
  localparam int unsigned TRAIL = NUM_LAYERS - 1 - STEP;
  localparam int unsigned VALUES = 2 * (NUM_LAYERS - 1);
  localparam int unsigned COUNT_W = 8;

  typedef logic [COUNT_W-1:0] count_t;

  logic [3:0] since_start_q;
  logic [STEP_LATENCY-1:0] start_history_q;
  layer_count_t [STEP_LATENCY-1:0] layers_history_q;

  layer_count_t row_layers;
  layer_count_t carry_layers;
  layer_count_t out_layers;

  logic source_window;
  logic product_window;
  logic lane_window;
  count_t source_count;
  count_t product_count;
  count_t lane_count;
  count_t source_count_q;
  count_t product_count_q;
  count_t lane_count_q;

  // a scaled value belongs to a row column, or to the pivot column after them
  function automatic logic value_present(int value, int layers);
    if (value / 2 < int'(TRAIL)) begin
      return int'(STEP) + 1 + value / 2 < layers;
    end
    return int'(STEP) < layers;
  endfunction

  // Each value is loaded once and shifted once per slot until it is read.
  function automatic count_t source_loads(int layers);
    int total;
    total = 0;
    for (int value = 0; value < int'(VALUES); value++) begin
      if (value_present(value, layers)) begin
        total += value / int'(SCALE_MULTS) + 1;
      end
    end
    return count_t'(total);
  endfunction

  function automatic count_t product_loads(int layers);
    int total;
    total = 0;
    for (int value = 0; value < int'(VALUES); value++) begin
      if (value_present(value, layers)) begin
        total += 1;
      end
    end
    return count_t'(total);
  endfunction

  // Schur and inverse updates of the present columns, then the pivot row
  function automatic count_t lane_loads(int layers);
    int trail;
    if (int'(STEP) >= layers) begin
      return '0;
    end
    trail = layers - 1 - int'(STEP);
    return count_t'(trail * trail + trail + 2 * int'(STEP) * trail);
  endfunction

  // most layers of any group in history entries first to last
  function automatic layer_count_t most_layers(layer_count_t [STEP_LATENCY-1:0] history, int first,
                                               int last);
    layer_count_t most;
    most = '0;
    for (int index = first; index <= last; index++) begin
      if (history[index] > most) begin
        most = history[index];
      end
    end
    return most;
  endfunction

  // cycles since the last start, and the starts of the last STEP_LATENCY cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start_q    <= 4'd15;
      start_history_q  <= '0;
      layers_history_q <= '0;
    end else begin
      if (start) begin
        since_start_q <= 4'd1;
      end else if (since_start_q != 4'd15) begin
        since_start_q <= since_start_q + 1'b1;
      end
      start_history_q <= {start_history_q[STEP_LATENCY-2:0], start};
      layers_history_q <= {
        layers_history_q[STEP_LATENCY-2:0], start ? layers_in : layer_count_t'(0)
      };
    end
  end

  // The schedule reuses every register once per group interval, so a closer
  // start would overwrite a group still in the step.
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> since_start_q >= 4'(GROUP_INTERVAL))
  else $error("aly_mmse_step: starts closer than the group interval");

  // aly_mmse sizes its marker line and FIFOs from STEP_LATENCY
  a_done_latency :
  assert property (@(posedge clk) disable iff (!rst_n) done == start_history_q[STEP_LATENCY-1])
  else $error("aly_mmse_step: done not STEP_LATENCY cycles after start");

  a_done_layers :
  assert property (@(posedge clk) disable iff (!rst_n)
      done |-> layers_out == layers_history_q[STEP_LATENCY-1])
  else $error("aly_mmse_step: group left with %0d layers", layers_out);

  // The last phase of one group may meet phase 0 of the next, so each check
  // spans six phases.
  a_phase_head :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(phase[LAST_PHASE-1:0]))
  else $error("aly_mmse_step: two groups in the schedule at once");

  a_phase_tail :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(phase[LAST_PHASE:1]))
  else $error("aly_mmse_step: two groups in the schedule at once");

  a_phase_start :
  assert property (@(posedge clk) disable iff (!rst_n) phase[0] == start_history_q[PHASE_AT])
  else $error("aly_mmse_step: phase 0 not RSQRT_LATENCY cycles after start");

  // the root runs only for a pivot of the group's layers
  a_root_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      pivot_start == (start && int'(STEP) < int'(layers_in)))
  else $error("aly_mmse_step: root of step %0d started for %0d layers", STEP, layers_in);

  a_root_phase :
  assert property (@(posedge clk) disable iff (!rst_n) rsqrt_valid |-> phase[0])
  else $error("aly_mmse_step: root out of phase");

  // layers of the groups whose entries can load in this cycle
  assign row_layers   = most_layers(layers_history_q, PHASE_AT + 1, PHASE_AT + SCALE_SLOTS);
  assign carry_layers = most_layers(layers_history_q, PHASE_AT, PHASE_AT + LAST_PHASE);
  assign out_layers   = most_layers(layers_history_q, PHASE_AT + LAST_PHASE, PHASE_AT + LAST_PHASE);

  // entries of absent layers never load
  for (genvar j = 0; j < LAYERS_MAX; j++) begin : g_column
    a_absent_row :
    assert property (@(posedge clk) disable iff (!rst_n) row_load[j] |-> j < int'(row_layers))
    else $error("aly_mmse_step: step %0d loaded row entry %0d of an absent layer", STEP, j);

    a_absent_carry :
    assert property (@(posedge clk) disable iff (!rst_n) carry_load[j] |-> j < int'(carry_layers))
    else $error("aly_mmse_step: step %0d loaded carried column %0d of an absent layer", STEP, j);

    a_absent_out :
    assert property (@(posedge clk) disable iff (!rst_n) out_load[j] |-> j < int'(out_layers))
    else $error("aly_mmse_step: step %0d loaded output column %0d of an absent layer", STEP, j);
  end

  a_absent_inverse :
  assert property (@(posedge clk) disable iff (!rst_n)
      inverse_load |-> int'(STEP) < int'(row_layers))
  else $error("aly_mmse_step: step %0d of an absent layer loaded its inverse column", STEP);

  // The source, product and lane registers are shared by the layers, so
  // their loads are counted over each group's slots.
  assign source_window = |start_history_q[LEAD_AT+:SCALE_SLOTS];
  assign product_window = |start_history_q[PHASE_AT+:SCALE_SLOTS];
  assign lane_window = |start_history_q[PHASE_AT+LAST_SLOT:PHASE_AT+FIRST_SLOT];
  assign source_count = source_count_q + count_t'($countones({source_load, source_shift}));
  assign product_count = product_count_q + count_t'($countones(product_load));
  assign lane_count = lane_count_q + count_t'($countones(lane_load));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      source_count_q  <= '0;
      product_count_q <= '0;
      lane_count_q    <= '0;
    end else begin
      source_count_q  <= (source_window && !start_history_q[LEAD_AT+SCALE_SLOTS-1]) ? source_count : '0;
      product_count_q <= (product_window && !start_history_q[PHASE_AT+SCALE_SLOTS-1]) ? product_count : '0;
      lane_count_q <= (lane_window && !start_history_q[PHASE_AT+LAST_SLOT]) ? lane_count : '0;
    end
  end

  a_source_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      !source_window |-> {source_load, source_shift} == '0)
  else $error("aly_mmse_step: source loaded outside its slots");

  a_source_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_history_q[LEAD_AT+SCALE_SLOTS-1] |->
      source_count == source_loads(
      int'(layers_history_q[LEAD_AT+SCALE_SLOTS-1])
  ))
  else
    $error(
        "aly_mmse_step: step %0d made %0d source loads for %0d layers",
        STEP,
        source_count,
        layers_history_q[LEAD_AT+SCALE_SLOTS-1]
    );

  a_product_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !product_window |-> product_load == '0)
  else $error("aly_mmse_step: scale product loaded outside its slots");

  a_product_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_history_q[PHASE_AT+SCALE_SLOTS-1] |->
      product_count == product_loads(
      int'(layers_history_q[PHASE_AT+SCALE_SLOTS-1])
  ))
  else
    $error(
        "aly_mmse_step: step %0d made %0d scale products for %0d layers",
        STEP,
        product_count,
        layers_history_q[PHASE_AT+SCALE_SLOTS-1]
    );

  a_lane_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !lane_window |-> lane_load == '0)
  else $error("aly_mmse_step: lane loaded outside its slots");

  a_lane_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_history_q[PHASE_AT+LAST_SLOT] |->
      lane_count == lane_loads(
      int'(layers_history_q[PHASE_AT+LAST_SLOT])
  ))
  else
    $error(
        "aly_mmse_step: step %0d made %0d lane products for %0d layers",
        STEP,
        lane_count,
        layers_history_q[PHASE_AT+LAST_SLOT]
    );

endmodule
