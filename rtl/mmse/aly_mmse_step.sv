// Cholesky step

module aly_mmse_step
  import aly_pkg::*;
  import aly_mmse_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned STEP = 0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        start,
    input  chol_state_t state_in,
    output logic        done,
    output chol_state_t state_out
);

  localparam int unsigned ROW_PRODUCT_W = GRAM_W + RSQRT_MANT_W + 1;
  localparam int unsigned INV_PRODUCT_W = NACC_W + RSQRT_MANT_W + 1;
  localparam int unsigned SCHUR_PRODUCT_W = 2 * CHOL_W;
  localparam int unsigned NACC_PRODUCT_W = VINV_W + CHOL_W;
  localparam int unsigned SCHUR_SHIFT = 2 * CHOL_FRAC - GRAM_FRAC;
  localparam int unsigned NACC_SHIFT = VINV_FRAC;
  // the root of X with 18 fraction bits is Y * 2^(-7-E)
  localparam int unsigned ROOT_SHIFT = 16 - GRAM_FRAC / 2;
  localparam int unsigned ROW_SHIFT_BASE = GRAM_FRAC + ROOT_SHIFT - CHOL_FRAC;
  localparam int unsigned INV_SHIFT_OFFSET = VINV_FRAC - ROOT_SHIFT - CHOL_FRAC;
  localparam int unsigned DIAG_SHIFT_BASE = VINV_FRAC - ROOT_SHIFT;
  localparam int unsigned SHIFT_W = 6;
  // the pivot is at least 2^18, so E is at least 9
  localparam int unsigned EXP_MIN = 9;
  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned ROW_ALIGN = ROW_SHIFT_BASE + EXP_MIN - 1;
  localparam int unsigned INV_ALIGN = EXP_MIN - INV_SHIFT_OFFSET - 1;
  localparam int PIVOT = STEP;

  typedef logic signed [ROW_PRODUCT_W-1:0] row_product_t;
  typedef logic signed [INV_PRODUCT_W-1:0] inv_product_t;
  typedef logic signed [SCHUR_PRODUCT_W-1:0] schur_product_t;
  typedef logic signed [NACC_PRODUCT_W-1:0] nacc_product_t;
  typedef logic signed [NACC_W+1:0] nacc_wide_t;
  typedef logic signed [ROW_PRODUCT_W-ROW_ALIGN-1:0] row_aligned_t;
  typedef logic signed [INV_PRODUCT_W-INV_ALIGN-1:0] inv_aligned_t;

  logic rsqrt_valid;
  logic [RSQRT_MANT_W-1:0] rsqrt_mant;
  logic signed [ARITH_EXP_W-1:0] rsqrt_exp;
  logic [RSQRT_IN_W-1:0] diag_clamped;
  logic signed [RSQRT_MANT_W:0] mant_signed;
  logic [OFFSET_W-1:0] exp_offset;
  logic [SHIFT_W-1:0] diag_shift_right;

  logic stage_b_q;
  logic stage_c_q;
  logic stage_d_q;
  logic done_q;

  row_product_t [LAYERS_MAX-1:0][1:0] row_product_q;
  inv_product_t [LAYERS_MAX-1:0][1:0] inv_product_q;
  chol_state_t carry_q;
  chol_cplx_t [LAYERS_MAX-1:0] row_q;
  vinv_cplx_t [LAYERS_MAX-1:0] vinv_col_q;
  schur_product_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0][3:0] schur_product_q;
  nacc_product_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0][3:0] nacc_product_q;
  chol_state_t state_next;
  chol_state_t carry_next;

  // Round as ((p >>> (s - 1)) + 1) >>> 1, which equals rnd_s(p). The fixed
  // part of the shift is free, so only the exponent offset needs a shifter.
  function automatic chol_t round_row(row_product_t product, logic [OFFSET_W-1:0] offset);
    row_aligned_t aligned;
    aligned = row_aligned_t'(product >>> ROW_ALIGN) >>> offset;
    aligned = (aligned + 1) >>> 1;
    if (aligned > row_aligned_t'({1'b0, {(CHOL_W - 1) {1'b1}}})) begin
      return {1'b0, {(CHOL_W - 1) {1'b1}}};
    end
    if (aligned < -row_aligned_t'({1'b0, {(CHOL_W - 1) {1'b1}}})) begin
      return {1'b1, {(CHOL_W - 2) {1'b0}}, 1'b1};
    end
    return chol_t'(aligned);
  endfunction

  function automatic vinv_t round_inv(inv_product_t product, logic [OFFSET_W-1:0] offset);
    inv_aligned_t aligned;
    aligned = inv_aligned_t'(product >>> INV_ALIGN) >>> offset;
    aligned = (aligned + 1) >>> 1;
    if (aligned > inv_aligned_t'({1'b0, {(VINV_W - 1) {1'b1}}})) begin
      return {1'b0, {(VINV_W - 1) {1'b1}}};
    end
    if (aligned < -inv_aligned_t'({1'b0, {(VINV_W - 1) {1'b1}}})) begin
      return {1'b1, {(VINV_W - 2) {1'b0}}, 1'b1};
    end
    return vinv_t'(aligned);
  endfunction

  function automatic nacc_t sat_nacc(nacc_wide_t value);
    if (value > nacc_wide_t'({1'b0, {(NACC_W - 1) {1'b1}}})) begin
      return {1'b0, {(NACC_W - 1) {1'b1}}};
    end
    if (value < -nacc_wide_t'({1'b0, {(NACC_W - 1) {1'b1}}})) begin
      return {1'b1, {(NACC_W - 2) {1'b0}}, 1'b1};
    end
    return nacc_t'(value);
  endfunction

  // clamp the pivot to at least one
  always_comb begin
    if (state_in.s[STEP][STEP].re < gram_t'(GRAM_ONE)) begin
      diag_clamped = GRAM_ONE;
    end else begin
      diag_clamped = RSQRT_IN_W'(state_in.s[STEP][STEP].re);
    end
  end

  aly_rsqrt u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (start),
      .in_value (diag_clamped),
      .out_valid(rsqrt_valid),
      .out_mant (rsqrt_mant),
      .out_exp  (rsqrt_exp)
  );

  assign mant_signed = {1'b0, rsqrt_mant};
  assign exp_offset = OFFSET_W'(int'(rsqrt_exp) - EXP_MIN);
  assign diag_shift_right = SHIFT_W'(int'(rsqrt_exp) - DIAG_SHIFT_BASE);

  // step tokens
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_b_q <= 1'b0;
      stage_c_q <= 1'b0;
      stage_d_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      stage_b_q <= rsqrt_valid;
      stage_c_q <= stage_b_q;
      stage_d_q <= stage_c_q;
      done_q <= stage_d_q;
    end
  end

  assign done = done_q;

  // keep only what later stages read
  always_comb begin
    carry_next = '0;
    for (int i = 0; i < NUM_LAYERS; i++) begin
      for (int j = 0; j < NUM_LAYERS; j++) begin
        if (i > PIVOT && j >= i) begin
          carry_next.s[i][j] = state_in.s[i][j];
        end
        if (i < PIVOT && j > PIVOT) begin
          carry_next.n[i][j] = state_in.n[i][j];
        end
        if (j < PIVOT && i <= j) begin
          carry_next.v[i][j] = state_in.v[i][j];
        end
      end
    end
  end

  // scale the pivot row and the inverse column by the root
  always_ff @(posedge clk) begin
    if (rsqrt_valid) begin
      for (int j = PIVOT + 1; j < NUM_LAYERS; j++) begin
        row_product_q[j][0] <= row_product_t'(state_in.s[STEP][j].re) * row_product_t'(mant_signed);
        row_product_q[j][1] <= row_product_t'(state_in.s[STEP][j].im) * row_product_t'(mant_signed);
      end
      for (int i = 0; i < PIVOT; i++) begin
        inv_product_q[i][0] <= inv_product_t'(state_in.n[i][STEP].re) * inv_product_t'(mant_signed);
        inv_product_q[i][1] <= inv_product_t'(state_in.n[i][STEP].im) * inv_product_t'(mant_signed);
      end
      carry_q <= carry_next;
    end
  end

  // round the row of R and the column of the inverse
  always_ff @(posedge clk) begin
    if (stage_b_q) begin
      for (int j = PIVOT + 1; j < NUM_LAYERS; j++) begin
        row_q[j].re <= round_row(row_product_q[j][0], exp_offset);
        row_q[j].im <= round_row(row_product_q[j][1], exp_offset);
      end
      for (int i = 0; i < PIVOT; i++) begin
        vinv_col_q[i].re <= round_inv(inv_product_q[i][0], exp_offset);
        vinv_col_q[i].im <= round_inv(inv_product_q[i][1], exp_offset);
      end
      if (int'(rsqrt_exp) <= DIAG_SHIFT_BASE) begin
        vinv_col_q[STEP].re <= vinv_t'(rsqrt_mant) <<< (DIAG_SHIFT_BASE - int'(rsqrt_exp));
      end else begin
        vinv_col_q[STEP].re <= vinv_t'((VINV_W'(rsqrt_mant) + (VINV_W'(1) << (diag_shift_right - 1'b1))) >> diag_shift_right);
      end
      vinv_col_q[STEP].im <= '0;
    end
  end

  // Schur and inverse products
  always_ff @(posedge clk) begin
    if (stage_c_q) begin
      for (int i = PIVOT + 1; i < NUM_LAYERS; i++) begin
        for (int j = i; j < NUM_LAYERS; j++) begin
          schur_product_q[i][j][0] <= schur_product_t'(row_q[i].re) * schur_product_t'(row_q[j].re);
          schur_product_q[i][j][1] <= schur_product_t'(row_q[i].im) * schur_product_t'(row_q[j].im);
          schur_product_q[i][j][2] <= schur_product_t'(row_q[i].re) * schur_product_t'(row_q[j].im);
          schur_product_q[i][j][3] <= schur_product_t'(row_q[i].im) * schur_product_t'(row_q[j].re);
        end
      end
      for (int i = 0; i <= PIVOT; i++) begin
        for (int j = PIVOT + 1; j < NUM_LAYERS; j++) begin
          nacc_product_q[i][j][0] <= nacc_product_t'(vinv_col_q[i].re) * nacc_product_t'(row_q[j].re);
          nacc_product_q[i][j][1] <= nacc_product_t'(vinv_col_q[i].im) * nacc_product_t'(row_q[j].im);
          nacc_product_q[i][j][2] <= nacc_product_t'(vinv_col_q[i].re) * nacc_product_t'(row_q[j].im);
          nacc_product_q[i][j][3] <= nacc_product_t'(vinv_col_q[i].im) * nacc_product_t'(row_q[j].re);
        end
      end
    end
  end

  // update the trailing matrix and the inverse accumulators
  always_comb begin
    logic signed [SCHUR_PRODUCT_W:0] schur_sum;
    logic signed [ NACC_PRODUCT_W:0] nacc_sum;
    state_next = carry_q;
    for (int i = PIVOT + 1; i < NUM_LAYERS; i++) begin
      for (int j = i; j < NUM_LAYERS; j++) begin
        schur_sum = (SCHUR_PRODUCT_W + 1)'(schur_product_q[i][j][0])
            + (SCHUR_PRODUCT_W + 1)'(schur_product_q[i][j][1])
            + (SCHUR_PRODUCT_W + 1)'(1 << (SCHUR_SHIFT - 1));
        state_next.s[i][j].re = carry_q.s[i][j].re - gram_t'(schur_sum >>> SCHUR_SHIFT);
        if (j != i) begin
          schur_sum = (SCHUR_PRODUCT_W + 1)'(schur_product_q[i][j][2])
              - (SCHUR_PRODUCT_W + 1)'(schur_product_q[i][j][3])
              + (SCHUR_PRODUCT_W + 1)'(1 << (SCHUR_SHIFT - 1));
          state_next.s[i][j].im = carry_q.s[i][j].im - gram_t'(schur_sum >>> SCHUR_SHIFT);
        end
      end
    end
    for (int i = 0; i <= PIVOT; i++) begin
      for (int j = PIVOT + 1; j < NUM_LAYERS; j++) begin
        nacc_sum = (NACC_PRODUCT_W + 1)'(nacc_product_q[i][j][0])
            - (NACC_PRODUCT_W + 1)'(nacc_product_q[i][j][1])
            + (NACC_PRODUCT_W + 1)'(1 << (NACC_SHIFT - 1));
        state_next.n[i][j].re =
            sat_nacc(nacc_wide_t'(carry_q.n[i][j].re) - nacc_wide_t'(nacc_sum >>> NACC_SHIFT));
        nacc_sum = (NACC_PRODUCT_W + 1)'(nacc_product_q[i][j][2])
            + (NACC_PRODUCT_W + 1)'(nacc_product_q[i][j][3])
            + (NACC_PRODUCT_W + 1)'(1 << (NACC_SHIFT - 1));
        state_next.n[i][j].im =
            sat_nacc(nacc_wide_t'(carry_q.n[i][j].im) - nacc_wide_t'(nacc_sum >>> NACC_SHIFT));
      end
    end
    for (int i = 0; i <= PIVOT; i++) begin
      state_next.v[i][STEP] = vinv_col_q[i];
    end
  end

  always_ff @(posedge clk) begin
    if (stage_d_q) begin
      state_out <= state_next;
    end
  end

endmodule
