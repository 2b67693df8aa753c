// Weights, bias and gain of a group

module aly_mmse_finish
  import aly_pkg::*;
  import aly_mmse_pkg::*;
#(
    parameter int unsigned NUM_LAYERS   = LAYERS_MAX,
    parameter int unsigned NUM_ANTENNAS = ANTENNAS_MAX
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           start,
    input  vinv_cplx_t    [LAYERS_MAX-1:0][LAYERS_MAX-1:0] vinv,
    input  columns_t                                       columns,
    output logic                                           columns_pop,
    output logic                                           push,
    output group_result_t                                  result,
    output logic          [LAYERS_MAX-1:0][    DIAG_W-1:0] diag,
    output layer_count_t                                   layers
);

  localparam int unsigned PAIRS = NUM_ANTENNAS / 2;
  localparam int unsigned SQUARE_W = 2 * VINV_W;
  localparam int unsigned TERM_W = SQUARE_W + 1 - VINV_FRAC;
  localparam int unsigned WEIGHT_PRODUCT_W = SAMPLE_W + VINV_W;
  localparam int unsigned WEIGHT_SHIFT = SAMPLE_FRAC + VINV_FRAC - WEIGHT_FRAC;
  localparam int unsigned BIAS_SHIFT = VINV_FRAC - BIAS_FRAC;
  localparam int unsigned LATENCY = finish_latency(NUM_LAYERS);
  localparam int unsigned DIAG_PHASE = 3;
  localparam int unsigned BIAS_PHASE = 4;
  localparam int unsigned SPLIT = VINV_W - SAMPLE_W;
  localparam int unsigned ENTRIES = NUM_LAYERS * (NUM_LAYERS + 1) / 2;
  localparam logic [DIAG_W-1:0] DIAG_ONE = DIAG_W'(1) << VINV_FRAC;
  // 1/d with 24 fraction bits gives the gain as Y * 2^(15-E)
  localparam int unsigned GAIN_EXP_BASE = VINV_FRAC + GAIN_FRAC - RECIP_MANT_W + 1;

  typedef logic signed [SQUARE_W+1:0] square_sum_t;
  typedef logic [TERM_W-1:0] term_t;
  typedef logic signed [WEIGHT_PRODUCT_W-1:0] weight_product_t;
  typedef logic signed [WEIGHT_PRODUCT_W+2:0] weight_sum_t;

  logic [LATENCY:1] phase_q;
  logic [PAIRS-1:0] pair_q;

  term_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0] term_next;
  term_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0] term_s2_q;
  logic [DIAG_W-1:0] diag_sum[NUM_LAYERS];
  logic [DIAG_W-1:0] diag_q[LAYERS_MAX];
  bias_t [LAYERS_MAX-1:0] bias_q;
  gain_t gain_q[LAYERS_MAX];
  vinv_cplx_t [TRI_ENTRIES-1:0] vinv_q;
  layer_count_t group_layers_q;
  layer_count_t layers_q;
  weight_product_t [1:0][LAYERS_MAX-1:0][LAYERS_MAX-1:0][3:0] weight_product_q;
  logic weight_round_q;
  logic [$clog2(PAIRS)-1:0] weight_pair_q;
  weight_cplx_t [ANTENNAS_MAX-1:0][LAYERS_MAX-1:0] weight_q;

  logic [1:0][4*ENTRIES-1:0] weight_load;
  logic [1:0][4*ENTRIES-1:0][SAMPLE_W-1:0] weight_left;
  logic [1:0][4*ENTRIES-1:0][VINV_W-1:0] weight_right;
  logic [1:0][4*ENTRIES-1:0][WEIGHT_PRODUCT_W-1:0] weight_array_q;

  logic recip_in_valid;
  logic [DIAG_W-1:0] recip_in_value;
  logic recip_valid;
  logic [RECIP_MANT_W-1:0] recip_mant;
  logic signed [ARITH_EXP_W-1:0] recip_exp;

  // position of entry (row, col) in the upper triangle of the build's layers
  function automatic int unsigned row_entry(int unsigned row, int unsigned col);
    return row * NUM_LAYERS - row * (row - 1) / 2 + col - row;
  endfunction

  // phase in which layer l enters the reciprocal
  function automatic int unsigned recip_phase(int unsigned layer);
    return NUM_LAYERS - layer;
  endfunction

  // upper and lower part of an inverse entry as weight multiplier operands
  function automatic sample_t split_high(vinv_t value);
    return sample_t'(value >>> SPLIT);
  endfunction

  function automatic sample_t split_low(logic [SPLIT-1:0] bits);
    return sample_t'({1'b0, bits});
  endfunction

  // rnd_24(re^2 + im^2) from the four split products of an entry
  function automatic term_t square_term(weight_product_t [3:0] products);
    square_sum_t sum;
    sum = (square_sum_t'(products[0]) <<< SPLIT) + square_sum_t'(products[3])
        + (square_sum_t'(products[1]) <<< SPLIT) + square_sum_t'(products[2])
        + square_sum_t'(1 << (VINV_FRAC - 1));
    return term_t'(sum >>> VINV_FRAC);
  endfunction

  function automatic weight_t round_weight(weight_sum_t sum);
    weight_sum_t rounded;
    rounded = (sum + weight_sum_t'(1 << (WEIGHT_SHIFT - 1))) >>> WEIGHT_SHIFT;
    if (rounded > weight_sum_t'({1'b0, {(WEIGHT_W - 1) {1'b1}}})) begin
      return {1'b0, {(WEIGHT_W - 1) {1'b1}}};
    end
    if (rounded < -weight_sum_t'({1'b0, {(WEIGHT_W - 1) {1'b1}}})) begin
      return {1'b1, {(WEIGHT_W - 2) {1'b0}}, 1'b1};
    end
    return weight_t'(rounded);
  endfunction

  function automatic gain_t scale_gain(logic [RECIP_MANT_W-1:0] mant,
                                       logic signed [ARITH_EXP_W-1:0] exponent);
    logic [RECIP_MANT_W+GAIN_EXP_BASE-1:0] scaled;
    int shift;
    shift = int'(exponent) - GAIN_EXP_BASE;
    if (shift > 0) begin
      scaled = ((RECIP_MANT_W + GAIN_EXP_BASE)'(mant)
          + ((RECIP_MANT_W + GAIN_EXP_BASE)'(1) << (shift - 1))) >> shift;
    end else begin
      scaled = (RECIP_MANT_W + GAIN_EXP_BASE)'(mant) << (-shift);
    end
    if (scaled > (RECIP_MANT_W + GAIN_EXP_BASE)'({GAIN_W{1'b1}})) begin
      return '1;
    end
    return gain_t'(scaled);
  endfunction

  // schedule from the start of the group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
      pair_q <= '0;
      weight_round_q <= 1'b0;
      weight_pair_q <= '0;
    end else begin
      phase_q <= {phase_q[LATENCY-1:1], start};
      pair_q <= {pair_q[PAIRS-2:0], phase_q[1]};
      weight_round_q <= |pair_q;
      if (|pair_q) begin
        weight_pair_q <= pair_index(pair_q);
      end
    end
  end

  function automatic logic [$clog2(PAIRS)-1:0] pair_index(logic [PAIRS-1:0] onehot);
    logic [$clog2(PAIRS)-1:0] index;
    index = '0;
    for (int pair = 0; pair < PAIRS; pair++) begin
      if (onehot[pair]) begin
        index = ($clog2(PAIRS))'(pair);
      end
    end
    return index;
  endfunction

  // Layers at or beyond the group's count take no part from here on. The
  // count is held for the stages up to the last weight round.
  always_ff @(posedge clk) begin
    if (start) begin
      group_layers_q <= columns.layers;
    end
  end

  // Each squared component of the inverse factor is formed on two weight
  // multipliers of side 0 in the cycle of the start, when they are idle,
  // as V^2 = (V >> SPLIT) * V * 2^SPLIT + V[SPLIT-1:0] * V. The sum is
  // exact, so the diagonal is the same as with squarers of its own.
  always_comb begin
    term_next = '0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      for (int j = l; j < NUM_LAYERS; j++) begin
        term_next[l][j] = square_term(weight_product_q[0][l][j]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q[1]) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        for (int j = l; j < NUM_LAYERS; j++) begin
          if (j < int'(group_layers_q)) begin
            term_s2_q[l][j] <= term_next[l][j];
          end
        end
      end
    end
  end

  // diagonal of the inverse Gram matrix
  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      diag_sum[l] = '0;
      for (int j = l; j < NUM_LAYERS; j++) begin
        if (j < int'(group_layers_q)) begin
          diag_sum[l] = diag_sum[l] + DIAG_W'(term_s2_q[l][j]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (phase_q[DIAG_PHASE]) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (l < int'(group_layers_q)) begin
          diag_q[l] <= diag_sum[l];
        end
      end
    end
  end

  // bias is one less the diagonal
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (phase_q[BIAS_PHASE] && l < int'(group_layers_q)) begin
        if (diag_q[l] >= DIAG_ONE) begin
          bias_q[l] <= '0;
        end else begin
          bias_q[l] <= bias_t'((DIAG_ONE - diag_q[l] + DIAG_W'(1 << (BIAS_SHIFT - 1))) >> BIAS_SHIFT);
        end
      end
    end
  end

  // One reciprocal takes the layers one per cycle, the last layer first. The
  // diagonal of the last layer is a single term, so it goes in straight from
  // the products one cycle after the start.
  always_comb begin
    recip_in_valid = 1'b0;
    recip_in_value = '0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (phase_q[recip_phase(l)] && l < int'(group_layers_q)) begin
        recip_in_valid = 1'b1;
        recip_in_value = (l == NUM_LAYERS - 1) ? DIAG_W'(term_next[l][l]) : diag_sum[l];
      end
    end
  end

  aly_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_in_valid),
      .in_value (recip_in_value),
      .out_valid(recip_valid),
      .out_mant (recip_mant),
      .out_exp  (recip_exp)
  );

  // gain is the reciprocal of the diagonal
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (recip_valid && phase_q[recip_phase(l)+RECIP_LATENCY]) begin
        gain_q[l] <= scale_gain(recip_mant, recip_exp);
      end
    end
  end

  // Load the registers of the result no earlier than DIAG_PHASE, so that the
  // next group, at least 6 cycles behind, cannot overwrite them before the
  // push of a 9-cycle finish stage.
  always_ff @(posedge clk) begin
    if (phase_q[DIAG_PHASE]) begin
      for (int i = 0; i < NUM_LAYERS; i++) begin
        for (int j = i; j < NUM_LAYERS; j++) begin
          if (j < int'(group_layers_q)) begin
            vinv_q[tri_index(i, j)] <= vinv[i][j];
          end
        end
      end
      layers_q <= group_layers_q;
    end
  end

  // weights B = H V, one antenna pair per cycle
  always_comb begin
    for (int side = 0; side < 2; side++) begin
      for (int k = 0; k < NUM_LAYERS; k++) begin
        for (int j = k; j < NUM_LAYERS; j++) begin
          sample_cplx_t h;
          int unsigned  base;
          h = columns.h[k][2*int'(pair_index(pair_q))+side];
          base = 4 * row_entry(k, j);
          weight_left[side][base+:4] = {h.im, h.re, h.im, h.re};
          if (side == 0 && start) begin
            weight_left[side][base+:4] = {
              split_low(vinv[k][j].re[SPLIT-1:0]),
              split_low(vinv[k][j].im[SPLIT-1:0]),
              split_high(vinv[k][j].im),
              split_high(vinv[k][j].re)
            };
          end
          weight_right[side][base+:4] = {
            vinv[k][j].re, vinv[k][j].im, vinv[k][j].im, vinv[k][j].re
          };
          weight_load[side][base+:4] = {4{(|pair_q) && j < int'(group_layers_q)}};
          if (side == 0 && start) begin
            weight_load[side][base+:4] = {4{j < int'(columns.layers)}};
          end
        end
      end
    end
  end

  for (genvar side = 0; side < 2; side++) begin : g_side
    for (genvar k = 0; k < NUM_LAYERS; k++) begin : g_weight
      localparam int unsigned BASE = 4 * row_entry(k, k);
      localparam int unsigned COUNT = 4 * (NUM_LAYERS - k);

      aly_mmse_products #(
          .COUNT  (COUNT),
          .LEFT_W (SAMPLE_W),
          .RIGHT_W(VINV_W)
      ) u_products (
          .clk      (clk),
          .load     (weight_load[side][BASE+:COUNT]),
          .left     (weight_left[side][BASE+:COUNT]),
          .right    (weight_right[side][BASE+:COUNT]),
          .product_q(weight_array_q[side][BASE+:COUNT])
      );
    end
  end

  always_comb begin
    weight_product_q = '0;
    for (int side = 0; side < 2; side++) begin
      for (int k = 0; k < NUM_LAYERS; k++) begin
        for (int j = k; j < NUM_LAYERS; j++) begin
          for (int part = 0; part < 4; part++) begin
            weight_product_q[side][k][j][part] =
                weight_product_t'(weight_array_q[side][4*row_entry(k, j)+part]);
          end
        end
      end
    end
  end

  assign columns_pop = pair_q[PAIRS-1];

  always_ff @(posedge clk) begin
    if (weight_round_q) begin
      for (int side = 0; side < 2; side++) begin
        for (int j = 0; j < NUM_LAYERS; j++) begin
          weight_sum_t sum_re;
          weight_sum_t sum_im;
          sum_re = '0;
          sum_im = '0;
          for (int k = 0; k <= j; k++) begin
            sum_re = sum_re + weight_sum_t'(weight_product_q[side][k][j][0])
                - weight_sum_t'(weight_product_q[side][k][j][1]);
            sum_im = sum_im + weight_sum_t'(weight_product_q[side][k][j][2])
                + weight_sum_t'(weight_product_q[side][k][j][3]);
          end
          if (j < int'(group_layers_q)) begin
            weight_q[2*int'(weight_pair_q)+side][j].re <= round_weight(sum_re);
            weight_q[2*int'(weight_pair_q)+side][j].im <= round_weight(sum_im);
          end
        end
      end
    end
  end

  // assemble the result; absent layers carry zero bias and gain
  assign push   = phase_q[LATENCY];
  assign layers = layers_q;

  always_comb begin
    diag = '0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      diag[l] = diag_q[l];
    end
  end

  always_comb begin
    result        = '0;
    result.layers = layers_q;
    result.v      = vinv_q;
    for (int ant = 0; ant < NUM_ANTENNAS; ant++) begin
      result.b[ant] = weight_q[ant];
    end
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (l < int'(layers_q)) begin
        result.bias[l] = bias_q[l];
        result.gain[l] = gain_q[l];
      end
    end
  end

endmodule
