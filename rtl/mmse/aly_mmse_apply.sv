// Equalize resource elements

module aly_mmse_apply
  import aly_pkg::*;
  import aly_mmse_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned NUM_ANTENNAS = ANTENNAS_MAX,
    localparam int unsigned STAGES = 7,
    localparam int unsigned COUNT_W = $clog2(STAGES + 1)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              accept,
    input  logic                                              accept_data,
    input  logic                                              accept_first,
    input  item_hdr_t                                         in_hdr,
    input  subcarrier_t                                       in_subcarrier,
    input  sample_cplx_t   [ANTENNAS_MAX-1:0]                 in_y,
    input  weight_cplx_t   [ANTENNAS_MAX-1:0][LAYERS_MAX-1:0] group_weight,
    input  group_context_t                                    group_context,
    output logic                                              out_valid,
    output eq_item_t                                          out_item,
    output logic           [     COUNT_W-1:0]                 inflight,
    output logic                                              slot_free
);

  localparam int unsigned PARTIALS = 4;
  localparam int unsigned HALF = NUM_ANTENNAS / 2;
  localparam int unsigned PRODUCT_W = WEIGHT_W + SAMPLE_W;
  localparam int unsigned PARTIAL_W = PRODUCT_W + 3;
  localparam int unsigned PROJ_SHIFT = WEIGHT_FRAC + SAMPLE_FRAC - PROJ_FRAC;
  localparam int unsigned EQ_PRODUCT_W = VINV_W + PROJ_W;
  localparam int unsigned EQ_TERM_W = EQ_PRODUCT_W + 1;
  localparam int unsigned EQ_SUM_W = EQ_TERM_W + 2;
  localparam int unsigned EQ_SHIFT = VINV_FRAC + PROJ_FRAC - EQ_FRAC;
  localparam int unsigned PROJECTION_PRODUCTS = 4 * HALF;
  localparam int unsigned EQ_PRODUCTS = 2 * NUM_LAYERS * (NUM_LAYERS + 1);

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [PARTIAL_W-1:0] partial_t;
  typedef logic signed [EQ_PRODUCT_W-1:0] eq_product_t;
  typedef logic signed [EQ_TERM_W-1:0] eq_term_t;
  typedef logic signed [EQ_SUM_W-1:0] eq_sum_t;

  typedef struct packed {
    logic valid;
    logic data;
    logic first;
    item_hdr_t hdr;
    subcarrier_t subcarrier;
  } tag_t;

  tag_t tag_q[STAGES];
  sample_cplx_t [ANTENNAS_MAX-1:0] y_s0_q;
  weight_cplx_t [ANTENNAS_MAX-1:0][LAYERS_MAX-1:0] weight_q;
  group_context_t context_s0_q;
  group_context_t context_s2_q;
  group_context_t context_s4_q;
  bias_t [LAYERS_MAX-1:0] bias_s6_q;
  gain_t [LAYERS_MAX-1:0] gain_s6_q;
  layer_count_t layers_s6_q;
  logic accept_q;
  logic product_half;
  product_t [LAYERS_MAX-1:0][ANTENNAS_MAX/2-1:0][3:0] product_s1_q;
  partial_t [LAYERS_MAX-1:0][1:0][PARTIALS-1:0] partial_s2_q;
  partial_t [LAYERS_MAX-1:0][1:0][PARTIALS-1:0] partial_s3_q;
  proj_cplx_t [LAYERS_MAX-1:0] proj_s4_q;
  eq_product_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0][3:0] eq_product_s5_q;
  eq_term_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0][1:0] eq_term_s6_q;

  logic [NUM_LAYERS-1:0] product_load;
  logic [NUM_LAYERS-1:0][PROJECTION_PRODUCTS-1:0][WEIGHT_W-1:0] product_weight;
  logic [NUM_LAYERS-1:0][PROJECTION_PRODUCTS-1:0][SAMPLE_W-1:0] product_sample;
  logic [NUM_LAYERS-1:0][PROJECTION_PRODUCTS-1:0][PRODUCT_W-1:0] product_array_q;
  logic [EQ_PRODUCTS-1:0] eq_load;
  logic [EQ_PRODUCTS-1:0][VINV_W-1:0] eq_left;
  logic [EQ_PRODUCTS-1:0][PROJ_W-1:0] eq_right;
  logic [EQ_PRODUCTS-1:0][EQ_PRODUCT_W-1:0] eq_array_q;

  // position of entry (row, col) in the upper triangle of the build's layers
  function automatic int unsigned row_entry(int unsigned row, int unsigned col);
    return row * NUM_LAYERS - row * (row - 1) / 2 + col - row;
  endfunction

  function automatic proj_t round_proj(partial_t sum);
    partial_t rounded;
    rounded = (sum + partial_t'(1 << (PROJ_SHIFT - 1))) >>> PROJ_SHIFT;
    if (rounded > partial_t'({1'b0, {(PROJ_W - 1) {1'b1}}})) begin
      return {1'b0, {(PROJ_W - 1) {1'b1}}};
    end
    if (rounded < -partial_t'({1'b0, {(PROJ_W - 1) {1'b1}}})) begin
      return {1'b1, {(PROJ_W - 2) {1'b0}}, 1'b1};
    end
    return proj_t'(rounded);
  endfunction

  function automatic eq_t round_eq(eq_sum_t sum);
    eq_sum_t shifted;
    shifted = sum >>> EQ_SHIFT;
    if (shifted > eq_sum_t'({1'b0, {(EQ_W - 1) {1'b1}}})) begin
      return {1'b0, {(EQ_W - 1) {1'b1}}};
    end
    if (shifted < -eq_sum_t'({1'b0, {(EQ_W - 1) {1'b1}}})) begin
      return {1'b1, {(EQ_W - 2) {1'b0}}, 1'b1};
    end
    return eq_t'(shifted);
  endfunction

  // item tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      tag_q[0].valid <= accept;
      for (int stage = 1; stage < STAGES; stage++) begin
        tag_q[stage].valid <= tag_q[stage-1].valid;
      end
      if (accept) begin
        tag_q[0].data <= accept_data;
        tag_q[0].first <= accept_first;
        tag_q[0].hdr <= in_hdr;
        tag_q[0].subcarrier <= in_subcarrier;
      end
      for (int stage = 1; stage < STAGES; stage++) begin
        if (tag_q[stage-1].valid) begin
          tag_q[stage].data <= tag_q[stage-1].data;
          tag_q[stage].first <= tag_q[stage-1].first;
          tag_q[stage].hdr <= tag_q[stage-1].hdr;
          tag_q[stage].subcarrier <= tag_q[stage-1].subcarrier;
        end
      end
    end
  end

  always_comb begin
    inflight = '0;
    for (int stage = 0; stage < STAGES; stage++) begin
      inflight = inflight + COUNT_W'(tag_q[stage].valid);
    end
  end

  // one item per two cycles, so each product stage serves two halves
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_q <= 1'b0;
    end else begin
      accept_q <= accept;
    end
  end

  assign slot_free = !accept_q;

  // Operands load for the antennas of the build and the layers of the
  // group only. Group registers load once per group.
  always_ff @(posedge clk) begin
    if (accept_data) begin
      for (int ant = 0; ant < NUM_ANTENNAS; ant++) begin
        y_s0_q[ant] <= in_y[ant];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_first) begin
      for (int ant = 0; ant < NUM_ANTENNAS; ant++) begin
        for (int j = 0; j < NUM_LAYERS; j++) begin
          if (j < int'(group_context.layers)) begin
            weight_q[ant][j] <= group_weight[ant][j];
          end
        end
      end
    end
  end

  // A group's context moves with its first RE. Every hop spans at most two
  // stages because groups hold at least two REs.
  always_ff @(posedge clk) begin
    if (accept_first) begin
      context_s0_q.layers <= group_context.layers;
      for (int i = 0; i < NUM_LAYERS; i++) begin
        for (int j = i; j < NUM_LAYERS; j++) begin
          if (j < int'(group_context.layers)) begin
            context_s0_q.v[tri_index(i, j)] <= group_context.v[tri_index(i, j)];
          end
        end
        if (i < int'(group_context.layers)) begin
          context_s0_q.bias[i] <= group_context.bias[i];
          context_s0_q.gain[i] <= group_context.gain[i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_q[1].valid && tag_q[1].first) begin
      context_s2_q.layers <= context_s0_q.layers;
      for (int i = 0; i < NUM_LAYERS; i++) begin
        for (int j = i; j < NUM_LAYERS; j++) begin
          if (j < int'(context_s0_q.layers)) begin
            context_s2_q.v[tri_index(i, j)] <= context_s0_q.v[tri_index(i, j)];
          end
        end
        if (i < int'(context_s0_q.layers)) begin
          context_s2_q.bias[i] <= context_s0_q.bias[i];
          context_s2_q.gain[i] <= context_s0_q.gain[i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_q[3].valid && tag_q[3].first) begin
      context_s4_q.layers <= context_s2_q.layers;
      for (int i = 0; i < NUM_LAYERS; i++) begin
        for (int j = i; j < NUM_LAYERS; j++) begin
          if (j < int'(context_s2_q.layers)) begin
            context_s4_q.v[tri_index(i, j)] <= context_s2_q.v[tri_index(i, j)];
          end
        end
        if (i < int'(context_s2_q.layers)) begin
          context_s4_q.bias[i] <= context_s2_q.bias[i];
          context_s4_q.gain[i] <= context_s2_q.gain[i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tag_q[5].valid && tag_q[5].first) begin
      layers_s6_q <= context_s4_q.layers;
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (l < int'(context_s4_q.layers)) begin
          bias_s6_q[l] <= context_s4_q.bias[l];
          gain_s6_q[l] <= context_s4_q.gain[l];
        end
      end
    end
  end

  // project onto the weights, u = B^H y, antennas of the lower half first
  assign product_half = tag_q[1].valid && tag_q[1].data;

  always_comb begin
    for (int j = 0; j < NUM_LAYERS; j++) begin
      product_load[j] = ((tag_q[0].valid && tag_q[0].data) || product_half)
          && j < int'(context_s0_q.layers);
      for (int k = 0; k < HALF; k++) begin
        weight_cplx_t weight;
        sample_cplx_t sample;
        weight = weight_q[int'(product_half)*HALF+k][j];
        sample = y_s0_q[int'(product_half)*HALF+k];
        product_weight[j][4*k+0] = weight.re;
        product_sample[j][4*k+0] = sample.re;
        product_weight[j][4*k+1] = weight.im;
        product_sample[j][4*k+1] = sample.im;
        product_weight[j][4*k+2] = weight.re;
        product_sample[j][4*k+2] = sample.im;
        product_weight[j][4*k+3] = weight.im;
        product_sample[j][4*k+3] = sample.re;
      end
    end
  end

  // The product arrays are modules of their own, so that synthesis keeps
  // them as hierarchy and maps each apart from the sums.
  for (genvar j = 0; j < NUM_LAYERS; j++) begin : g_projection
    aly_mmse_products #(
        .COUNT  (PROJECTION_PRODUCTS),
        .LEFT_W (WEIGHT_W),
        .RIGHT_W(SAMPLE_W)
    ) u_products (
        .clk      (clk),
        .load     ({PROJECTION_PRODUCTS{product_load[j]}}),
        .left     (product_weight[j]),
        .right    (product_sample[j]),
        .product_q(product_array_q[j])
    );
  end

  always_comb begin
    product_s1_q = '0;
    for (int j = 0; j < NUM_LAYERS; j++) begin
      for (int k = 0; k < HALF; k++) begin
        for (int part = 0; part < 4; part++) begin
          product_s1_q[j][k][part] = product_t'(product_array_q[j][4*k+part]);
        end
      end
    end
  end

  function automatic partial_t [1:0][PARTIALS-1:0] reduce_half(
      product_t [ANTENNAS_MAX/2-1:0][3:0] products, int half);
    partial_t [1:0][PARTIALS-1:0] sums;
    sums = '0;
    for (int k = 0; k < HALF; k++) begin
      int part;
      part = (half * HALF + k) % PARTIALS;
      sums[0][part] = sums[0][part] + partial_t'(products[k][0]) + partial_t'(products[k][1]);
      sums[1][part] = sums[1][part] + partial_t'(products[k][2]) - partial_t'(products[k][3]);
    end
    return sums;
  endfunction

  always_ff @(posedge clk) begin
    for (int j = 0; j < NUM_LAYERS; j++) begin
      if (tag_q[1].valid && tag_q[1].data && j < int'(context_s0_q.layers)) begin
        partial_s2_q[j] <= reduce_half(product_s1_q[j], 0);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < NUM_LAYERS; j++) begin
      if (tag_q[2].valid && tag_q[2].data && j < int'(context_s2_q.layers)) begin
        partial_t [1:0][PARTIALS-1:0] upper;
        upper = reduce_half(product_s1_q[j], 1);
        for (int part = 0; part < PARTIALS; part++) begin
          partial_s3_q[j][0][part] <= partial_s2_q[j][0][part] + upper[0][part];
          partial_s3_q[j][1][part] <= partial_s2_q[j][1][part] + upper[1][part];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int j = 0; j < NUM_LAYERS; j++) begin
      if (tag_q[3].valid && tag_q[3].data && j < int'(context_s2_q.layers)) begin
        partial_t sum_re;
        partial_t sum_im;
        sum_re = '0;
        sum_im = '0;
        for (int part = 0; part < PARTIALS; part++) begin
          sum_re = sum_re + partial_s3_q[j][0][part];
          sum_im = sum_im + partial_s3_q[j][1][part];
        end
        proj_s4_q[j].re <= round_proj(sum_re);
        proj_s4_q[j].im <= round_proj(sum_im);
      end
    end
  end

  // apply the inverse factor, x = V u, one product array per row of V
  always_comb begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      for (int j = l; j < NUM_LAYERS; j++) begin
        vinv_cplx_t  vinv;
        int unsigned base;
        vinv = context_s4_q.v[tri_index(l, j)];
        base = 4 * row_entry(l, j);
        eq_left[base+:4] = {vinv.im, vinv.re, vinv.im, vinv.re};
        eq_right[base+:4] = {proj_s4_q[j].re, proj_s4_q[j].im, proj_s4_q[j].im, proj_s4_q[j].re};
        eq_load[base+:4] = {4{tag_q[4].valid && tag_q[4].data && j < int'(context_s4_q.layers)}};
      end
    end
  end

  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_equalizer
    localparam int unsigned BASE = 4 * row_entry(l, l);
    localparam int unsigned COUNT = 4 * (NUM_LAYERS - l);

    aly_mmse_products #(
        .COUNT  (COUNT),
        .LEFT_W (VINV_W),
        .RIGHT_W(PROJ_W)
    ) u_products (
        .clk      (clk),
        .load     (eq_load[BASE+:COUNT]),
        .left     (eq_left[BASE+:COUNT]),
        .right    (eq_right[BASE+:COUNT]),
        .product_q(eq_array_q[BASE+:COUNT])
    );
  end

  always_comb begin
    eq_product_s5_q = '0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      for (int j = l; j < NUM_LAYERS; j++) begin
        for (int part = 0; part < 4; part++) begin
          eq_product_s5_q[l][j][part] = eq_product_t'(eq_array_q[4*row_entry(l, j)+part]);
        end
      end
    end
  end

  // the rounding constant rides on the diagonal term
  always_ff @(posedge clk) begin
    if (tag_q[5].valid && tag_q[5].data) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        for (int j = l; j < NUM_LAYERS; j++) begin
          if (j < int'(context_s4_q.layers)) begin
            eq_term_t round_const;
            round_const = (j == l) ? eq_term_t'(1 << (EQ_SHIFT - 1)) : '0;
            eq_term_s6_q[l][j][0] <= eq_term_t'(eq_product_s5_q[l][j][0])
              - eq_term_t'(eq_product_s5_q[l][j][1]) + round_const;
            eq_term_s6_q[l][j][1] <= eq_term_t'(eq_product_s5_q[l][j][2])
              + eq_term_t'(eq_product_s5_q[l][j][3]) + round_const;
          end
        end
      end
    end
  end

  // sum, round and saturate; other items carry a zero payload
  always_comb begin
    eq_sum_t sum_re;
    eq_sum_t sum_im;
    out_item = '0;
    sum_re = '0;
    sum_im = '0;
    out_item.hdr = tag_q[STAGES-1].hdr;
    out_item.subcarrier = tag_q[STAGES-1].subcarrier;
    if (tag_q[STAGES-1].data) begin
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (l < int'(layers_s6_q)) begin
          sum_re = '0;
          sum_im = '0;
          for (int j = l; j < NUM_LAYERS; j++) begin
            if (j < int'(layers_s6_q)) begin
              sum_re = sum_re + eq_sum_t'(eq_term_s6_q[l][j][0]);
              sum_im = sum_im + eq_sum_t'(eq_term_s6_q[l][j][1]);
            end
          end
          out_item.x_eq[l].re = round_eq(sum_re);
          out_item.x_eq[l].im = round_eq(sum_im);
          out_item.bias[l] = bias_s6_q[l];
          out_item.gain[l] = gain_s6_q[l];
        end
      end
    end
  end

  assign out_valid = tag_q[STAGES-1].valid;

endmodule
