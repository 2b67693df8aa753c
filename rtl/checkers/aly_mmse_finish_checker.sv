// aly_mmse finish stage isolation checker

module aly_mmse_finish_checker
  import aly_pkg::*;
  import aly_mmse_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned NUM_ANTENNAS = ANTENNAS_MAX,
    parameter int unsigned TERM_W = 2 * VINV_W + 1 - VINV_FRAC,
    parameter int unsigned WEIGHT_PRODUCT_W = SAMPLE_W + VINV_W
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic term_load,
    input logic diag_load,
    input logic bias_load,
    input logic weight_product_load,
    input logic weight_load,
    input layer_count_t start_layers,
    input layer_count_t group_layers,
    input logic [LAYERS_MAX-1:0][LAYERS_MAX-1:0][TERM_W-1:0] term_s2_q,
    input logic [LAYERS_MAX-1:0][DIAG_W-1:0] diag,
    input bias_t [LAYERS_MAX-1:0] bias_q,
    input vinv_cplx_t [TRI_ENTRIES-1:0] vinv_q,
    input logic [1:0][LAYERS_MAX-1:0][LAYERS_MAX-1:0][3:0][WEIGHT_PRODUCT_W-1:0] weight_product_q,
    input weight_cplx_t [ANTENNAS_MAX-1:0][LAYERS_MAX-1:0] weight_q
);

  // registers of a layer at or beyond the group's count keep their value
  for (genvar j = 0; j < LAYERS_MAX; j++) begin : g_layer
    for (genvar i = 0; i <= j; i++) begin : g_row
      a_absent_square :
      assert property (@(posedge clk) disable iff (!rst_n)
          start && j >= int'(start_layers) |=> $stable(
          weight_product_q[0][i][j]
      ))
      else $error("aly_mmse: square products of absent layer %0d loaded", j);

      a_absent_term :
      assert property (@(posedge clk) disable iff (!rst_n)
          term_load && j >= int'(group_layers) |=> $stable(
          term_s2_q[i][j]
      ))
      else $error("aly_mmse: diagonal term of absent layer %0d loaded", j);

      a_absent_inverse :
      assert property (@(posedge clk) disable iff (!rst_n)
          diag_load && j >= int'(group_layers) |=> $stable(
          vinv_q[tri_index(i, j)]
      ))
      else $error("aly_mmse: inverse factor of absent layer %0d loaded", j);

      for (genvar side = 0; side < 2; side++) begin : g_side
        a_absent_weight_product :
        assert property (@(posedge clk) disable iff (!rst_n)
            weight_product_load && j >= int'(group_layers) |=> $stable(
            weight_product_q[side][i][j]
        ))
        else $error("aly_mmse: weight product of absent layer %0d loaded", j);
      end
    end

    if (j < NUM_LAYERS) begin : g_built
      a_absent_diag :
      assert property (@(posedge clk) disable iff (!rst_n)
          diag_load && j >= int'(group_layers) |=> $stable(
          diag[j]
      ))
      else $error("aly_mmse: diagonal of absent layer %0d loaded", j);
    end

    a_absent_bias :
    assert property (@(posedge clk) disable iff (!rst_n)
        bias_load && j >= int'(group_layers) |=> $stable(
        bias_q[j]
    ))
    else $error("aly_mmse: bias of absent layer %0d loaded", j);

    for (genvar ant = 0; ant < ANTENNAS_MAX; ant++) begin : g_antenna
      a_absent_weight :
      assert property (@(posedge clk) disable iff (!rst_n)
          weight_load && (j >= int'(group_layers) || ant >= NUM_ANTENNAS) |=> $stable(
          weight_q[ant][j]
      ))
      else $error("aly_mmse: weight of absent antenna %0d or layer %0d loaded", ant, j);
    end
  end

endmodule
