// Read sample normalizer

module aly_rd_norm
  import aly_pkg::*;
#(
    parameter int unsigned NUM_ANTENNAS = 8,
    parameter int unsigned META_W = 32,
    localparam int unsigned COMPONENTS = 2 * NUM_ANTENNAS,
    localparam int unsigned RECORD_W = IQ_W * COMPONENTS,
    localparam int unsigned NORM_LEFT_W = 5,
    localparam int unsigned NORM_RIGHT_W = 6
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            in_valid,
    input  logic                            in_sample_en,
    input  logic         [      META_W-1:0] in_meta,
    input  logic         [    RECORD_W-1:0] in_record,
    input  logic         [RSQRT_MANT_W-1:0] in_mant,
    input  logic         [ NORM_LEFT_W-1:0] in_left,
    input  logic         [NORM_RIGHT_W-1:0] in_right,
    output logic                            out_valid,
    output logic         [      META_W-1:0] out_meta,
    output sample_cplx_t [ANTENNAS_MAX-1:0] out_samples
);

  localparam int unsigned PRODUCT_W = IQ_W + RSQRT_MANT_W;
  localparam int unsigned WIDE_W = PRODUCT_W + 18;
  localparam logic signed [WIDE_W-1:0] SAMPLE_POS = WIDE_W'((1 << (SAMPLE_W - 1)) - 1);
  localparam logic signed [WIDE_W-1:0] SAMPLE_NEG = -SAMPLE_POS;

  logic                           valid_m_q;
  logic                           sample_en_m_q;
  logic        [      META_W-1:0] meta_m_q;
  logic signed [   PRODUCT_W-1:0] product_m_q   [COMPONENTS];
  logic        [ NORM_LEFT_W-1:0] left_m_q;
  logic        [NORM_RIGHT_W-1:0] right_m_q;

  logic                           valid_a_q;
  logic                           sample_en_a_q;
  logic        [      META_W-1:0] meta_a_q;
  logic signed [      WIDE_W-1:0] scaled_a_q    [COMPONENTS];
  logic        [NORM_RIGHT_W-1:0] right_a_q;

  logic signed [      WIDE_W-1:0] shifted       [COMPONENTS];
  logic signed [    SAMPLE_W-1:0] saturated     [COMPONENTS];

  // stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m_q <= 1'b0;
      valid_a_q <= 1'b0;
      sample_en_m_q <= 1'b0;
      sample_en_a_q <= 1'b0;
    end else begin
      valid_m_q <= in_valid;
      valid_a_q <= valid_m_q;
      sample_en_m_q <= in_valid && in_sample_en;
      sample_en_a_q <= valid_m_q && sample_en_m_q;
    end
  end

  // multiply by the mantissa
  always_ff @(posedge clk) begin
    if (in_valid) begin
      meta_m_q <= in_meta;
    end
    if (in_valid && in_sample_en) begin
      left_m_q  <= in_left;
      right_m_q <= in_right;
      for (int c = 0; c < COMPONENTS; c++) begin
        product_m_q[c] <= $signed(in_record[c*IQ_W+:IQ_W]) * $signed({1'b0, in_mant});
      end
    end
  end

  // shift left or add the rounding bit
  always_ff @(posedge clk) begin
    if (valid_m_q) begin
      meta_a_q <= meta_m_q;
    end
    if (valid_m_q && sample_en_m_q) begin
      right_a_q <= right_m_q;
      for (int c = 0; c < COMPONENTS; c++) begin
        if (right_m_q == '0) begin
          scaled_a_q[c] <= WIDE_W'(product_m_q[c]) <<< left_m_q;
        end else begin
          scaled_a_q[c] <= WIDE_W'(product_m_q[c]) + (WIDE_W'(1) << (right_m_q - 1'b1));
        end
      end
    end
  end

  // shift right and saturate
  always_comb begin
    for (int c = 0; c < COMPONENTS; c++) begin
      shifted[c] = scaled_a_q[c] >>> right_a_q;
      if (shifted[c] > SAMPLE_POS) begin
        saturated[c] = SAMPLE_POS[SAMPLE_W-1:0];
      end else if (shifted[c] < SAMPLE_NEG) begin
        saturated[c] = SAMPLE_NEG[SAMPLE_W-1:0];
      end else begin
        saturated[c] = shifted[c][SAMPLE_W-1:0];
      end
    end
  end

  // pack antennas, absent ones zero
  always_comb begin
    out_samples = '0;
    if (sample_en_a_q) begin
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        out_samples[a].re = saturated[2*a];
        out_samples[a].im = saturated[2*a+1];
      end
    end
  end

  assign out_valid = valid_a_q;
  assign out_meta  = meta_a_q;

endmodule
