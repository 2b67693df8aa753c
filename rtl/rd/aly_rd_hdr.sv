// Symbol header normalization parameters

module aly_rd_hdr
  import aly_pkg::*;
#(
    localparam int unsigned NORM_LEFT_W  = 5,
    localparam int unsigned NORM_RIGHT_W = 6
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           chan_hdr_valid,
    input  logic        [            39:0] chan_hdr_fields,
    input  logic        [      MANT_W-1:0] cfg_floor_mant,
    input  logic signed [       EXP_W-1:0] cfg_floor_exp,
    input  logic                           abort,
    output logic                           hdr_param_valid,
    output logic        [RSQRT_MANT_W-1:0] hdr_param_mant,
    output logic        [ NORM_LEFT_W-1:0] hdr_chan_left,
    output logic        [NORM_RIGHT_W-1:0] hdr_chan_right,
    output logic        [ NORM_LEFT_W-1:0] hdr_re_left,
    output logic        [NORM_RIGHT_W-1:0] hdr_re_right,
    output logic                           busy
);

  localparam int unsigned POS_W = 10;
  localparam int unsigned SHIFT_W = 10;
  localparam int signed LEFT_MAX = 17;
  localparam int signed RIGHT_MAX = 34;
  localparam logic signed [SHIFT_W-1:0] SHIFT_BIAS = SHIFT_W'(7);

  typedef struct packed {
    logic [MANT_W-1:0] mant;
    logic signed [EXP_W-1:0] exponent;
  } float_t;

  logic valid_s1_q;
  logic valid_s2_q;
  logic valid_s3_q;
  logic signed [EXP_W-1:0] re_exp_s1_q;
  logic signed [EXP_W-1:0] ch_exp_s1_q;
  float_t noise_s1_q;
  logic signed [EXP_W-1:0] re_exp_s2_q;
  logic signed [EXP_W-1:0] ch_exp_s2_q;
  float_t kept_s2_q;
  logic floor_wins;
  float_t floor_value;
  logic rsqrt_out_valid;
  logic [RSQRT_MANT_W-1:0] rsqrt_out_mant;
  logic signed [ARITH_EXP_W-1:0] rsqrt_out_exp;
  logic [RSQRT_IN_W-1:0] rsqrt_in_value;
  logic signed [EXP_W-1:0] half_exp;
  logic signed [SHIFT_W-1:0] re_shift;
  logic signed [SHIFT_W-1:0] ch_shift;
  logic [RSQRT_MANT_W-1:0] mant_s3_q;
  logic [NORM_LEFT_W-1:0] chan_left_s3_q;
  logic [NORM_RIGHT_W-1:0] chan_right_s3_q;
  logic [NORM_LEFT_W-1:0] re_left_s3_q;
  logic [NORM_RIGHT_W-1:0] re_right_s3_q;
  logic [RSQRT_LATENCY-1:0] rsqrt_pending_q;

  function automatic logic [4:0] leading_zeros(logic [MANT_W-1:0] value);
    logic [4:0] count;
    count = 5'(MANT_W);
    for (int b = 0; b < MANT_W; b++) begin
      if (value[b]) begin
        count = 5'(MANT_W - 1 - b);
      end
    end
    return count;
  endfunction

  function automatic logic signed [POS_W-1:0] top_position(float_t value);
    return POS_W'(value.exponent) + POS_W'(MANT_W - 1) - POS_W'(leading_zeros(value.mant));
  endfunction

  function automatic logic [MANT_W-1:0] aligned(float_t value);
    return value.mant << leading_zeros(value.mant);
  endfunction

  function automatic logic [NORM_LEFT_W-1:0] left_of(logic signed [SHIFT_W-1:0] shift);
    if (shift <= 0) begin
      return '0;
    end else if (shift >= SHIFT_W'(LEFT_MAX)) begin
      return NORM_LEFT_W'(LEFT_MAX);
    end
    return NORM_LEFT_W'(shift);
  endfunction

  function automatic logic [NORM_RIGHT_W-1:0] right_of(logic signed [SHIFT_W-1:0] shift);
    if (shift >= 0) begin
      return '0;
    end else if (-shift >= SHIFT_W'(RIGHT_MAX)) begin
      return NORM_RIGHT_W'(RIGHT_MAX);
    end
    return NORM_RIGHT_W'(-shift);
  endfunction

  // capture header fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1_q <= 1'b0;
      valid_s2_q <= 1'b0;
      valid_s3_q <= 1'b0;
      rsqrt_pending_q <= '0;
    end else begin
      valid_s1_q <= chan_hdr_valid;
      valid_s2_q <= valid_s1_q;
      valid_s3_q <= rsqrt_out_valid && !abort;
      rsqrt_pending_q <= {rsqrt_pending_q[RSQRT_LATENCY-2:0], valid_s2_q};
    end
  end

  always_ff @(posedge clk) begin
    if (chan_hdr_valid) begin
      re_exp_s1_q <= chan_hdr_fields[7:0];
      ch_exp_s1_q <= chan_hdr_fields[15:8];
      noise_s1_q.mant <= chan_hdr_fields[31:16];
      noise_s1_q.exponent <= chan_hdr_fields[39:32];
    end
  end

  // keep the larger of noise and floor
  always_comb begin
    floor_value.mant = (cfg_floor_mant == '0) ? MANT_W'(1) : cfg_floor_mant;
    floor_value.exponent = cfg_floor_exp;
    floor_wins = (noise_s1_q.mant == '0) || (top_position(floor_value) > top_position(noise_s1_q))
        || ((top_position(floor_value) == top_position(noise_s1_q)) &&
            (aligned(floor_value) > aligned(noise_s1_q)));
  end

  always_ff @(posedge clk) begin
    if (valid_s1_q) begin
      kept_s2_q   <= floor_wins ? floor_value : noise_s1_q;
      re_exp_s2_q <= re_exp_s1_q;
      ch_exp_s2_q <= ch_exp_s1_q;
    end
  end

  // make the exponent even and take the root
  assign rsqrt_in_value = RSQRT_IN_W'(kept_s2_q.mant) << kept_s2_q.exponent[0];
  assign half_exp = kept_s2_q.exponent >>> 1;

  aly_rsqrt u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (valid_s2_q),
      .in_value (rsqrt_in_value),
      .out_valid(rsqrt_out_valid),
      .out_mant (rsqrt_out_mant),
      .out_exp  (rsqrt_out_exp)
  );

  // derive the sample shifts
  assign re_shift = SHIFT_W'(re_exp_s2_q) - SHIFT_W'(half_exp) - SHIFT_W'(rsqrt_out_exp) - SHIFT_BIAS;
  assign ch_shift = SHIFT_W'(ch_exp_s2_q) - SHIFT_W'(half_exp) - SHIFT_W'(rsqrt_out_exp) - SHIFT_BIAS;

  always_ff @(posedge clk) begin
    if (rsqrt_out_valid) begin
      mant_s3_q <= rsqrt_out_mant;
      chan_left_s3_q <= left_of(ch_shift);
      chan_right_s3_q <= right_of(ch_shift);
      re_left_s3_q <= left_of(re_shift);
      re_right_s3_q <= right_of(re_shift);
    end
  end

  assign hdr_param_valid = valid_s3_q;
  assign hdr_param_mant = mant_s3_q;
  assign hdr_chan_left = chan_left_s3_q;
  assign hdr_chan_right = chan_right_s3_q;
  assign hdr_re_left = re_left_s3_q;
  assign hdr_re_right = re_right_s3_q;
  assign busy = valid_s1_q || valid_s2_q || (rsqrt_pending_q != '0) || valid_s3_q;

endmodule
