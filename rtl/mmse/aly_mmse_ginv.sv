// Group inverse of a DFT-spread group

module aly_mmse_ginv
  import aly_pkg::*;
  import aly_mmse_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            start,
    input  layer_count_t                                    start_layers,
    input  vinv_cplx_t   [  LAYERS_MAX-1:0][LAYERS_MAX-1:0] vinv,
    input  logic         [  LAYERS_MAX-1:0][    DIAG_W-1:0] diag,
    input  layer_count_t                                    layers,
    output logic                                            push,
    output ginv_diag_t   [  LAYERS_MAX-1:0]                 ginv_diag,
    output ginv_cplx_t   [OFF_DIAG_MAX-1:0]                 ginv_off
);

  localparam int unsigned LATENCY = finish_latency(NUM_LAYERS);
  // A finish stage longer than the minimum starts the schedule as much
  // later, so that the next group overwrites no entry before the push. The
  // inverse factor and the layer count hold long enough for a shift of one.
  localparam int unsigned SHIFT = LATENCY - FINISH_LATENCY_MIN;
  localparam int unsigned LANES = 2;
  localparam int unsigned TERMS = (NUM_LAYERS + 1) * NUM_LAYERS * (NUM_LAYERS - 1) / 6;
  localparam int unsigned CYCLES = (TERMS + LANES - 1) / LANES;
  localparam int unsigned PRODUCT_W = 2 * VINV_W;
  localparam int unsigned TERM_W = PRODUCT_W + 1 - GINV_FRAC;
  localparam int unsigned SUM_W = TERM_W + 2;
  localparam logic [DIAG_W-1:0] DIAG_ONE = DIAG_W'(1) << GINV_FRAC;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [PRODUCT_W:0] product_sum_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  typedef struct packed {
    term_t re;
    term_t im;
  } term_cplx_t;

  typedef struct packed {
    sum_t re;
    sum_t im;
  } sum_cplx_t;

  logic [LATENCY:1] phase_q;
  layer_count_t group_layers_q;
  logic [CYCLES-1:0][LANES-1:0] term_valid;
  logic [CYCLES-1:0] select;
  logic [CYCLES-1:0] round_phase;
  logic [CYCLES-1:0] add_phase;
  product_t [LANES-1:0][3:0] product_q;
  term_cplx_t [LANES-1:0] term_q;
  sum_cplx_t [OFF_DIAG_MAX-1:0] sum_q;
  sum_cplx_t [OFF_DIAG_MAX-1:0] sum_next;
  logic [OFF_DIAG_MAX-1:0] sum_load;
  logic [4*LANES-1:0] product_load;
  logic [4*LANES-1:0][VINV_W-1:0] product_left;
  logic [4*LANES-1:0][VINV_W-1:0] product_right;
  logic [4*LANES-1:0][PRODUCT_W-1:0] product_array_q;

  // Term t of the products V_ik conj(V_jk), i < j <= k. The terms run in
  // rounds of k - j, and within a round in the order of (i, j), so the two
  // terms of a cycle always belong to different entries and each entry
  // takes one add per cycle.
  function automatic int unsigned term_field(int unsigned term, int unsigned field);
    int unsigned count;
    count = 0;
    for (int unsigned offset = 0; offset < NUM_LAYERS; offset++) begin
      for (int unsigned i = 0; i < NUM_LAYERS; i++) begin
        for (int unsigned j = i + 1; j + offset < NUM_LAYERS; j++) begin
          if (count == term) begin
            return (field == 0) ? i : (field == 1) ? j : j + offset;
          end
          count++;
        end
      end
    end
    return 0;
  endfunction

  function automatic ginv_off_t saturate_off(sum_t value);
    if (value > sum_t'({1'b0, {(GINV_OFF_W - 1) {1'b1}}})) begin
      return {1'b0, {(GINV_OFF_W - 1) {1'b1}}};
    end
    if (value < -sum_t'({1'b0, {(GINV_OFF_W - 1) {1'b1}}})) begin
      return {1'b1, {(GINV_OFF_W - 2) {1'b0}}, 1'b1};
    end
    return ginv_off_t'(value);
  endfunction

  // schedule from the start of the group
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else begin
      phase_q <= {phase_q[LATENCY-1:1], start};
    end
  end

  assign push = phase_q[LATENCY];

  always_comb begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      select[cycle] = (cycle + SHIFT == 0) ? start : phase_q[cycle+SHIFT];
      round_phase[cycle] = phase_q[cycle+SHIFT+1];
      add_phase[cycle] = phase_q[cycle+SHIFT+2];
    end
  end

  // Terms with a column at or beyond the group's layers are zero and skip
  // every stage.
  always_ff @(posedge clk) begin
    if (select[0]) begin
      group_layers_q <= start_layers;
    end
  end

  always_comb begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        if (LANES * cycle + lane >= TERMS) begin
          term_valid[cycle][lane] = 1'b0;
        end else if (cycle == 0) begin
          term_valid[cycle][lane] = term_field(LANES * cycle + lane, 2) < int'(start_layers);
        end else begin
          term_valid[cycle][lane] = term_field(LANES * cycle + lane, 2) < int'(group_layers_q);
        end
      end
    end
  end

  // multiply two terms per cycle while the inverse factor is held
  always_comb begin
    product_load  = '0;
    product_left  = '0;
    product_right = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        vinv_cplx_t left;
        vinv_cplx_t right;
        left  = vinv[term_field(LANES*cycle+lane, 0)][term_field(LANES*cycle+lane, 2)];
        right = vinv[term_field(LANES*cycle+lane, 1)][term_field(LANES*cycle+lane, 2)];
        if (select[cycle] && term_valid[cycle][lane]) begin
          product_load[4*lane+:4]  = '1;
          product_left[4*lane+:4]  = {left.re, left.im, left.im, left.re};
          product_right[4*lane+:4] = {right.im, right.re, right.im, right.re};
        end
      end
    end
  end

  // The product array is a module of its own, so that synthesis keeps it
  // as hierarchy and maps it apart from the sums.
  aly_mmse_products #(
      .COUNT  (4 * LANES),
      .LEFT_W (VINV_W),
      .RIGHT_W(VINV_W)
  ) u_products (
      .clk      (clk),
      .load     (product_load),
      .left     (product_left),
      .right    (product_right),
      .product_q(product_array_q)
  );

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int part = 0; part < 4; part++) begin
        product_q[lane][part] = product_t'(product_array_q[4*lane+part]);
      end
    end
  end

  // round each component of the conjugate product once
  always_ff @(posedge clk) begin
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (round_phase[cycle]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (LANES * cycle + lane < TERMS && term_field(
                  LANES * cycle + lane, 2
              ) < int'(group_layers_q)) begin
            term_q[lane].re <= term_t'((product_sum_t'(product_q[lane][0])
                + product_sum_t'(product_q[lane][1])
                + product_sum_t'(1 << (GINV_FRAC - 1))) >>> GINV_FRAC);
            term_q[lane].im <= term_t'((product_sum_t'(product_q[lane][2])
                - product_sum_t'(product_q[lane][3])
                + product_sum_t'(1 << (GINV_FRAC - 1))) >>> GINV_FRAC);
          end
        end
      end
    end
  end

  // add each term into its entry, the first term of an entry replacing it
  always_comb begin
    int unsigned entry;
    entry = 0;
    sum_next = sum_q;
    sum_load = '0;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if (add_phase[cycle]) begin
        for (int lane = 0; lane < LANES; lane++) begin
          if (LANES * cycle + lane < TERMS && term_field(
                  LANES * cycle + lane, 2
              ) < int'(group_layers_q)) begin
            entry =
                off_index(term_field(LANES * cycle + lane, 0), term_field(LANES * cycle + lane, 1));
            if (term_field(LANES * cycle + lane, 2) == term_field(LANES * cycle + lane, 1)) begin
              sum_next[entry] = '0;
            end
            sum_next[entry].re = sum_next[entry].re + sum_t'(term_q[lane].re);
            sum_next[entry].im = sum_next[entry].im + sum_t'(term_q[lane].im);
            sum_load[entry] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < OFF_DIAG_MAX; entry++) begin
      if (sum_load[entry]) begin
        sum_q[entry] <= sum_next[entry];
      end
    end
  end

  // saturate and clear the lanes beyond the group's layers
  always_comb begin
    ginv_diag = '0;
    ginv_off  = '0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (l < int'(layers)) begin
        ginv_diag[l] = (diag[l] >= DIAG_ONE) ? ginv_diag_t'(DIAG_ONE) : ginv_diag_t'(diag[l]);
      end
    end
    for (int i = 0; i < NUM_LAYERS; i++) begin
      for (int j = i + 1; j < NUM_LAYERS; j++) begin
        if (j < int'(layers)) begin
          ginv_off[off_index(i, j)].re = saturate_off(sum_q[off_index(i, j)].re);
          ginv_off[off_index(i, j)].im = saturate_off(sum_q[off_index(i, j)].im);
        end
      end
    end
  end

endmodule
