// Arithmetic block testbench top

module tb_arith_top
  import aly_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           rsqrt_in_valid,
    input  logic        [  RSQRT_IN_W-1:0] rsqrt_in_value,
    output logic                           rsqrt_out_valid,
    output logic        [RSQRT_MANT_W-1:0] rsqrt_out_mant,
    output logic signed [ ARITH_EXP_W-1:0] rsqrt_out_exp,
    input  logic                           recip_in_valid,
    input  logic        [  RECIP_IN_W-1:0] recip_in_value,
    output logic                           recip_out_valid,
    output logic        [RECIP_MANT_W-1:0] recip_out_mant,
    output logic signed [ ARITH_EXP_W-1:0] recip_out_exp
);

  aly_rsqrt u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsqrt_in_valid),
      .in_value (rsqrt_in_value),
      .out_valid(rsqrt_out_valid),
      .out_mant (rsqrt_out_mant),
      .out_exp  (rsqrt_out_exp)
  );

  aly_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_in_valid),
      .in_value (recip_in_value),
      .out_valid(recip_out_valid),
      .out_mant (recip_out_mant),
      .out_exp  (recip_out_exp)
  );

endmodule
