// aly_kb testbench top

module tb_kb_top
  import aly_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned KBEST_MAX  = K_MAX
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               gate_open,
    output logic               busy,
    // vector in
    input  logic               vector_valid,
    output logic               vector_ready,
    input  logic        [ 2:0] vector_ctx,
    input  logic        [ 1:0] vector_kbest,
    input  logic        [ 2:0] vector_layers,
    input  logic        [ 1:0] vector_mod         [         LAYERS_MAX],
    input  logic signed [19:0] vector_y_re        [         LAYERS_MAX],
    input  logic signed [19:0] vector_y_im        [         LAYERS_MAX],
    input  logic signed [19:0] vector_r_diag      [         LAYERS_MAX],
    input  logic        [17:0] vector_r_diag_inv  [         LAYERS_MAX],
    input  logic signed [19:0] vector_r_off_re    [       OFF_DIAG_MAX],
    input  logic signed [19:0] vector_r_off_im    [       OFF_DIAG_MAX],
    input  logic               vector_seed_valid,
    input  logic signed [ 4:0] vector_seed        [         LEVELS_MAX],
    // list out
    output logic               list_valid,
    input  logic               list_ready,
    output logic        [ 2:0] list_ctx,
    output logic               list_entry_valid   [           LIST_MAX],
    output logic        [23:0] list_entry_distance[           LIST_MAX],
    output logic signed [ 4:0] list_entry_sym     [LIST_MAX*LEVELS_MAX]
);

  kb_vector_t vector;
  kb_list_t   list;

  // pack the vector
  always_comb begin
    vector = '0;
    vector.ctx = vector_ctx;
    vector.kbest = kbest_e'(vector_kbest);
    vector.layers = layer_count_t'(vector_layers);
    for (int i = 0; i < LAYERS_MAX; i++) begin
      vector.mod_sorted[i] = mod_e'(vector_mod[i]);
      vector.y_rot[i].re = vector_y_re[i];
      vector.y_rot[i].im = vector_y_im[i];
      vector.r_diag[i] = vector_r_diag[i];
      vector.r_diag_inv[i] = vector_r_diag_inv[i];
    end
    for (int i = 0; i < OFF_DIAG_MAX; i++) begin
      vector.r_off[i].re = vector_r_off_re[i];
      vector.r_off[i].im = vector_r_off_im[i];
    end
    vector.seed_valid = vector_seed_valid;
    for (int level = 0; level < LEVELS_MAX; level++) begin
      vector.seed[level] = vector_seed[level];
    end
  end

  // unpack the list
  always_comb begin
    list_ctx = list.ctx;
    for (int e = 0; e < LIST_MAX; e++) begin
      list_entry_valid[e] = list.entry[e].valid;
      list_entry_distance[e] = list.entry[e].distance;
      for (int level = 0; level < LEVELS_MAX; level++) begin
        list_entry_sym[e*LEVELS_MAX+level] = list.entry[e].sym[level];
      end
    end
  end

  aly_kb #(
      .NUM_LAYERS(NUM_LAYERS),
      .KBEST_MAX (KBEST_MAX)
  ) u_kb (
      .clk           (clk),
      .rst_n         (rst_n),
      .gate_open     (gate_open),
      .busy          (busy),
      .disp_kb_valid (vector_valid),
      .disp_kb_ready (vector_ready),
      .disp_kb_vector(vector),
      .kb_coll_valid (list_valid),
      .kb_coll_ready (list_ready),
      .kb_coll_list  (list)
  );

endmodule
