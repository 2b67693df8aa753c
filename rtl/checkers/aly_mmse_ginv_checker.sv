// aly_mmse group inverse isolation checker

module aly_mmse_ginv_checker
  import aly_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned LANES = 2,
    parameter int unsigned CYCLES = 5,
    parameter int unsigned LATENCY = 8,
    parameter int unsigned SHIFT = 0,
    parameter int unsigned PRODUCT_W = 52,
    parameter int unsigned TERM_W = 29,
    parameter int unsigned SUM_W = 31
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                start,
    input layer_count_t                                        start_layers,
    input logic         [       LATENCY:1]                     phase_q,
    input logic         [       LANES-1:0][3:0][PRODUCT_W-1:0] product_q,
    input logic         [       LANES-1:0][1:0][   TERM_W-1:0] term_q,
    input logic         [OFF_DIAG_MAX-1:0][1:0][    SUM_W-1:0] sum_q
);

  layer_count_t layers_q;
  logic [CYCLES-1:0] select;

  // column k of term t, counting (i, j, k) with i < j <= k in rounds of
  // k - j as the unit does
  function automatic int unsigned term_column(int unsigned term);
    int unsigned count;
    count = 0;
    for (int unsigned offset = 0; offset < NUM_LAYERS; offset++) begin
      for (int unsigned i = 0; i < NUM_LAYERS; i++) begin
        for (int unsigned j = i + 1; j + offset < NUM_LAYERS; j++) begin
          if (count == term) begin
            return j + offset;
          end
          count++;
        end
      end
    end
    return LAYERS_MAX;
  endfunction

  always_comb begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      select[cycle] = (cycle + SHIFT == 0) ? start : phase_q[cycle+SHIFT];
    end
  end

  // layer count of the group in the inverse
  always_ff @(posedge clk) begin
    if (select[0]) begin
      layers_q <= start_layers;
    end
  end

  // terms with a column at or beyond the group's layers never load
  for (genvar cycle = 0; cycle < CYCLES; cycle++) begin : g_cycle
    for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
      localparam int unsigned COLUMN = term_column(LANES * cycle + lane);

      a_absent_product :
      assert property (@(posedge clk) disable iff (!rst_n)
          select[cycle] && COLUMN >= ((cycle == 0) ? int'(start_layers) : int'(layers_q)) |=> $stable(
          product_q[lane]
      ))
      else $error("aly_mmse: inverse product of absent layer %0d loaded", COLUMN);

      a_absent_term :
      assert property (@(posedge clk) disable iff (!rst_n)
          phase_q[cycle+SHIFT+1] && COLUMN >= int'(layers_q) |=> $stable(
          term_q[lane]
      ))
      else $error("aly_mmse: inverse term of absent layer %0d loaded", COLUMN);
    end
  end

  // entries whose column is absent
  for (genvar i = 0; i < LAYERS_MAX; i++) begin : g_row
    for (genvar j = i + 1; j < LAYERS_MAX; j++) begin : g_column
      a_absent_entry :
      assert property (@(posedge clk) disable iff (!rst_n)
          (|phase_q[CYCLES+SHIFT+1:SHIFT+2]) && j >= int'(layers_q) |=> $stable(
          sum_q[off_index(i, j)]
      ))
      else $error("aly_mmse: inverse entry (%0d, %0d) of an absent layer loaded", i, j);
    end
  end

endmodule
