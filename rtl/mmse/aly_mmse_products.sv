// Registered product array

module aly_mmse_products #(
    parameter int unsigned COUNT = 1,
    parameter int unsigned LEFT_W = 18,
    parameter int unsigned RIGHT_W = 18,
    localparam int unsigned PRODUCT_W = LEFT_W + RIGHT_W
) (
    input  logic                            clk,
    input  logic [COUNT-1:0]                load,
    input  logic [COUNT-1:0][   LEFT_W-1:0] left,
    input  logic [COUNT-1:0][  RIGHT_W-1:0] right,
    output logic [COUNT-1:0][PRODUCT_W-1:0] product_q
);

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [LEFT_W-1:0] left_t;
  typedef logic signed [RIGHT_W-1:0] right_t;

  // signed products, each with its own load enable
  for (genvar index = 0; index < COUNT; index++) begin : g_product
    always_ff @(posedge clk) begin
      if (load[index]) begin
        product_q[index] <= product_t'(left_t'(left[index])) * product_t'(right_t'(right[index]));
      end
    end
  end

endmodule
