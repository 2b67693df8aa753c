// Gram matrix of a channel group

module aly_mmse_gram
  import aly_pkg::*;
  import aly_mmse_pkg::*;
#(
    parameter int unsigned NUM_LAYERS   = LAYERS_MAX,
    parameter int unsigned NUM_ANTENNAS = ANTENNAS_MAX
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            column_accept,
    input  layer_t                                          column_layer,
    input  logic                                            column_last,
    input  sample_cplx_t [ANTENNAS_MAX-1:0]                 column_h,
    output logic         [             1:0]                 issue_left,
    output logic                                            final_issue,
    output columns_t                                        columns,
    output logic                                            start,
    output layer_count_t                                    matrix_layers,
    output gram_cplx_t   [  LAYERS_MAX-1:0][LAYERS_MAX-1:0] matrix
);

  localparam int unsigned UNITS = 2;
  localparam int unsigned PARTIALS = 4;
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  localparam int unsigned PARTIAL_W = PRODUCT_W + 3;
  localparam int unsigned UNIT_PRODUCTS = 4 * NUM_ANTENNAS;

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [PARTIAL_W-1:0] partial_t;

  typedef struct packed {
    logic   valid;
    logic   last;
    layer_t row;
    layer_t col;
  } tag_t;

  sample_cplx_t [LAYERS_MAX-1:0][ANTENNAS_MAX-1:0] column_q;
  logic [1:0] issue_left_q;
  logic issue_phase_q;
  layer_t issue_col_q;
  logic issue_last_q;
  layer_count_t group_layers_q;

  tag_t [UNITS-1:0] issue_tag;
  tag_t [UNITS-1:0] tag_s1_q;
  tag_t [UNITS-1:0] tag_s2_q;
  product_t [UNITS-1:0][ANTENNAS_MAX-1:0][3:0] product_s1_q;
  partial_t [UNITS-1:0][1:0][PARTIALS-1:0] partial_s2_q;
  gram_cplx_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0] gram_q;
  logic capture_q;
  logic start_q;
  layer_count_t matrix_layers_q;
  logic [LAYERS_MAX-1:0] matrix_load;
  logic [UNITS-1:0][UNIT_PRODUCTS-1:0][SAMPLE_W-1:0] product_left;
  logic [UNITS-1:0][UNIT_PRODUCTS-1:0][SAMPLE_W-1:0] product_right;
  logic [UNITS-1:0][UNIT_PRODUCTS-1:0][PRODUCT_W-1:0] product_array_q;

  // columns of the current group, antennas of the build only
  always_ff @(posedge clk) begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      if (column_accept && column_layer == layer_t'(layer)) begin
        for (int ant = 0; ant < NUM_ANTENNAS; ant++) begin
          column_q[layer][ant] <= column_h[ant];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (column_accept && column_last) begin
      group_layers_q <= layer_count_t'(column_layer) + 1'b1;
    end
  end

  // issue the inner products of a new column, two per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_left_q  <= '0;
      issue_phase_q <= 1'b0;
      issue_col_q   <= '0;
      issue_last_q  <= 1'b0;
    end else if (column_accept) begin
      issue_left_q  <= 2'(column_layer >> 1) + 2'd1;
      issue_phase_q <= 1'b0;
      issue_col_q   <= column_layer;
      issue_last_q  <= column_last;
    end else if (issue_left_q != '0) begin
      issue_left_q  <= issue_left_q - 1'b1;
      issue_phase_q <= 1'b1;
    end
  end

  assign issue_left  = issue_left_q;
  assign final_issue = (issue_left_q == 2'd1) && issue_last_q;

  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      issue_tag[unit].row   = layer_t'(2 * int'(issue_phase_q) + unit);
      issue_tag[unit].col   = issue_col_q;
      issue_tag[unit].valid = (issue_left_q != '0) && (issue_tag[unit].row <= issue_col_q);
      issue_tag[unit].last  = final_issue;
    end
  end

  // multiply
  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      for (int ant = 0; ant < NUM_ANTENNAS; ant++) begin
        sample_cplx_t row;
        sample_cplx_t col;
        row = column_q[issue_tag[unit].row][ant];
        col = column_q[issue_col_q][ant];
        product_left[unit][4*ant+:4] = {row.im, row.re, row.im, row.re};
        product_right[unit][4*ant+:4] = {col.re, col.im, col.im, col.re};
      end
    end
  end

  // The product arrays are modules of their own, so that synthesis keeps
  // them as hierarchy and maps each apart from the sums.
  for (genvar unit = 0; unit < UNITS; unit++) begin : g_unit
    aly_mmse_products #(
        .COUNT  (UNIT_PRODUCTS),
        .LEFT_W (SAMPLE_W),
        .RIGHT_W(SAMPLE_W)
    ) u_products (
        .clk      (clk),
        .load     ({UNIT_PRODUCTS{issue_tag[unit].valid}}),
        .left     (product_left[unit]),
        .right    (product_right[unit]),
        .product_q(product_array_q[unit])
    );
  end

  always_comb begin
    product_s1_q = '0;
    for (int unit = 0; unit < UNITS; unit++) begin
      for (int ant = 0; ant < NUM_ANTENNAS; ant++) begin
        for (int part = 0; part < 4; part++) begin
          product_s1_q[unit][ant][part] = product_t'(product_array_q[unit][4*ant+part]);
        end
      end
    end
  end

  // reduce to four partial sums
  always_ff @(posedge clk) begin
    for (int unit = 0; unit < UNITS; unit++) begin
      if (tag_s1_q[unit].valid) begin
        for (int part = 0; part < PARTIALS; part++) begin
          partial_t sum_re;
          partial_t sum_im;
          sum_re = '0;
          sum_im = '0;
          for (int ant = part; ant < NUM_ANTENNAS; ant += PARTIALS) begin
            sum_re = sum_re + partial_t'(product_s1_q[unit][ant][0])
                + partial_t'(product_s1_q[unit][ant][1]);
            sum_im = sum_im + partial_t'(product_s1_q[unit][ant][2])
                - partial_t'(product_s1_q[unit][ant][3]);
          end
          partial_s2_q[unit][0][part] <= sum_re;
          partial_s2_q[unit][1][part] <= sum_im;
        end
      end
    end
  end

  // finish the entry, adding the identity on the diagonal
  always_ff @(posedge clk) begin
    for (int unit = 0; unit < UNITS; unit++) begin
      if (tag_s2_q[unit].valid) begin
        gram_t sum_re;
        gram_t sum_im;
        sum_re = (tag_s2_q[unit].row == tag_s2_q[unit].col) ? gram_t'(GRAM_ONE) : '0;
        sum_im = '0;
        for (int part = 0; part < PARTIALS; part++) begin
          sum_re = sum_re + gram_t'(partial_s2_q[unit][0][part]);
          sum_im = sum_im + gram_t'(partial_s2_q[unit][1][part]);
        end
        gram_q[tag_s2_q[unit].row][tag_s2_q[unit].col].re <= sum_re;
        gram_q[tag_s2_q[unit].row][tag_s2_q[unit].col].im <= sum_im;
      end
    end
  end

  // unit tags and the capture token
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_s1_q  <= '0;
      tag_s2_q  <= '0;
      capture_q <= 1'b0;
      start_q   <= 1'b0;
    end else begin
      tag_s1_q  <= issue_tag;
      tag_s2_q  <= tag_s1_q;
      capture_q <= tag_s2_q[0].valid && tag_s2_q[0].last;
      start_q   <= capture_q;
    end
  end

  // Capture the finished matrix and its layer count. The Cholesky steps
  // never read a column of an absent layer, so those columns keep their
  // old values.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      matrix_layers_q <= '0;
    end else if (capture_q) begin
      matrix_layers_q <= group_layers_q;
    end
  end

  always_comb begin
    matrix_load = '0;
    for (int j = 0; j < NUM_LAYERS; j++) begin
      matrix_load[j] = capture_q && (j < int'(group_layers_q));
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_LAYERS; i++) begin
      for (int j = i; j < NUM_LAYERS; j++) begin
        if (matrix_load[j]) begin
          matrix[i][j] <= gram_q[i][j];
        end
      end
    end
  end

  assign start = start_q;
  assign matrix_layers = matrix_layers_q;

  // columns for the weight stage, absent layers zero
  always_comb begin
    columns = '0;
    columns.layers = group_layers_q;
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      for (int ant = 0; ant < NUM_ANTENNAS; ant++) begin
        if (layer < int'(group_layers_q)) begin
          columns.h[layer][ant] = column_q[layer][ant];
        end
      end
    end
  end

endmodule
