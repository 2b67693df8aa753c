// K-best parent expansion

module aly_kb_expand
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned LEVEL = 0,
    parameter int unsigned STORE_W = 1
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       run,
    input  logic         [        1:0] in_lane_valid,
    input  logic                       in_done,
    input  slot_t                      in_slot,
    input  logic         [STORE_W-1:0] in_buffer,
    input  rank_t                      in_rank,
    input  count_t                     in_count,
    input  kb_survivor_t [        1:0] in_entry,
    input  kb_row_t                    in_row,
    output logic         [        1:0] out_lane_valid,
    output logic                       out_done,
    output slot_t                      out_slot,
    output logic         [STORE_W-1:0] out_buffer,
    output rank_t                      out_rank,
    output count_t                     out_count,
    output logic         [        4:0] out_points,
    output row_t                       out_diag,
    output kbest_e                     out_kbest,
    output kb_select_t   [        1:0] out_child,
    output kb_path_t     [        1:0] out_path
);

  localparam int unsigned STAGES = 9;
  localparam int unsigned LANES = 2;
  localparam int unsigned CARRY_W = DIST_W + PAM_W * LEVEL;

  typedef logic [CARRY_W-1:0] carry_t;

  typedef struct packed {
    slot_t slot;
    logic [STORE_W-1:0] buffer;
    rank_t rank;
    count_t count;
    logic [4:0] points;
    kbest_e kbest;
    logic absent;
  } meta_t;

  logic [LANES-1:0] lanes_q[STAGES];
  logic [STAGES-1:0] done_q;
  meta_t meta_q[STAGES];
  logic [LANES-1:0] lane_go[STAGES];

  // per-lane payload; a survivor keeps only its distance and upper symbols
  carry_t survivor_q[STAGES][LANES];
  row_t diag_q[STAGES];

  terms_t terms_q[LANES];
  resid_t partial_q[LANES][3];
  resid_t resid_q[STAGES][LANES];
  row_t multiple_q[MIDPOINTS];
  logic [MIDPOINTS-1:0] above_pos_q[LANES];
  logic [MIDPOINTS-1:0] above_neg_q[LANES];
  logic above_zero_q[LANES];
  pam_t nearest_q[STAGES][LANES];
  resid_t first_resid_q[STAGES][LANES];
  resid_t second_resid_q[LANES];
  logic second_valid_q[STAGES][LANES];
  pam_t second_symbol_q[STAGES][LANES];
  kb_zigzag_t zigzag_q[STAGES][LANES];
  square_t first_square_q[LANES];
  square_t second_square_q[LANES];
  logic first_big_q[LANES];
  logic second_big_q[LANES];

  logic input_absent;
  logic [4:0] input_points;

  assign input_points = in_row.points;
  assign input_absent = input_points == 5'd1;

  function automatic carry_t survivor_carry(kb_survivor_t survivor);
    return CARRY_W'({survivor.sym, survivor.distance});
  endfunction

  function automatic sym_t carry_sym(carry_t carry);
    return sym_t'($bits(sym_t)'(carry >> DIST_W));
  endfunction

  // A level of an absent layer loads none of its operand registers.
  logic [ LANES-1:0] operand_load;
  logic [STAGES-1:0] stage_present;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      operand_load[lane] = run && in_lane_valid[lane] && !input_absent;
    end
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      stage_present[stage] = run && |lanes_q[stage] && !meta_q[stage].absent;
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        lane_go[stage][lane] = run && lanes_q[stage][lane] && !meta_q[stage].absent;
      end
    end
  end

  // advance the control pipeline, the rest of a stage loads with a survivor
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q <= '0;
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        lanes_q[stage] <= '0;
      end
    end else if (run) begin
      lanes_q[0] <= in_lane_valid;
      done_q <= {done_q[STAGES-2:0], in_done};
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        lanes_q[stage] <= lanes_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (run && |in_lane_valid) begin
      meta_q[0].slot   <= in_slot;
      meta_q[0].buffer <= in_buffer;
      meta_q[0].rank   <= in_rank;
      meta_q[0].count  <= in_count;
      meta_q[0].points <= input_points;
      meta_q[0].kbest  <= in_row.kbest;
      meta_q[0].absent <= input_absent;
    end
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      if (run && |lanes_q[stage-1]) begin
        meta_q[stage] <= meta_q[stage-1];
      end
    end
  end

  // carry survivors and operands
  always_ff @(posedge clk) begin
    if (|operand_load) begin
      diag_q[0] <= in_row.diag;
    end
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (run && in_lane_valid[lane]) begin
        survivor_q[0][lane] <= survivor_carry(in_entry[lane]);
      end
    end
    for (int unsigned stage = 1; stage < STAGES; stage++) begin
      if (stage_present[stage-1]) begin
        diag_q[stage] <= diag_q[stage-1];
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (run && lanes_q[stage-1][lane]) begin
          survivor_q[stage][lane] <= survivor_q[stage-1][lane];
        end
      end
    end
  end

  // form the interference products
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (operand_load[lane]) begin
        terms_q[lane] <= row_terms(in_row, in_entry[lane].sym, LEVEL, NUM_LAYERS);
      end
    end
  end

  // sum the residual in two steps
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane_go[0][lane]) begin
        partial_q[lane][0] <= terms_q[lane][0] + terms_q[lane][1] + terms_q[lane][2];
        partial_q[lane][1] <= terms_q[lane][3] + terms_q[lane][4];
        partial_q[lane][2] <= terms_q[lane][5] + terms_q[lane][6];
      end
      if (lane_go[1][lane]) begin
        resid_q[2][lane] <= partial_q[lane][0] + partial_q[lane][1] + partial_q[lane][2];
      end
    end
  end

  // form the midpoints 2k diag
  always_ff @(posedge clk) begin
    if (lane_go[1][0] || lane_go[1][1]) begin
      for (int unsigned k = 0; k < MIDPOINTS; k++) begin
        multiple_q[k] <= row_t'(diag_q[1] * row_t'(2 * (k + 1)));
      end
    end
  end

  // compare against every midpoint
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane_go[2][lane]) begin
        for (int unsigned k = 0; k < MIDPOINTS; k++) begin
          above_pos_q[lane][k] <= resid_q[2][lane] > resid_t'(multiple_q[k]);
          above_neg_q[lane][k] <= resid_q[2][lane] > -resid_t'(multiple_q[k]);
        end
        above_zero_q[lane] <= resid_q[2][lane] > 0;
        resid_q[3][lane]   <= resid_q[2][lane];
      end
    end
  end

  // count midpoints passed
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane_go[3][lane]) begin
        nearest_q[4][lane] <= nearest_point(
            meta_q[3].points, above_neg_q[lane], above_zero_q[lane], above_pos_q[lane]
        );
        resid_q[4][lane] <= resid_q[3][lane];
      end
    end
  end

  // take the nearest point's residual
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      if (lane_go[4][lane]) begin
        first_resid_q[5][lane] <= child_resid(resid_q[4][lane], diag_q[4], nearest_q[4][lane]);
        nearest_q[5][lane] <= nearest_q[4][lane];
        resid_q[5][lane] <= resid_q[4][lane];
      end
    end
  end

  // step the zigzag once
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      kb_zigzag_t start;
      kb_zigzag_t next;
      pam_t symbol;
      logic found;
      if (lane_go[5][lane]) begin
        start.up_next = step_t'(nearest_q[5][lane]) + step_t'(2);
        start.down_next = step_t'(nearest_q[5][lane]) - step_t'(2);
        start.up_first = first_resid_q[5][lane] > 0;
        found = zigzag_step(start, meta_q[5].points, symbol, next);
        second_valid_q[6][lane] <= found;
        second_symbol_q[6][lane] <= symbol;
        zigzag_q[6][lane] <= next;
        if (symbol > nearest_q[5][lane]) begin
          second_resid_q[lane] <= first_resid_q[5][lane] - (resid_t'(diag_q[5]) <<< 1);
        end else begin
          second_resid_q[lane] <= first_resid_q[5][lane] + (resid_t'(diag_q[5]) <<< 1);
        end
        nearest_q[6][lane] <= nearest_q[5][lane];
        resid_q[6][lane] <= resid_q[5][lane];
        first_resid_q[6][lane] <= first_resid_q[5][lane];
      end
    end
  end

  // square both residuals
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      logic [MAG_W:0] first_mag;
      logic [MAG_W:0] second_mag;
      if (lane_go[6][lane]) begin
        first_mag  = resid_magnitude(first_resid_q[6][lane]);
        second_mag = resid_magnitude(second_resid_q[lane]);
        first_big_q[lane] <= first_mag[MAG_W];
        second_big_q[lane] <= second_mag[MAG_W];
        first_square_q[lane] <= magnitude_square(first_mag[MAG_W-1:0]);
        second_square_q[lane] <= magnitude_square(second_mag[MAG_W-1:0]);
        second_valid_q[7][lane] <= second_valid_q[6][lane];
        second_symbol_q[7][lane] <= second_symbol_q[6][lane];
        zigzag_q[7][lane] <= zigzag_q[6][lane];
        nearest_q[7][lane] <= nearest_q[6][lane];
        resid_q[7][lane] <= resid_q[6][lane];
      end
    end
  end

  // build the parent record
  always_ff @(posedge clk) begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      dist_t parent_distance;
      parent_distance = survivor_q[7][lane][DIST_W-1:0];
      if (run && lanes_q[7][lane]) begin
        out_path[lane].distance <= parent_distance;
        out_path[lane].sym <= carry_sym(survivor_q[7][lane]);
        if (meta_q[7].absent) begin
          out_path[lane].resid   <= '0;
          out_child[lane].first  <= '{valid: 1'b1, distance: parent_distance, symbol: '0};
          out_child[lane].second <= '0;
          out_child[lane].zigzag <= '{up_next: step_t'(2), down_next: -step_t'(2), up_first: 1'b0};
        end else begin
          out_path[lane].resid <= resid_q[7][lane];
          out_child[lane].first.valid <= 1'b1;
          out_child[lane].first.distance <= dist_add(
              parent_distance, square_to_dist(first_big_q[lane], first_square_q[lane])
          );
          out_child[lane].first.symbol <= nearest_q[7][lane];
          out_child[lane].second.valid <= second_valid_q[7][lane];
          out_child[lane].second.distance <= dist_add(
              parent_distance, square_to_dist(second_big_q[lane], second_square_q[lane])
          );
          out_child[lane].second.symbol <= second_symbol_q[7][lane];
          out_child[lane].zigzag <= zigzag_q[7][lane];
        end
      end
    end
  end

  assign out_lane_valid = lanes_q[STAGES-1];
  assign out_done = done_q[STAGES-1];
  assign out_slot = meta_q[STAGES-1].slot;
  assign out_buffer = meta_q[STAGES-1].buffer;
  assign out_rank = meta_q[STAGES-1].rank;
  assign out_count = meta_q[STAGES-1].count;
  assign out_points = meta_q[STAGES-1].points;
  assign out_kbest = meta_q[STAGES-1].kbest;
  assign out_diag = diag_q[STAGES-1];

endmodule
