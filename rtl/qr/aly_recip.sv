// Reciprocal

module aly_recip
  import aly_pkg::*;
  import aly_arith_tables_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           in_valid,
    input  logic        [  RECIP_IN_W-1:0] in_value,
    output logic                           out_valid,
    output logic        [RECIP_MANT_W-1:0] out_mant,
    output logic signed [ ARITH_EXP_W-1:0] out_exp
);

  localparam int unsigned SHIFT_W = $clog2(RECIP_IN_W);
  localparam int unsigned MANT_IN_W = 18;
  localparam int unsigned SEED_W = RECIP_SEED_W;
  localparam int unsigned RESID_W = 19;
  localparam int unsigned INDEX_OFFSET = 64;
  localparam logic [RESID_W-1:0] TWO = RESID_W'(1 << 18);
  localparam logic [RECIP_MANT_W-1:0] MANT_MAX = RECIP_MANT_W'(1 << 17);
  localparam int unsigned EXP_BASE = 31;

  logic [3:0] valid_q;

  logic [RECIP_IN_W-1:0] value_nonzero;
  logic [SHIFT_W-1:0] shift;
  logic [MANT_IN_W-1:0] mant_normal;

  logic [MANT_IN_W-1:0] mant_s1;
  logic [ARITH_EXP_W-1:0] exp_s1;
  logic [SEED_W-1:0] seed_s2;
  logic [MANT_IN_W-1:0] mant_s2;
  logic [ARITH_EXP_W-1:0] exp_s2;
  logic [RESID_W-1:0] resid_s3;
  logic [SEED_W-1:0] seed_s3;
  logic [ARITH_EXP_W-1:0] exp_s3;
  logic [RECIP_MANT_W-1:0] mant_s4;
  logic [ARITH_EXP_W-1:0] exp_s4;

  logic [MANT_IN_W+SEED_W-1:0] mant_times_seed;
  logic [SEED_W+RESID_W-17-1:0] newton;

  function automatic logic [SHIFT_W-1:0] leading_zeros(logic [RECIP_IN_W-1:0] value);
    logic [SHIFT_W-1:0] count;
    count = '0;
    for (int bit_index = 0; bit_index < RECIP_IN_W; bit_index++) begin
      if (value[bit_index]) begin
        count = SHIFT_W'(RECIP_IN_W - 1 - bit_index);
      end
    end
    return count;
  endfunction

  // valid pipeline
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], in_valid};
    end
  end

  // normalize, zero taken as one
  assign value_nonzero = (in_value == '0) ? RECIP_IN_W'(1) : in_value;
  assign shift = leading_zeros(value_nonzero);
  assign mant_normal = MANT_IN_W'((value_nonzero << shift) >> (RECIP_IN_W - MANT_IN_W));

  always_ff @(posedge clk) begin
    if (in_valid) begin
      mant_s1 <= mant_normal;
      exp_s1  <= ARITH_EXP_W'(EXP_BASE - 32'(shift));
    end
  end

  // look up the seed
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      seed_s2 <= RECIP_TABLE[6'(mant_s1[MANT_IN_W-1-:7]-7'(INDEX_OFFSET))];
      mant_s2 <= mant_s1;
      exp_s2  <= exp_s1;
    end
  end

  // form the Newton residual
  assign mant_times_seed = (MANT_IN_W + SEED_W)'(mant_s2) * (MANT_IN_W + SEED_W)'(seed_s2);

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      resid_s3 <= TWO - RESID_W'(mant_times_seed >> 17);
      seed_s3  <= seed_s2;
      exp_s3   <= exp_s2;
    end
  end

  // apply the Newton step and clamp
  assign newton = (SEED_W + RESID_W - 17)'(((SEED_W + RESID_W)'(seed_s3) * (SEED_W + RESID_W)'(resid_s3)) >> 17);

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      mant_s4 <= (newton > (SEED_W + RESID_W - 17)'(MANT_MAX)) ? MANT_MAX : RECIP_MANT_W'(newton);
      exp_s4  <= exp_s3;
    end
  end

  assign out_valid = valid_q[3];
  assign out_mant  = mant_s4;
  assign out_exp   = exp_s4;

endmodule
