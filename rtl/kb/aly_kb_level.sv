// K-best level stage

module aly_kb_level
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned LEVEL = 0,
    parameter int unsigned PARENTS = K_MAX,
    parameter int unsigned LOAD_BUFFERS = BUFFERS
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     run,
    input  slot_t                    phase,
    input  logic                     up_reserve_valid,
    input  slot_t                    up_reserve_slot,
    input  logic                     up_forward_valid,
    input  slot_t                    up_forward_slot,
    input  kb_work_t                 up_forward_work,
    input  logic         [      1:0] up_lane_valid,
    input  logic                     up_done,
    input  slot_t                    up_slot,
    input  rank_t                    up_rank,
    input  count_t                   up_count,
    input  kb_survivor_t [      1:0] up_entry,
    output logic         [SLOTS-1:0] up_slot_free,
    input  logic         [SLOTS-1:0] down_slot_free,
    output logic                     down_forward_valid,
    output slot_t                    down_forward_slot,
    output kb_work_t                 down_forward_work,
    output logic         [      1:0] down_lane_valid,
    output logic                     down_done,
    output slot_t                    down_slot,
    output rank_t                    down_rank,
    output count_t                   down_count,
    output kb_survivor_t [      1:0] down_entry,
    output logic                     busy
);

  localparam int unsigned POSITION = NUM_LAYERS - 1 - LEVEL / 2;
  localparam int unsigned LANES = 2;
  localparam int unsigned OCCUPANCY_W = $clog2(LOAD_BUFFERS + 1);
  localparam int unsigned LOCAL_BUFFER_W = $clog2(LOAD_BUFFERS);
  localparam int unsigned PARENT_W = (PARENTS > 1) ? $clog2(PARENTS) : 1;

  typedef logic [LOCAL_BUFFER_W-1:0] local_buffer_t;
  typedef logic [PARENT_W-1:0] parent_t;

  function automatic local_buffer_t next_buffer(local_buffer_t buffer);
    return (buffer == local_buffer_t'(LOAD_BUFFERS - 1)) ? '0 : buffer + 1'b1;
  endfunction

  // Keep the buffers and the selection state in packed arrays, and read a
  // row once before picking fields from it. Yosys turns unpacked arrays into
  // memories and builds a full-row multiplexer for every indexed field, which
  // on the full-size engine needs more memory than the CI machine has.

  // parent buffers per slot
  kb_work_t [SLOTS-1:0][LOAD_BUFFERS-1:0] work_q;
  kb_parent_t [SLOTS-1:0][LOAD_BUFFERS-1:0][PARENTS-1:0] load_q;
  logic [SLOTS-1:0][LOAD_BUFFERS-1:0][PARENTS-1:0] load_valid_q;
  logic [LOAD_BUFFERS-1:0] complete_q[SLOTS];
  count_t [SLOTS-1:0][LOAD_BUFFERS-1:0] parents_q;
  local_buffer_t fill_ptr_q[SLOTS];
  local_buffer_t select_ptr_q[SLOTS];
  logic [OCCUPANCY_W-1:0] occupancy_q[SLOTS];

  // selection state per slot
  kb_parent_t [SLOTS-1:0][PARENTS-1:0] select_q;
  logic [SLOTS-1:0] active_q;
  count_t target_q[SLOTS];
  count_t emitted_q[SLOTS];
  row_t diag_q[SLOTS];
  logic [4:0] points_q[SLOTS];

  // expand incoming survivors
  logic [LANES-1:0] expand_lane_valid;
  logic expand_done;
  slot_t expand_slot;
  buffer_t expand_buffer;
  rank_t expand_rank;
  count_t expand_count;
  kb_parent_t [LANES-1:0] expand_parent;

  aly_kb_expand #(
      .NUM_LAYERS(NUM_LAYERS),
      .LEVEL     (LEVEL)
  ) u_expand (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .in_lane_valid (up_lane_valid),
      .in_done       (up_done),
      .in_slot       (up_slot),
      .in_buffer     (buffer_t'(fill_ptr_q[up_slot])),
      .in_rank       (up_rank),
      .in_count      (up_count),
      .in_entry      (up_entry),
      .in_work       (work_q[up_slot][fill_ptr_q[up_slot]]),
      .out_lane_valid(expand_lane_valid),
      .out_done      (expand_done),
      .out_slot      (expand_slot),
      .out_buffer    (expand_buffer),
      .out_rank      (expand_rank),
      .out_count     (expand_count),
      .out_parent    (expand_parent)
  );

  function automatic int unsigned entry_index(int unsigned lane);
    return 32'(expand_rank) + lane;
  endfunction

  function automatic parent_t parent_index(rank_t rank);
    return parent_t'(rank);
  endfunction

  // launch a slot one cycle ahead of its turn
  slot_t launch_slot;
  local_buffer_t launch_buffer;
  logic launch;
  count_t launch_target;
  logic [8:0] launch_children;
  kb_work_t launch_work;
  kb_parent_t [PARENTS-1:0] launch_load;
  logic [PARENTS-1:0] launch_load_valid;

  assign launch_slot = (phase == slot_t'(SLOTS - 1)) ? '0 : phase + 1'b1;
  assign launch_buffer = select_ptr_q[launch_slot];
  assign launch = run && !active_q[launch_slot] && complete_q[launch_slot][launch_buffer]
      && down_slot_free[launch_slot];
  assign launch_work = work_q[launch_slot][launch_buffer];
  assign launch_load = load_q[launch_slot][launch_buffer];
  assign launch_load_valid = load_valid_q[launch_slot][launch_buffer];
  assign launch_children = 9'(parents_q[launch_slot][launch_buffer]) * 9'(level_points(
      launch_work, LEVEL, NUM_LAYERS
  ));
  assign launch_target = (launch_children < 9'(kbest_size(
      launch_work.kbest
  ))) ? count_t'(launch_children) : count_t'(kbest_size(
      launch_work.kbest
  ));

  // decode reservations and releases
  logic [SLOTS-1:0] reserve;
  logic [SLOTS-1:0] release_buffer;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      reserve[slot] = up_reserve_valid && up_reserve_slot == slot_t'(slot);
      release_buffer[slot] = launch && launch_slot == slot_t'(slot);
    end
  end

  // track buffer occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        fill_ptr_q[slot]   <= local_buffer_t'(LOAD_BUFFERS - 1);
        select_ptr_q[slot] <= '0;
        occupancy_q[slot]  <= '0;
        complete_q[slot]   <= '0;
        for (int unsigned buffer = 0; buffer < LOAD_BUFFERS; buffer++) begin
          load_valid_q[slot][buffer] <= '0;
        end
      end
    end else if (run) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (reserve[slot] != release_buffer[slot]) begin
          occupancy_q[slot] <= reserve[slot] ? occupancy_q[slot] + 1'b1 : occupancy_q[slot] - 1'b1;
        end
        if (up_forward_valid && up_forward_slot == slot_t'(slot)) begin
          fill_ptr_q[slot] <= next_buffer(fill_ptr_q[slot]);
        end
        if (release_buffer[slot]) begin
          select_ptr_q[slot] <= next_buffer(select_ptr_q[slot]);
        end
        for (int unsigned buffer = 0; buffer < LOAD_BUFFERS; buffer++) begin
          if (up_forward_valid && up_forward_slot == slot_t'(slot) && next_buffer(
                  fill_ptr_q[slot]
              ) == local_buffer_t'(buffer)) begin
            load_valid_q[slot][buffer] <= '0;
          end
          if (release_buffer[slot] && launch_buffer == local_buffer_t'(buffer)) begin
            complete_q[slot][buffer] <= 1'b0;
          end
          if (expand_slot == slot_t'(slot) && expand_buffer == buffer_t'(buffer)) begin
            for (int unsigned parent = 0; parent < PARENTS; parent++) begin
              for (int unsigned lane = 0; lane < LANES; lane++) begin
                if (expand_lane_valid[lane] && entry_index(lane) == parent) begin
                  load_valid_q[slot][buffer][parent] <= 1'b1;
                end
              end
            end
            if (expand_done) begin
              complete_q[slot][buffer] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // store vectors and parents
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned buffer = 0; buffer < LOAD_BUFFERS; buffer++) begin
        logic hit;
        hit = run && expand_slot == slot_t'(slot) && expand_buffer == buffer_t'(buffer);
        if (run && up_forward_valid && up_forward_slot == slot_t'(slot) && next_buffer(
                fill_ptr_q[slot]
            ) == local_buffer_t'(buffer)) begin
          work_q[slot][buffer] <= up_forward_work;
        end
        if (hit && expand_done) begin
          parents_q[slot][buffer] <= expand_count;
        end
        for (int unsigned parent = 0; parent < PARENTS; parent++) begin
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            if (hit && expand_lane_valid[lane] && entry_index(lane) == parent) begin
              load_q[slot][buffer][parent] <= expand_parent[lane];
            end
          end
        end
      end
    end
  end

  // pick the top two of the slot in turn
  kb_pair_t [K_MAX-1:0] leaf;
  logic merge_valid;
  slot_t merge_slot;
  kb_pair_t merge_pair;
  kb_parent_t [PARENTS-1:0] turn_select;

  assign turn_select = select_q[phase];

  always_comb begin
    leaf = '0;
    for (int unsigned parent = 0; parent < PARENTS; parent++) begin
      leaf[parent].first = '{
          valid: turn_select[parent].first.valid,
          distance: turn_select[parent].first.distance,
          parent: rank_t'(parent),
          second: 1'b0,
          symbol: turn_select[parent].first.symbol
      };
      leaf[parent].second = '{
          valid: turn_select[parent].second.valid,
          distance: turn_select[parent].second.distance,
          parent: rank_t'(parent),
          second: 1'b1,
          symbol: turn_select[parent].second.symbol
      };
    end
  end

  aly_kb_merge u_merge (
      .clk      (clk),
      .rst_n    (rst_n),
      .run      (run),
      .in_valid (active_q[phase]),
      .in_slot  (phase),
      .in_leaf  (leaf),
      .out_valid(merge_valid),
      .out_slot (merge_slot),
      .out_pair (merge_pair)
  );

  // count this turn's survivors
  logic take_first;
  logic take_second;
  count_t emitted;
  count_t emitted_next;
  logic round_final;
  logic same_parent;
  kb_parent_t first_parent;
  kb_parent_t second_parent;

  assign emitted = emitted_q[merge_slot];
  assign take_first = merge_valid && merge_pair.first.valid;
  assign take_second = take_first && merge_pair.second.valid
      && (emitted + 1'b1 < target_q[merge_slot]);
  assign emitted_next = emitted + count_t'(take_first) + count_t'(take_second);
  assign round_final = !take_second || emitted_next >= target_q[merge_slot];
  assign same_parent = merge_pair.second.parent == merge_pair.first.parent;
  assign first_parent = select_q[merge_slot][parent_index(merge_pair.first.parent)];
  assign second_parent = select_q[merge_slot][parent_index(merge_pair.second.parent)];

  // step the parents that gave survivors
  typedef struct packed {
    logic   valid;
    pam_t   symbol;
    dist_t  distance;
    resid_t resid;
  } unit_t;

  unit_t [LANES-1:0] unit;
  kb_zigzag_t first_zigzag;
  kb_zigzag_t second_zigzag;

  always_comb begin
    kb_zigzag_t middle;
    pam_t symbol;
    unit = '0;
    first_zigzag = first_parent.zigzag;
    second_zigzag = second_parent.zigzag;
    unit[0].valid = zigzag_step(first_parent.zigzag, points_q[merge_slot], symbol, middle);
    unit[0].symbol = symbol;
    unit[0].distance = first_parent.distance;
    unit[0].resid = child_resid(first_parent.resid, diag_q[merge_slot], symbol);
    first_zigzag = middle;
    if (same_parent) begin
      unit[1].valid = zigzag_step(middle, points_q[merge_slot], symbol, first_zigzag);
      unit[1].valid = unit[1].valid && unit[0].valid;
      unit[1].distance = first_parent.distance;
      unit[1].resid = child_resid(first_parent.resid, diag_q[merge_slot], symbol);
    end else begin
      unit[1].valid =
          zigzag_step(second_parent.zigzag, points_q[merge_slot], symbol, second_zigzag);
      unit[1].distance = second_parent.distance;
      unit[1].resid = child_resid(second_parent.resid, diag_q[merge_slot], symbol);
    end
    unit[1].symbol = symbol;
  end

  // emit survivors and close finished slots
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      down_forward_valid <= 1'b0;
      down_lane_valid <= '0;
      down_done <= 1'b0;
    end else if (run) begin
      if (launch) begin
        active_q[launch_slot] <= 1'b1;
      end
      if (merge_valid && round_final) begin
        active_q[merge_slot] <= 1'b0;
      end
      down_forward_valid <= launch;
      down_lane_valid <= {take_second, take_first};
      down_done <= merge_valid && round_final;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (launch && launch_slot == slot_t'(slot)) begin
        target_q[slot] <= launch_target;
        emitted_q[slot] <= '0;
        diag_q[slot] <= launch_work.rs_diag[POSITION];
        points_q[slot] <= level_points(launch_work, LEVEL, NUM_LAYERS);
      end
      if (run && merge_valid && !round_final && merge_slot == slot_t'(slot)) begin
        emitted_q[slot] <= emitted_next;
      end
    end
    if (launch) begin
      down_forward_slot <= launch_slot;
      down_forward_work <= launch_work;
    end
    if (run && merge_valid) begin
      down_slot  <= merge_slot;
      down_rank  <= rank_t'(emitted);
      down_count <= emitted_next;
    end
    if (run && take_first) begin
      down_entry[0].distance <= merge_pair.first.distance;
      down_entry[0].sym <= first_parent.sym;
      down_entry[0].sym[LEVEL] <= merge_pair.first.symbol;
    end
    if (run && take_second) begin
      down_entry[1].distance <= merge_pair.second.distance;
      down_entry[1].sym <= second_parent.sym;
      down_entry[1].sym[LEVEL] <= merge_pair.second.symbol;
    end
  end

  // square the new residuals
  logic update_q[2];
  slot_t update_slot_q[2];
  logic update_same_q[2];
  rank_t update_first_q[2];
  rank_t update_second_q[2];
  kb_zigzag_t update_first_zigzag_q[2];
  kb_zigzag_t update_second_zigzag_q[2];
  unit_t [LANES-1:0] unit_q;
  logic [LANES-1:0] unit_valid_q;
  pam_t [LANES-1:0] unit_symbol_q;
  dist_t [LANES-1:0] unit_distance_q;
  logic [LANES-1:0] unit_big_q;
  square_t [LANES-1:0] unit_square_q;
  logic update;

  assign update = merge_valid && !round_final;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_q[0] <= 1'b0;
      update_q[1] <= 1'b0;
    end else if (run) begin
      update_q[0] <= update;
      update_q[1] <= update_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (run && update) begin
      update_slot_q[0] <= merge_slot;
      update_same_q[0] <= same_parent;
      update_first_q[0] <= merge_pair.first.parent;
      update_second_q[0] <= merge_pair.second.parent;
      update_first_zigzag_q[0] <= first_zigzag;
      update_second_zigzag_q[0] <= second_zigzag;
      unit_q <= unit;
    end
    if (run && update_q[0]) begin
      update_slot_q[1] <= update_slot_q[0];
      update_same_q[1] <= update_same_q[0];
      update_first_q[1] <= update_first_q[0];
      update_second_q[1] <= update_second_q[0];
      update_first_zigzag_q[1] <= update_first_zigzag_q[0];
      update_second_zigzag_q[1] <= update_second_zigzag_q[0];
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        logic [MAG_W:0] magnitude;
        magnitude = resid_magnitude(unit_q[lane].resid);
        unit_valid_q[lane] <= unit_q[lane].valid;
        unit_symbol_q[lane] <= unit_q[lane].symbol;
        unit_distance_q[lane] <= unit_q[lane].distance;
        unit_big_q[lane] <= magnitude[MAG_W];
        unit_square_q[lane] <= magnitude[MAG_W-1:0] * magnitude[MAG_W-1:0];
      end
    end
  end

  // load on launch, refill after each turn
  kb_child_t [LANES-1:0] new_child;

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      new_child[lane].valid = unit_valid_q[lane];
      new_child[lane].symbol = unit_symbol_q[lane];
      new_child[lane].distance =
          dist_add(unit_distance_q[lane], square_to_dist(unit_big_q[lane], unit_square_q[lane]));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned parent = 0; parent < PARENTS; parent++) begin
        logic here;
        here = run && update_q[1] && update_slot_q[1] == slot_t'(slot);
        if (launch && launch_slot == slot_t'(slot)) begin
          select_q[slot][parent] <= launch_load[parent];
          select_q[slot][parent].first.valid <= launch_load_valid[parent]
              && launch_load[parent].first.valid;
          select_q[slot][parent].second.valid <= launch_load_valid[parent]
              && launch_load[parent].second.valid;
        end else if (here && update_first_q[1] == rank_t'(parent)) begin
          if (update_same_q[1]) begin
            select_q[slot][parent].first  <= new_child[0];
            select_q[slot][parent].second <= new_child[1];
          end else begin
            select_q[slot][parent].first  <= select_q[slot][parent].second;
            select_q[slot][parent].second <= new_child[0];
          end
          select_q[slot][parent].zigzag <= update_first_zigzag_q[1];
        end else if (here && !update_same_q[1] && update_second_q[1] == rank_t'(parent)) begin
          select_q[slot][parent].first  <= select_q[slot][parent].second;
          select_q[slot][parent].second <= new_child[1];
          select_q[slot][parent].zigzag <= update_second_zigzag_q[1];
        end
      end
    end
  end

  // A buffer released by a launch can be reserved in the same cycle, because
  // the upstream level launches the same slot on the same phase.
  always_comb begin
    busy = |active_q;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      up_slot_free[slot] = occupancy_q[slot] != OCCUPANCY_W'(LOAD_BUFFERS) || (launch && launch_slot == slot_t'(slot));
      busy = busy || occupancy_q[slot] != '0;
    end
  end

endmodule
