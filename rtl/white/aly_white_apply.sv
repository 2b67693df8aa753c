// Sample scaling and whitening

module aly_white_apply
  import aly_pkg::*;
  import aly_white_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    localparam int unsigned STAGES = 7,
    localparam int unsigned INFLIGHT_W = $clog2(STAGES + 1)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  idft_item_t                    in_item,
    input  logic                          in_whiten,
    input  logic                          in_lin_payload,
    input  layer_count_t                  in_layers,
    input  logic                          in_slot,
    input  slot_t        [           1:0] slot,
    output logic         [INFLIGHT_W-1:0] inflight,
    output logic                          out_valid,
    output re_item_t                      out_re_item,
    output eq_item_t                      out_lin_item,
    output logic                          slot_release,
    output logic                          slot_release_index
);

  localparam int unsigned PRODUCT_W = RSQRT_MANT_W + IDFT_W + 1;
  localparam int unsigned SHIFTED_W = PRODUCT_W + 20;
  localparam int unsigned SHIFT_BASE = 14;
  localparam int unsigned SPLIT_W = 15;
  localparam int unsigned PART_W = FACTOR_W - SPLIT_W + SCALED_W + 1;
  localparam int unsigned SUM_W = FACTOR_W + SCALED_W + 4;
  localparam int unsigned SAMPLE_SHIFT = FACTOR_FRAC + SCALED_FRAC - SAMPLE_FRAC;
  localparam int unsigned EQ_SHIFT = SCALED_FRAC - EQ_FRAC;
  localparam int unsigned PAIRS = 4;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [SHIFTED_W-1:0] shifted_t;
  typedef logic signed [SPLIT_W:0] half_t;
  typedef logic signed [PART_W-1:0] part_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  // real products of conj(V_ka) xs_k, in the order re.re, im.im, re.im, im.re
  typedef part_t [PAIRS-1:0] parts_t;

  typedef struct packed {
    logic valid;
    logic marker;
    logic whiten;
    logic lin_payload;
    logic last;
    logic slot;
    item_hdr_t hdr;
    subcarrier_t sample;
    logic [LAYERS_MAX-1:0] present;
  } tag_t;

  tag_t tag_q[STAGES];
  idft_cplx_t [LAYERS_MAX-1:0] z_s0_q;
  idft_exp_t [LAYERS_MAX-1:0] exp_s0_q;
  product_t [LAYERS_MAX-1:0][1:0] product_s1_q;
  idft_exp_t [LAYERS_MAX-1:0] exp_s1_q;
  scaled_cplx_t [LAYERS_MAX-1:0] scaled_s2_q;
  parts_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0] high_s3_q;
  parts_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0] low_s4_q;
  sum_t [LAYERS_MAX-1:0][1:0] sum_s5_q;
  sample_cplx_t [LAYERS_MAX-1:0] white_s6_q;
  eq_cplx_t [LAYERS_MAX-1:0] eq_s3_q;
  eq_cplx_t [LAYERS_MAX-1:0] eq_s4_q;
  eq_cplx_t [LAYERS_MAX-1:0] eq_s5_q;
  eq_cplx_t [LAYERS_MAX-1:0] eq_s6_q;
  logic [LAYERS_MAX-1:0] in_present;

  // load enables of the per-layer registers
  logic [LAYERS_MAX-1:0] z_load;
  logic [LAYERS_MAX-1:0] product_load;
  logic [LAYERS_MAX-1:0] scaled_load;
  logic [LAYERS_MAX-1:0] high_load;
  logic [LAYERS_MAX-1:0] low_load;
  logic [LAYERS_MAX-1:0] sum_load;
  logic [LAYERS_MAX-1:0] white_load;
  logic [LAYERS_MAX-1:0] eq_s3_load;
  logic [LAYERS_MAX-1:0] eq_s4_load;
  logic [LAYERS_MAX-1:0] eq_s5_load;
  logic [LAYERS_MAX-1:0] eq_s6_load;
  logic low_half;
  logic half_slot;
  half_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0] half_re;
  half_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0] half_im;
  parts_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0] half_products;

  function automatic logic signed [SAMPLE_W-1:0] sat_sample(sum_t value);
    sum_t limit;
    limit = sum_t'((1 << (SAMPLE_W - 1)) - 1);
    if (value > limit) begin
      return SAMPLE_W'(limit);
    end
    if (value < -limit) begin
      return SAMPLE_W'(-limit);
    end
    return SAMPLE_W'(value);
  endfunction

  function automatic scaled_t sat_scaled(shifted_t value);
    shifted_t limit;
    limit = shifted_t'((1 << (SCALED_W - 1)) - 1);
    if (value > limit) begin
      return scaled_t'(limit);
    end
    if (value < -limit) begin
      return scaled_t'(-limit);
    end
    return scaled_t'(value);
  endfunction

  function automatic eq_t round_eq(scaled_t value);
    logic signed [SCALED_W:0] rounded;
    rounded = ((SCALED_W + 1)'(value) + (SCALED_W + 1)'(1 << (EQ_SHIFT - 1))) >>> EQ_SHIFT;
    if (rounded > (SCALED_W + 1)'((1 << (EQ_W - 1)) - 1)) begin
      return eq_t'((1 << (EQ_W - 1)) - 1);
    end
    if (rounded < -(SCALED_W + 1)'((1 << (EQ_W - 1)) - 1)) begin
      return eq_t'(-((1 << (EQ_W - 1)) - 1));
    end
    return eq_t'(rounded);
  endfunction

  // z 2^(E - 14) / sqrt(M) with 16 fraction bits
  function automatic scaled_t scale_component(product_t product, idft_exp_t exponent,
                                              logic signed [ARITH_EXP_W-1:0] root_exp);
    int shift;
    shifted_t value;
    shift = int'(SHIFT_BASE) + int'(root_exp) - int'(exponent);
    value = shifted_t'(product);
    if (shift > 0) begin
      value = (value + (shifted_t'(1) <<< (shift - 1))) >>> shift;
    end else if (shift < 0) begin
      value = value <<< (-shift);
    end
    return sat_scaled(value);
  endfunction

  function automatic factor_cplx_t factor_entry(
      factor_t [LAYERS_MAX-1:0] v_diag, factor_cplx_t [OFF_DIAG_MAX-1:0] v_off, int row, int col);
    factor_cplx_t value;
    value = '0;
    if (row == col) begin
      value.re = v_diag[row];
    end else if (row < col) begin
      value = v_off[off_index(row, col)];
    end
    return value;
  endfunction

  always_comb begin
    for (int l = 0; l < LAYERS_MAX; l++) begin
      in_present[l] = !in_item.hdr.marker && (l < NUM_LAYERS) && (l < int'(in_layers));
    end
  end

  // item tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      tag_q[0].valid <= in_valid;
      if (in_valid) begin
        tag_q[0].marker <= in_item.hdr.marker;
        tag_q[0].whiten <= !in_item.hdr.marker && in_whiten;
        tag_q[0].lin_payload <= !in_item.hdr.marker && in_lin_payload;
        tag_q[0].last <= !in_item.hdr.marker && in_item.hdr.symbol_last;
        tag_q[0].slot <= in_slot;
        tag_q[0].hdr <= in_item.hdr;
        tag_q[0].sample <= in_item.sample;
        tag_q[0].present <= in_present;
      end
      for (int stage = 1; stage < STAGES; stage++) begin
        tag_q[stage].valid <= tag_q[stage-1].valid;
        if (tag_q[stage-1].valid) begin
          tag_q[stage].marker <= tag_q[stage-1].marker;
          tag_q[stage].whiten <= tag_q[stage-1].whiten;
          tag_q[stage].lin_payload <= tag_q[stage-1].lin_payload;
          tag_q[stage].last <= tag_q[stage-1].last;
          tag_q[stage].slot <= tag_q[stage-1].slot;
          tag_q[stage].hdr <= tag_q[stage-1].hdr;
          tag_q[stage].sample <= tag_q[stage-1].sample;
          tag_q[stage].present <= tag_q[stage-1].present;
        end
      end
    end
  end

  // lanes of the item in each stage
  always_comb begin
    for (int l = 0; l < LAYERS_MAX; l++) begin
      z_load[l] = in_valid && in_present[l];
      product_load[l] = tag_q[0].valid && tag_q[0].present[l];
      scaled_load[l] = tag_q[1].valid && tag_q[1].present[l];
      high_load[l] = tag_q[2].valid && tag_q[2].whiten && tag_q[2].present[l];
      low_load[l] = tag_q[3].valid && tag_q[3].whiten && tag_q[3].present[l];
      sum_load[l] = tag_q[4].valid && tag_q[4].whiten && tag_q[4].present[l];
      white_load[l] = tag_q[5].valid && tag_q[5].whiten && tag_q[5].present[l];
      eq_s3_load[l] = tag_q[2].valid && tag_q[2].lin_payload && tag_q[2].present[l];
      eq_s4_load[l] = tag_q[3].valid && tag_q[3].lin_payload && tag_q[3].present[l];
      eq_s5_load[l] = tag_q[4].valid && tag_q[4].lin_payload && tag_q[4].present[l];
      eq_s6_load[l] = tag_q[5].valid && tag_q[5].lin_payload && tag_q[5].present[l];
    end
  end

  always_comb begin
    inflight = '0;
    for (int stage = 0; stage < STAGES; stage++) begin
      inflight = inflight + INFLIGHT_W'(tag_q[stage].valid);
    end
  end

  // time samples of present layers
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (z_load[l]) begin
        z_s0_q[l]   <= in_item.z[l];
        exp_s0_q[l] <= in_item.exponent[l];
      end
    end
  end

  // multiply by the mantissa of 1/sqrt(M)
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (product_load[l]) begin
        product_t root;
        root = product_t'({1'b0, slot[tag_q[0].slot].root_mant});
        product_s1_q[l][0] <= root * product_t'(z_s0_q[l].re);
        product_s1_q[l][1] <= root * product_t'(z_s0_q[l].im);
        exp_s1_q[l] <= exp_s0_q[l];
      end
    end
  end

  // apply the exponents and round to the scaled format
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (scaled_load[l]) begin
        scaled_s2_q[l].re <= scale_component(
            product_s1_q[l][0], exp_s1_q[l], slot[tag_q[1].slot].root_exp
        );
        scaled_s2_q[l].im <= scale_component(
            product_s1_q[l][1], exp_s1_q[l], slot[tag_q[1].slot].root_exp
        );
      end
    end
  end

  // Split every factor entry into a high and a low half, so that each
  // multiplier stays near 16 x 20 bits. A whitened sample takes two cycles,
  // so one set of multipliers forms the high products while the sample is
  // in stage 2 and the low ones a cycle later.
  assign low_half  = tag_q[3].valid && tag_q[3].whiten;
  assign half_slot = low_half ? tag_q[3].slot : tag_q[2].slot;

  always_comb begin
    for (int row = 0; row < LAYERS_MAX; row++) begin
      for (int col = 0; col < LAYERS_MAX; col++) begin
        factor_cplx_t factor;
        factor = factor_entry(slot[half_slot].v_diag, slot[half_slot].v_off, col, row);
        if (low_half) begin
          half_re[row][col] = half_t'({1'b0, factor.re[SPLIT_W-1:0]});
          half_im[row][col] = half_t'({1'b0, factor.im[SPLIT_W-1:0]});
        end else begin
          half_re[row][col] = half_t'($signed(factor.re[FACTOR_W-1:SPLIT_W]));
          half_im[row][col] = half_t'($signed(factor.im[FACTOR_W-1:SPLIT_W]));
        end
      end
    end
  end

  always_comb begin
    for (int row = 0; row < LAYERS_MAX; row++) begin
      for (int col = 0; col < LAYERS_MAX; col++) begin
        half_products[row][col][0] = half_re[row][col] * scaled_s2_q[col].re;
        half_products[row][col][1] = half_im[row][col] * scaled_s2_q[col].im;
        half_products[row][col][2] = half_re[row][col] * scaled_s2_q[col].im;
        half_products[row][col][3] = half_im[row][col] * scaled_s2_q[col].re;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int row = 0; row < NUM_LAYERS; row++) begin
      for (int col = 0; col <= row; col++) begin
        if (high_load[row]) begin
          high_s3_q[row][col] <= half_products[row][col];
        end
        if (low_load[row]) begin
          low_s4_q[row][col] <= half_products[row][col];
        end
      end
    end
  end

  // sum the products of every row of V^H xs
  always_ff @(posedge clk) begin
    for (int row = 0; row < NUM_LAYERS; row++) begin
      if (sum_load[row]) begin
        sum_t real_sum;
        sum_t imag_sum;
        sum_t product  [PAIRS];
        real_sum = '0;
        imag_sum = '0;
        for (int col = 0; col <= row; col++) begin
          for (int p = 0; p < PAIRS; p++) begin
            product[p] = (sum_t'(high_s3_q[row][col][p]) <<< SPLIT_W) + sum_t'(low_s4_q[row][col][p]);
          end
          real_sum = real_sum + product[0] + product[1];
          imag_sum = imag_sum + product[2] - product[3];
        end
        sum_s5_q[row][0] <= real_sum;
        sum_s5_q[row][1] <= imag_sum;
      end
    end
  end

  // round to the sample format
  always_ff @(posedge clk) begin
    for (int row = 0; row < NUM_LAYERS; row++) begin
      if (white_load[row]) begin
        white_s6_q[row].re <= sat_sample(
            (sum_s5_q[row][0] + sum_t'(1 << (SAMPLE_SHIFT - 1))) >>> SAMPLE_SHIFT
        );
        white_s6_q[row].im <= sat_sample(
            (sum_s5_q[row][1] + sum_t'(1 << (SAMPLE_SHIFT - 1))) >>> SAMPLE_SHIFT
        );
      end
    end
  end

  // linear estimate for aly_lin
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (eq_s3_load[l]) begin
        eq_s3_q[l].re <= round_eq(scaled_s2_q[l].re);
        eq_s3_q[l].im <= round_eq(scaled_s2_q[l].im);
      end
      if (eq_s4_load[l]) begin
        eq_s4_q[l] <= eq_s3_q[l];
      end
      if (eq_s5_load[l]) begin
        eq_s5_q[l] <= eq_s4_q[l];
      end
      if (eq_s6_load[l]) begin
        eq_s6_q[l] <= eq_s5_q[l];
      end
    end
  end

  // output items
  always_comb begin
    logic tail_slot;
    tail_slot = tag_q[STAGES-1].slot;
    out_re_item = '0;
    out_re_item.hdr = tag_q[STAGES-1].hdr;
    out_re_item.subcarrier = tag_q[STAGES-1].sample;
    out_lin_item = '0;
    out_lin_item.hdr = tag_q[STAGES-1].hdr;
    out_lin_item.subcarrier = tag_q[STAGES-1].sample;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (tag_q[STAGES-1].whiten && tag_q[STAGES-1].present[l]) begin
        out_re_item.y[l] = white_s6_q[l];
      end
      if (tag_q[STAGES-1].lin_payload && tag_q[STAGES-1].present[l]) begin
        out_lin_item.x_eq[l] = eq_s6_q[l];
        out_lin_item.bias[l] = slot[tail_slot].bias[l];
        out_lin_item.gain[l] = slot[tail_slot].gain[l];
      end
    end
  end

  assign out_valid = tag_q[STAGES-1].valid;
  assign slot_release = tag_q[STAGES-1].valid && tag_q[STAGES-1].last;
  assign slot_release_index = tag_q[STAGES-1].slot;

endmodule
