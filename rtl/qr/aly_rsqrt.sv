// Reciprocal square root

module aly_rsqrt
  import aly_pkg::*;
  import aly_arith_tables_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  logic        [  RSQRT_IN_W-1:0] in_value,
    output logic                           out_valid,
    output logic        [RSQRT_MANT_W-1:0] out_mant,
    output logic signed [ ARITH_EXP_W-1:0] out_exp
);

  localparam int unsigned PAIRS = RSQRT_IN_W / 2;
  localparam int unsigned SHIFT_W = $clog2(RSQRT_IN_W);
  localparam int unsigned MANT_IN_W = 18;
  localparam int unsigned SEED_W = ROOT_SEED_W;
  localparam int unsigned RESID_W = 18;
  localparam int unsigned INDEX_OFFSET = 32;
  localparam logic [RESID_W-1:0] THREE = RESID_W'(3 * (1 << 16));
  localparam logic [RSQRT_MANT_W-1:0] MANT_MAX = RSQRT_MANT_W'(1 << 16);
  localparam int unsigned EXP_BASE = 19;

  logic [4:0] valid_q;

  logic [RSQRT_IN_W-1:0] value_nonzero;
  logic [SHIFT_W-1:0] shift_even;
  logic [MANT_IN_W-1:0] mant_normal;

  logic [MANT_IN_W-1:0] mant_s1;
  logic [ARITH_EXP_W-1:0] exp_s1;
  logic [SEED_W-1:0] seed_s2;
  logic [MANT_IN_W-1:0] mant_s2;
  logic [ARITH_EXP_W-1:0] exp_s2;
  logic [SEED_W-1:0] square_s3;
  logic [SEED_W-1:0] seed_s3;
  logic [MANT_IN_W-1:0] mant_s3;
  logic [ARITH_EXP_W-1:0] exp_s3;
  logic [RESID_W-1:0] resid_s4;
  logic [SEED_W-1:0] seed_s4;
  logic [ARITH_EXP_W-1:0] exp_s4;
  logic [RSQRT_MANT_W-1:0] mant_s5;
  logic [ARITH_EXP_W-1:0] exp_s5;

  logic [SEED_W-1:0] seed_square;
  logic [MANT_IN_W+SEED_W-1:0] mant_times_square;
  logic [SEED_W+RESID_W-17-1:0] newton;

  // count leading zero bit pairs, zero taken as one
  function automatic logic [SHIFT_W-1:0] even_leading_zeros(logic [RSQRT_IN_W-1:0] value);
    logic [SHIFT_W-1:0] count;
    count = '0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      if (value[2*pair+:2] != 2'b00) begin
        count = SHIFT_W'(RSQRT_IN_W - 2 - 2 * pair);
      end
    end
    return count;
  endfunction

  // valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], in_valid};
    end
  end

  // normalize by an even shift
  assign value_nonzero = (in_value == '0) ? RSQRT_IN_W'(1) : in_value;
  assign shift_even = even_leading_zeros(value_nonzero);
  assign mant_normal = MANT_IN_W'((value_nonzero << shift_even) >> (RSQRT_IN_W - MANT_IN_W));

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mant_s1 <= mant_normal;
      exp_s1  <= ARITH_EXP_W'(EXP_BASE - 32'(shift_even >> 1));
    end
  end

  // look up the seed
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      seed_s2 <= ROOT_TABLE[mant_s1[MANT_IN_W-1-:7]-7'(INDEX_OFFSET)];
      mant_s2 <= mant_s1;
      exp_s2  <= exp_s1;
    end
  end

  // square the seed
  assign seed_square = SEED_W'(((2 * SEED_W)'(seed_s2) * (2 * SEED_W)'(seed_s2)) >> SEED_W);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      square_s3 <= seed_square;
      seed_s3   <= seed_s2;
      mant_s3   <= mant_s2;
      exp_s3    <= exp_s2;
    end
  end

  // form the Newton residual
  assign mant_times_square = (MANT_IN_W + SEED_W)'(mant_s3) * (MANT_IN_W + SEED_W)'(square_s3);

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      resid_s4 <= THREE - RESID_W'(mant_times_square >> 16);
      seed_s4  <= seed_s3;
      exp_s4   <= exp_s3;
    end
  end

  // apply the Newton step and clamp
  assign newton = (SEED_W + RESID_W - 17)'(((SEED_W + RESID_W)'(seed_s4) * (SEED_W + RESID_W)'(resid_s4)) >> 17);

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      mant_s5 <= (newton > (SEED_W + RESID_W - 17)'(MANT_MAX)) ? MANT_MAX : RSQRT_MANT_W'(newton);
      exp_s5  <= exp_s4;
    end
  end

  assign out_valid = valid_q[4];
  assign out_mant  = mant_s5;
  assign out_exp   = exp_s5;

endmodule
