// K-best vector preparation and seed path

module aly_kb_prep
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    localparam int unsigned LEVELS = 2 * NUM_LAYERS
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    run,
    input  logic                    in_valid,
    input  slot_t                   in_slot,
    input  vector_id_t              in_id,
    input  kb_vector_t              in_vector,
    output logic                    row_write,
    output vector_id_t              row_write_id,
    output kb_row_t    [LEVELS-1:0] row_write_data,
    output logic                    head_write,
    output vector_id_t              head_write_id,
    output kb_head_t                head_write_data,
    output logic                    forward_valid,
    output slot_t                   forward_slot,
    output vector_id_t              forward_id,
    output logic                    root_read_valid,
    output vector_id_t              root_read_id,
    output logic                    root_valid,
    output slot_t                   root_slot
);

  localparam int unsigned STAGES = 10;

  // what the seed path and the list head need after the rows are written
  typedef struct packed {
    ctx_t ctx;
    layer_count_t layers;
    logic seed_valid;
    pam_t [LEVELS_MAX-1:0] seed;
    row_t [LAYERS_MAX-1:0] rs_diag;
  } carry_t;

  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0] seed_q;
  slot_t slot_q[STAGES];
  vector_id_t id_q[STAGES];
  kb_vector_t vector_q;
  kb_work_t work_q;
  carry_t carry_q[STAGES-2];
  carry_t stage_carry[STAGES];
  dist_t seed_distance;

  pam_t [LEVELS_MAX-1:0] seed_terms_sym;
  pam_t [LEVELS_MAX-1:0] seed_child_sym;
  logic [LEVELS-1:0] present[STAGES];
  logic [DIST_W+1:0] half_sum[2];
  logic [DIST_W+2:0] seed_total;
  terms_t seed_terms_q[LEVELS];
  resid_t seed_partial_q[LEVELS][3];
  resid_t seed_resid_q[LEVELS];
  resid_t seed_child_q[LEVELS];
  logic seed_big_q[LEVELS];
  square_t seed_square_q[LEVELS];
  dist_t seed_delta_q[LEVELS];
  logic [DIST_W+1:0] seed_half_q[2];

  logic [STAGES-1:0] seed_go;
  assign seed_go = valid_q & seed_q & {STAGES{run}};

  // seed symbols moved from tree levels to hardware levels
  function automatic sym_t hardware_seed(layer_count_t layers, sym_t seed);
    sym_t sym;
    int unsigned offset;
    offset = 2 * (NUM_LAYERS - 32'(layers));
    sym = '0;
    for (int unsigned level = 0; level < LEVELS_MAX; level++) begin
      if (level >= offset && level < LEVELS) begin
        sym[level] = seed[level-offset];
      end
    end
    return sym;
  endfunction

  // hardware levels that hold a layer of the vector
  function automatic logic [LEVELS-1:0] present_levels(layer_count_t layers);
    logic [LEVELS-1:0] levels;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      levels[level] = level >= 2 * (NUM_LAYERS - 32'(layers));
    end
    return levels;
  endfunction

  // map seed symbols to hardware levels
  always_comb begin
    stage_carry[0] = '0;
    stage_carry[1].ctx = work_q.ctx;
    stage_carry[1].layers = work_q.layers;
    stage_carry[1].seed_valid = work_q.seed_valid;
    stage_carry[1].seed = work_q.seed;
    stage_carry[1].rs_diag = work_q.rs_diag;
    for (int unsigned stage = 2; stage < STAGES; stage++) begin
      stage_carry[stage] = carry_q[stage-2];
    end
    seed_terms_sym = hardware_seed(stage_carry[1].layers, stage_carry[1].seed);
    seed_child_sym = hardware_seed(stage_carry[4].layers, stage_carry[4].seed);
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      present[stage] = present_levels(stage_carry[stage].layers);
    end
    seed_total  = (DIST_W + 3)'(seed_half_q[0]) + (DIST_W + 3)'(seed_half_q[1]);
    half_sum[0] = '0;
    half_sum[1] = '0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      if (present[7][level]) begin
        half_sum[level/(LEVELS/2)] = half_sum[level/(LEVELS/2)] + (DIST_W + 2)'(seed_delta_q[level]);
      end
    end
  end

  // advance the stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      root_valid <= 1'b0;
    end else if (run) begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
      root_valid <= valid_q[STAGES-1];
    end
  end

  always_ff @(posedge clk) begin
    if (run && in_valid) begin
      slot_q[0] <= in_slot;
      id_q[0]   <= in_id;
      seed_q[0] <= in_vector.seed_valid;
      vector_q  <= in_vector;
    end
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      if (run && valid_q[stage-1]) begin
        slot_q[stage] <= slot_q[stage-1];
        id_q[stage]   <= id_q[stage-1];
        seed_q[stage] <= seed_q[stage-1];
      end
    end
    if (run && valid_q[STAGES-1]) begin
      root_slot <= slot_q[STAGES-1];
    end
  end

  // scale R by the constant of its column
  always_ff @(posedge clk) begin
    if (run && valid_q[0]) begin
      work_q.ctx <= vector_q.ctx;
      work_q.kbest <= vector_q.kbest;
      work_q.layers <= vector_q.layers;
      work_q.mod_sorted <= vector_q.mod_sorted;
      work_q.y_rot <= vector_q.y_rot;
      work_q.seed_valid <= vector_q.seed_valid;
      work_q.seed <= vector_q.seed;
      work_q.seed_distance <= '0;
      for (int unsigned col = 0; col < LAYERS_MAX; col++) begin
        work_q.rs_diag[col] <= scale_entry(
            vector_q.r_diag[col], mod_const(vector_q.mod_sorted[col])
        );
        for (int unsigned row = 0; row < col; row++) begin
          work_q.rs_off[off_index(
              row, col
          )].re <= scale_entry(
              vector_q.r_off[off_index(row, col)].re, mod_const(vector_q.mod_sorted[col])
          );
          work_q.rs_off[off_index(
              row, col
          )].im <= scale_entry(
              vector_q.r_off[off_index(row, col)].im, mod_const(vector_q.mod_sorted[col])
          );
        end
      end
    end
  end

  // carry what the seed path and the list head still need
  always_ff @(posedge clk) begin
    for (int unsigned stage = 2; stage < STAGES; stage++) begin
      if (run && valid_q[stage-1]) begin
        carry_q[stage-2] <= stage_carry[stage-1];
      end
    end
  end

  // write every level's row once the vector is scaled
  always_comb begin
    row_write = run && valid_q[1];
    row_write_id = id_q[1];
    for (int unsigned level = 0; level < LEVELS; level++) begin
      row_write_data[level] = level_row(work_q, level, NUM_LAYERS);
    end
  end

  // run the seed path, every present level at once
  always_ff @(posedge clk) begin
    for (int unsigned level = 0; level < LEVELS; level++) begin
      if (seed_go[1] && present[1][level]) begin
        seed_terms_q[level] <= row_terms(row_write_data[level], seed_terms_sym, level, NUM_LAYERS);
      end
      if (seed_go[2] && present[2][level]) begin
        seed_partial_q[level][0] <= seed_terms_q[level][0] + seed_terms_q[level][1]
            + seed_terms_q[level][2];
        seed_partial_q[level][1] <= seed_terms_q[level][3] + seed_terms_q[level][4];
        seed_partial_q[level][2] <= seed_terms_q[level][5] + seed_terms_q[level][6];
      end
      if (seed_go[3] && present[3][level]) begin
        seed_resid_q[level] <= seed_partial_q[level][0] + seed_partial_q[level][1]
            + seed_partial_q[level][2];
      end
      if (seed_go[4] && present[4][level]) begin
        seed_child_q[level] <= child_resid(seed_resid_q[level], stage_carry[4].rs_diag[
                                           NUM_LAYERS-1-level/2], seed_child_sym[level]);
      end
      if (seed_go[5] && present[5][level]) begin
        logic [MAG_W:0] magnitude;
        magnitude = resid_magnitude(seed_child_q[level]);
        seed_big_q[level] <= magnitude[MAG_W];
        seed_square_q[level] <= magnitude_square(magnitude[MAG_W-1:0]);
      end
      if (seed_go[6] && present[6][level]) begin
        seed_delta_q[level] <= square_to_dist(seed_big_q[level], seed_square_q[level]);
      end
    end
    if (seed_go[7]) begin
      seed_half_q[0] <= half_sum[0];
      seed_half_q[1] <= half_sum[1];
    end
  end

  always_ff @(posedge clk) begin
    if (seed_go[STAGES-2]) begin
      seed_distance <= (seed_total > (DIST_W + 3)'(DIST_SAT)) ? DIST_SAT : dist_t'(seed_total);
    end
  end

  // write the list head, forward the vector to level 0
  always_comb begin
    head_write = run && valid_q[STAGES-1];
    head_write_id = id_q[STAGES-1];
    head_write_data = '{
        ctx: stage_carry[STAGES-1].ctx,
        layers: stage_carry[STAGES-1].layers,
        seed_valid: stage_carry[STAGES-1].seed_valid,
        seed: stage_carry[STAGES-1].seed,
        seed_distance: seed_q[STAGES-1] ? seed_distance : '0
    };
  end

  assign forward_valid   = valid_q[STAGES-1];
  assign forward_slot    = slot_q[STAGES-1];
  assign forward_id      = id_q[STAGES-1];
  assign root_read_valid = run && valid_q[STAGES-1];
  assign root_read_id    = id_q[STAGES-1];

endmodule
