// Gram stage isolation checker

module aly_mmse_gram_checker
  import aly_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned NUM_ANTENNAS = ANTENNAS_MAX,
    parameter int unsigned UNITS = 2,
    parameter int unsigned PRODUCT_W = 2 * SAMPLE_W
) (
    input logic clk,
    input logic rst_n,
    input logic column_accept,
    input layer_t column_layer,
    input sample_cplx_t [LAYERS_MAX-1:0][ANTENNAS_MAX-1:0] column_q,
    input logic [UNITS-1:0] issue_valid,
    input logic [UNITS-1:0][ANTENNAS_MAX-1:0][3:0][PRODUCT_W-1:0] product_s1_q,
    input logic capture,
    input layer_count_t group_layers,
    input logic [LAYERS_MAX-1:0] matrix_load
);

  // the Cholesky input loads only the columns of the group's layers
  for (genvar j = 0; j < LAYERS_MAX; j++) begin : g_matrix_column
    a_absent_matrix :
    assert property (@(posedge clk) disable iff (!rst_n)
        matrix_load[j] |-> capture && j < int'(group_layers))
    else $error("aly_mmse: Cholesky input of absent layer %0d loaded", j);
  end

  // only layers of the build arrive
  a_column_layer :
  assert property (@(posedge clk) disable iff (!rst_n)
      column_accept |-> int'(column_layer) < NUM_LAYERS)
  else $error("aly_mmse: column of layer %0d beyond the build", column_layer);

  // operand registers of absent antennas never load
  for (genvar antenna = NUM_ANTENNAS; antenna < ANTENNAS_MAX; antenna++) begin : g_absent
    for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
      a_absent_product :
      assert property (@(posedge clk) disable iff (!rst_n) issue_valid[unit] |=> $stable(
          product_s1_q[unit][antenna]
      ))
      else $error("aly_mmse: product of absent antenna %0d loaded", antenna);
    end

    for (genvar layer = 0; layer < LAYERS_MAX; layer++) begin : g_layer
      a_absent_column :
      assert property (@(posedge clk) disable iff (!rst_n)
          column_accept && column_layer == layer_t'(layer) |=> $stable(
          column_q[layer][antenna]
      ))
      else $error("aly_mmse: column of absent antenna %0d loaded", antenna);
    end
  end

endmodule
