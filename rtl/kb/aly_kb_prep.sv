// K-best vector preparation and seed path

module aly_kb_prep
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       run,
    input  logic       in_valid,
    input  slot_t      in_slot,
    input  kb_vector_t in_vector,
    output logic       forward_valid,
    output slot_t      forward_slot,
    output kb_work_t   forward_work,
    output logic       root_valid,
    output slot_t      root_slot
);

  localparam int unsigned LEVELS = 2 * NUM_LAYERS;
  localparam int unsigned STAGES = 10;

  logic [STAGES-1:0] valid_q;
  logic [STAGES-1:0] seed_q;
  slot_t slot_q[STAGES];
  kb_vector_t vector_q;
  kb_work_t work_q[STAGES];

  pam_t [LEVELS_MAX-1:0] seed_terms_sym;
  pam_t [LEVELS_MAX-1:0] seed_child_sym;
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

  // map seed symbols to hardware levels
  always_comb begin
    seed_terms_sym = hardware_seed(work_q[1], NUM_LAYERS);
    seed_child_sym = hardware_seed(work_q[4], NUM_LAYERS);
    seed_total = (DIST_W + 3)'(seed_half_q[0]) + (DIST_W + 3)'(seed_half_q[1]);
    half_sum[0] = '0;
    half_sum[1] = '0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      half_sum[level/(LEVELS/2)] = half_sum[level/(LEVELS/2)] + (DIST_W + 2)'(seed_delta_q[level]);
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

  assign forward_valid = valid_q[STAGES-1];
  assign forward_slot  = slot_q[STAGES-1];
  assign forward_work  = work_q[STAGES-1];

  always_ff @(posedge clk) begin
    if (run && in_valid) begin
      slot_q[0] <= in_slot;
      seed_q[0] <= in_vector.seed_valid;
      vector_q  <= in_vector;
    end
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      if (run && valid_q[stage-1]) begin
        slot_q[stage] <= slot_q[stage-1];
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
      work_q[1].ctx <= vector_q.ctx;
      work_q[1].kbest <= vector_q.kbest;
      work_q[1].layers <= vector_q.layers;
      work_q[1].mod_sorted <= vector_q.mod_sorted;
      work_q[1].y_rot <= vector_q.y_rot;
      work_q[1].seed_valid <= vector_q.seed_valid;
      work_q[1].seed <= vector_q.seed;
      work_q[1].seed_distance <= '0;
      for (int unsigned col = 0; col < LAYERS_MAX; col++) begin
        work_q[1].rs_diag[col] <= scale_entry(
            vector_q.r_diag[col], mod_const(vector_q.mod_sorted[col])
        );
        for (int unsigned row = 0; row < col; row++) begin
          work_q[1].rs_off[off_index(
              row, col
          )].re <= scale_entry(
              vector_q.r_off[off_index(row, col)].re, mod_const(vector_q.mod_sorted[col])
          );
          work_q[1].rs_off[off_index(
              row, col
          )].im <= scale_entry(
              vector_q.r_off[off_index(row, col)].im, mod_const(vector_q.mod_sorted[col])
          );
        end
      end
    end
    for (int unsigned stage = 2; stage < STAGES; stage++) begin
      if (run && valid_q[stage-1]) begin
        work_q[stage] <= work_q[stage-1];
      end
    end
    if (seed_go[STAGES-2]) begin
      work_q[STAGES-1].seed_distance <= (seed_total > (DIST_W + 3)'(DIST_SAT))
          ? DIST_SAT : dist_t'(seed_total);
    end
  end

  // run the seed path, every level at once
  always_ff @(posedge clk) begin
    for (int unsigned level = 0; level < LEVELS; level++) begin
      if (seed_go[1]) begin
        seed_terms_q[level] <= level_terms(work_q[1], seed_terms_sym, level, NUM_LAYERS);
      end
      if (seed_go[2]) begin
        seed_partial_q[level][0] <= seed_terms_q[level][0] + seed_terms_q[level][1]
            + seed_terms_q[level][2];
        seed_partial_q[level][1] <= seed_terms_q[level][3] + seed_terms_q[level][4];
        seed_partial_q[level][2] <= seed_terms_q[level][5] + seed_terms_q[level][6];
      end
      if (seed_go[3]) begin
        seed_resid_q[level] <= seed_partial_q[level][0] + seed_partial_q[level][1]
            + seed_partial_q[level][2];
      end
      if (seed_go[4]) begin
        seed_child_q[level] <= child_resid(
            seed_resid_q[level], work_q[4].rs_diag[NUM_LAYERS-1-level/2], seed_child_sym[level]);
      end
      if (seed_go[5]) begin
        logic [MAG_W:0] magnitude;
        magnitude = resid_magnitude(seed_child_q[level]);
        seed_big_q[level] <= magnitude[MAG_W];
        seed_square_q[level] <= magnitude[MAG_W-1:0] * magnitude[MAG_W-1:0];
      end
      if (seed_go[6]) begin
        seed_delta_q[level] <= (level_points(work_q[6], level, NUM_LAYERS) == 5'd1) ? '0 :
            square_to_dist(seed_big_q[level], seed_square_q[level]);
      end
    end
    if (seed_go[7]) begin
      seed_half_q[0] <= half_sum[0];
      seed_half_q[1] <= half_sum[1];
    end
  end

endmodule
