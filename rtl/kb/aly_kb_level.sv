// K-best level stage

module aly_kb_level
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned LEVEL = 0,
    parameter int unsigned PARENTS = K_MAX,
    parameter int unsigned LEVEL_STORES = STORES,
    parameter bit EARLY_RESERVE = 1'b1,
    localparam int unsigned ROW_BITS = row_width(LEVEL)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        run,
    input  slot_t                       phase,
    input  logic                        row_write,
    input  vector_id_t                  row_write_id,
    input  logic         [ROW_BITS-1:0] row_write_data,
    input  logic                        up_reserve_valid,
    input  slot_t                       up_reserve_slot,
    input  logic                        up_forward_valid,
    input  slot_t                       up_forward_slot,
    input  vector_id_t                  up_forward_id,
    input  logic                        up_read_valid,
    input  vector_id_t                  up_read_id,
    input  logic         [         1:0] up_lane_valid,
    input  logic                        up_done,
    input  slot_t                       up_slot,
    input  rank_t                       up_rank,
    input  count_t                      up_count,
    input  kb_survivor_t [         1:0] up_entry,
    output logic         [   SLOTS-1:0] up_slot_free,
    input  logic         [   SLOTS-1:0] down_slot_free,
    output logic                        down_forward_valid,
    output slot_t                       down_forward_slot,
    output vector_id_t                  down_forward_id,
    output logic                        down_read_valid,
    output vector_id_t                  down_read_id,
    output logic         [         1:0] down_lane_valid,
    output logic                        down_done,
    output slot_t                       down_slot,
    output rank_t                       down_rank,
    output count_t                      down_count,
    output kb_survivor_t [         1:0] down_entry,
    output logic                        busy
);

  localparam int unsigned LANES = 2;
  localparam int unsigned OCCUPANCY_W = $clog2(LEVEL_STORES + 2);
  localparam int unsigned STORE_W = $clog2(LEVEL_STORES);
  localparam int unsigned PARENT_W = (PARENTS > 1) ? $clog2(PARENTS) : 1;
  localparam int unsigned PAIRS = (PARENTS + 1) / 2;
  localparam int unsigned PAIR_W = (PAIRS > 1) ? $clog2(PAIRS) : 0;
  localparam int unsigned WORD_LANES = (PARENTS > 1) ? 2 : 1;
  localparam int unsigned PATH_W = path_width(LEVEL);
  localparam int unsigned WORD_W = WORD_LANES * PATH_W;
  localparam int unsigned PATH_ADDR_W = SLOT_W + STORE_W + PAIR_W;
  localparam int unsigned PATH_DEPTH = 1 << PATH_ADDR_W;
  // a selection with at most this many survivors left ends before new parents arrive
  localparam int unsigned EARLY_LEFT = 4;

  typedef logic [STORE_W-1:0] store_t;
  typedef logic [PARENT_W-1:0] parent_t;
  typedef logic [PATH_W-1:0] path_word_t;
  typedef logic [PATH_ADDR_W-1:0] path_addr_t;

  // what the launch needs of a loaded vector
  typedef struct packed {
    vector_id_t id;
    count_t parents;
    row_t diag;
    logic [4:0] points;
    kbest_e kbest;
  } store_info_t;

  function automatic store_t next_store(store_t store);
    return (store == store_t'(LEVEL_STORES - 1)) ? '0 : store + 1'b1;
  endfunction

  // RAM word of a parent pair: slot, store, then rank / 2
  function automatic path_addr_t path_addr(slot_t slot, store_t store, rank_t rank);
    return path_addr_t'((((32'(slot) << STORE_W) | 32'(store)) << PAIR_W) | (32'(rank) >> 1));
  endfunction

  // Parents arrive in pairs from an even rank, so parent p only ever comes
  // from lane p mod 2 and its write needs no second source.
  function automatic logic pair_match(rank_t rank, int unsigned parent);
    return (32'(rank) >> 1) == parent / LANES;
  endfunction

  function automatic kb_path_t path_unpack(logic [WORD_W-1:0] word, logic odd);
    path_word_t half;
    half = (WORD_LANES > 1 && odd) ? word[WORD_W-1-:PATH_W] : word[PATH_W-1:0];
    return kb_path_t'($bits(kb_path_t)'(half));
  endfunction

  // Parents are kept in place: the selection reads the store that the
  // expansion filled. Fields the top-two tree does not read are in RAM.
  kb_select_t [SLOTS-1:0][LEVEL_STORES-1:0][PARENTS-1:0] child_q;
  logic [SLOTS-1:0][LEVEL_STORES-1:0][PARENTS-1:0] loaded_q;
  logic [LEVEL_STORES-1:0] complete_q[SLOTS];
  store_info_t [SLOTS-1:0][LEVEL_STORES-1:0] info_q;
  store_t fill_ptr_q[SLOTS];
  store_t select_ptr_q[SLOTS];
  logic [OCCUPANCY_W-1:0] occupancy_q[SLOTS];

  // selection state per slot
  logic [SLOTS-1:0] active_q;
  store_t active_store_q[SLOTS];
  vector_id_t active_id_q[SLOTS];
  count_t target_q[SLOTS];
  count_t emitted_q[SLOTS];
  row_t diag_q[SLOTS];
  logic [4:0] points_q[SLOTS];

  // read this level's row one cycle ahead of the survivors
  logic [ROW_BITS-1:0] row_read;
  kb_row_t in_row;

  aly_ram_1r1w #(
      .DEPTH(VECTOR_IDS),
      .WIDTH(ROW_BITS)
  ) u_row_ram (
      .clk         (clk),
      .write_enable(row_write),
      .write_addr  (row_write_id),
      .write_data  (row_write_data),
      .read_enable (up_read_valid),
      .read_addr   (up_read_id),
      .read_data   (row_read)
  );

  assign in_row = kb_row_t'($bits(kb_row_t)'(row_read));

  // expand incoming survivors
  logic [LANES-1:0] expand_lane_valid;
  logic expand_done;
  slot_t expand_slot;
  store_t expand_store;
  rank_t expand_rank;
  count_t expand_count;
  logic [4:0] expand_points;
  row_t expand_diag;
  kbest_e expand_kbest;
  kb_select_t [LANES-1:0] expand_child;
  kb_path_t [LANES-1:0] expand_path;

  aly_kb_expand #(
      .NUM_LAYERS(NUM_LAYERS),
      .LEVEL     (LEVEL),
      .STORE_W   (STORE_W)
  ) u_expand (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .in_lane_valid (up_lane_valid),
      .in_done       (up_done),
      .in_slot       (up_slot),
      .in_buffer     (fill_ptr_q[up_slot]),
      .in_rank       (up_rank),
      .in_count      (up_count),
      .in_entry      (up_entry),
      .in_row        (in_row),
      .out_lane_valid(expand_lane_valid),
      .out_done      (expand_done),
      .out_slot      (expand_slot),
      .out_buffer    (expand_store),
      .out_rank      (expand_rank),
      .out_count     (expand_count),
      .out_points    (expand_points),
      .out_diag      (expand_diag),
      .out_kbest     (expand_kbest),
      .out_child     (expand_child),
      .out_path      (expand_path)
  );

  // launch a slot one cycle ahead of its turn
  slot_t launch_slot;
  store_t launch_store;
  logic launch;
  count_t launch_target;
  logic [8:0] launch_children;
  store_info_t launch_info;

  assign launch_slot = (phase == slot_t'(SLOTS - 1)) ? '0 : phase + 1'b1;
  assign launch_store = select_ptr_q[launch_slot];
  assign launch_info = info_q[launch_slot][launch_store];
  assign launch = run && !active_q[launch_slot] && complete_q[launch_slot][launch_store]
      && down_slot_free[launch_slot];
  assign launch_children = 9'(launch_info.parents) * 9'(launch_info.points);
  assign launch_target = (launch_children < 9'(kbest_size(
      launch_info.kbest
  ))) ? count_t'(launch_children) : count_t'(kbest_size(
      launch_info.kbest
  ));

  // pick the top two of the slot in turn
  kb_pair_t [K_MAX-1:0] leaf;
  logic final_valid;
  slot_t final_slot;
  rank_t final_first;
  /* verilator lint_off UNUSEDSIGNAL */
  // level 0 has one parent and reads its path through one RAM
  rank_t final_second;
  /* verilator lint_on UNUSEDSIGNAL */
  logic merge_valid;
  slot_t merge_slot;
  kb_pair_t merge_pair;
  kb_select_t [PARENTS-1:0] turn_child;
  logic [PARENTS-1:0] turn_loaded;

  assign turn_child  = child_q[phase][active_store_q[phase]];
  assign turn_loaded = loaded_q[phase][active_store_q[phase]];

  always_comb begin
    leaf = '0;
    for (int unsigned parent = 0; parent < PARENTS; parent++) begin
      leaf[parent].first = '{
          valid: turn_loaded[parent] && turn_child[parent].first.valid,
          distance: turn_child[parent].first.distance,
          parent: rank_t'(parent),
          second: 1'b0,
          symbol: turn_child[parent].first.symbol
      };
      leaf[parent].second = '{
          valid: turn_loaded[parent] && turn_child[parent].second.valid,
          distance: turn_child[parent].second.distance,
          parent: rank_t'(parent),
          second: 1'b1,
          symbol: turn_child[parent].second.symbol
      };
    end
  end

  aly_kb_merge u_merge (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .in_valid    (active_q[phase]),
      .in_slot     (phase),
      .in_leaf     (leaf),
      .final_valid (final_valid),
      .final_slot  (final_slot),
      .final_first (final_first),
      .final_second(final_second),
      .out_valid   (merge_valid),
      .out_slot    (merge_slot),
      .out_pair    (merge_pair)
  );

  // read the winners' paths while the tree result registers
  logic path_write;
  path_addr_t path_write_addr;
  logic [WORD_W-1:0] path_write_word;
  logic path_read;
  logic [WORD_W-1:0] first_word;
  logic [WORD_W-1:0] second_word;

  assign path_write = run && expand_lane_valid[0];
  assign path_write_addr = path_addr(expand_slot, expand_store, expand_rank);
  assign path_read = run && final_valid;

  always_comb begin
    path_write_word = '0;
    for (int unsigned lane = 0; lane < WORD_LANES; lane++) begin
      path_write_word[lane*PATH_W+:PATH_W] = path_word_t'(expand_path[lane]);
    end
  end

  aly_ram_1r1w #(
      .DEPTH(PATH_DEPTH),
      .WIDTH(WORD_W)
  ) u_first_path_ram (
      .clk         (clk),
      .write_enable(path_write),
      .write_addr  (path_write_addr),
      .write_data  (path_write_word),
      .read_enable (path_read),
      .read_addr   (path_addr(final_slot, active_store_q[final_slot], final_first)),
      .read_data   (first_word)
  );

  // One parent per store leaves nothing for a second copy to serve.
  if (PARENTS > 1) begin : g_second_path
    aly_ram_1r1w #(
        .DEPTH(PATH_DEPTH),
        .WIDTH(WORD_W)
    ) u_second_path_ram (
        .clk         (clk),
        .write_enable(path_write),
        .write_addr  (path_write_addr),
        .write_data  (path_write_word),
        .read_enable (path_read),
        .read_addr   (path_addr(final_slot, active_store_q[final_slot], final_second)),
        .read_data   (second_word)
    );
  end else begin : g_one_path
    assign second_word = first_word;
  end

  // count this turn's survivors
  logic take_first;
  logic take_second;
  count_t emitted;
  count_t emitted_next;
  logic round_final;
  logic same_parent;
  store_t merge_store;
  kb_select_t first_parent;
  kb_select_t second_parent;
  kb_path_t first_path;
  kb_path_t second_path;

  assign merge_store = active_store_q[merge_slot];
  assign emitted = emitted_q[merge_slot];
  assign take_first = merge_valid && merge_pair.first.valid;
  assign take_second = take_first && merge_pair.second.valid
      && (emitted + 1'b1 < target_q[merge_slot]);
  assign emitted_next = emitted + count_t'(take_first) + count_t'(take_second);
  assign round_final = !take_second || emitted_next >= target_q[merge_slot];
  assign same_parent = merge_pair.second.parent == merge_pair.first.parent;
  assign first_parent = child_q[merge_slot][merge_store][parent_t'(merge_pair.first.parent)];
  assign second_parent = child_q[merge_slot][merge_store][parent_t'(merge_pair.second.parent)];
  assign first_path = path_unpack(first_word, merge_pair.first.parent[0]);
  assign second_path = path_unpack(second_word, merge_pair.second.parent[0]);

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
    unit[0].distance = first_path.distance;
    unit[0].resid = child_resid(first_path.resid, diag_q[merge_slot], symbol);
    first_zigzag = middle;
    if (same_parent) begin
      unit[1].valid = zigzag_step(middle, points_q[merge_slot], symbol, first_zigzag);
      unit[1].valid = unit[1].valid && unit[0].valid;
      unit[1].distance = first_path.distance;
      unit[1].resid = child_resid(first_path.resid, diag_q[merge_slot], symbol);
    end else begin
      unit[1].valid =
          zigzag_step(second_parent.zigzag, points_q[merge_slot], symbol, second_zigzag);
      unit[1].distance = second_path.distance;
      unit[1].resid = child_resid(second_path.resid, diag_q[merge_slot], symbol);
    end
    unit[1].symbol = symbol;
  end

  // decode reservations, fills and releases
  logic [SLOTS-1:0] reserve;
  logic [SLOTS-1:0] finish;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      reserve[slot] = up_reserve_valid && up_reserve_slot == slot_t'(slot);
      finish[slot]  = run && merge_valid && round_final && merge_slot == slot_t'(slot);
    end
  end

  // track stores, launches and finished selections
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      down_forward_valid <= 1'b0;
      down_lane_valid <= '0;
      down_done <= 1'b0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        fill_ptr_q[slot]   <= store_t'(LEVEL_STORES - 1);
        select_ptr_q[slot] <= '0;
        occupancy_q[slot]  <= '0;
        complete_q[slot]   <= '0;
        for (int unsigned store = 0; store < LEVEL_STORES; store++) begin
          loaded_q[slot][store] <= '0;
        end
      end
    end else if (run) begin
      down_forward_valid <= launch;
      down_lane_valid <= {take_second, take_first};
      down_done <= merge_valid && round_final;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (reserve[slot] != finish[slot]) begin
          occupancy_q[slot] <= reserve[slot] ? occupancy_q[slot] + 1'b1 : occupancy_q[slot] - 1'b1;
        end
        if (up_forward_valid && up_forward_slot == slot_t'(slot)) begin
          fill_ptr_q[slot] <= next_store(fill_ptr_q[slot]);
        end
        if (launch && launch_slot == slot_t'(slot)) begin
          active_q[slot] <= 1'b1;
          select_ptr_q[slot] <= next_store(select_ptr_q[slot]);
        end
        if (finish[slot]) begin
          active_q[slot] <= 1'b0;
        end
        for (int unsigned store = 0; store < LEVEL_STORES; store++) begin
          if (finish[slot] && active_store_q[slot] == store_t'(store)) begin
            complete_q[slot][store] <= 1'b0;
            loaded_q[slot][store]   <= '0;
          end
          if (expand_slot == slot_t'(slot) && expand_store == store_t'(store)) begin
            for (int unsigned parent = 0; parent < PARENTS; parent++) begin
              if (expand_lane_valid[parent%LANES] && pair_match(expand_rank, parent)) begin
                loaded_q[slot][store][parent] <= 1'b1;
              end
            end
            if (expand_done) begin
              complete_q[slot][store] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // load the selection state on launch
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (launch && launch_slot == slot_t'(slot)) begin
        active_store_q[slot] <= launch_store;
        active_id_q[slot] <= launch_info.id;
        target_q[slot] <= launch_target;
        emitted_q[slot] <= '0;
        diag_q[slot] <= launch_info.diag;
        points_q[slot] <= launch_info.points;
      end
      if (run && merge_valid && !round_final && merge_slot == slot_t'(slot)) begin
        emitted_q[slot] <= emitted_next;
      end
    end
  end

  // emit survivors
  assign down_read_valid = run && take_first;
  assign down_read_id = active_id_q[merge_slot];

  always_ff @(posedge clk) begin
    if (launch) begin
      down_forward_slot <= launch_slot;
      down_forward_id   <= launch_info.id;
    end
    if (run && merge_valid) begin
      down_slot  <= merge_slot;
      down_rank  <= rank_t'(emitted);
      down_count <= emitted_next;
    end
    if (run && take_first) begin
      down_entry[0].distance <= merge_pair.first.distance;
      down_entry[0].sym <= first_path.sym;
      down_entry[0].sym[LEVEL] <= merge_pair.first.symbol;
    end
    if (run && take_second) begin
      down_entry[1].distance <= merge_pair.second.distance;
      down_entry[1].sym <= second_path.sym;
      down_entry[1].sym[LEVEL] <= merge_pair.second.symbol;
    end
  end

  // square the new residuals; a level of an absent layer skips the arithmetic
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
  logic update_present;
  logic [1:0] update_absent_q;

  assign update = merge_valid && !round_final;
  assign update_present = run && update && points_q[merge_slot] != 5'd1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_q[0] <= 1'b0;
      update_q[1] <= 1'b0;
      update_absent_q <= '0;
    end else if (run) begin
      update_q[0] <= update;
      update_q[1] <= update_q[0];
      update_absent_q <= {update_absent_q[0], update && points_q[merge_slot] == 5'd1};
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
    end
    if (update_present) begin
      unit_q <= unit;
    end
    if (run && update_q[0]) begin
      update_slot_q[1] <= update_slot_q[0];
      update_same_q[1] <= update_same_q[0];
      update_first_q[1] <= update_first_q[0];
      update_second_q[1] <= update_second_q[0];
      update_first_zigzag_q[1] <= update_first_zigzag_q[0];
      update_second_zigzag_q[1] <= update_second_zigzag_q[0];
    end
    if (run && update_q[0] && !update_absent_q[0]) begin
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        logic [MAG_W:0] magnitude;
        magnitude = resid_magnitude(unit_q[lane].resid);
        unit_valid_q[lane] <= unit_q[lane].valid;
        unit_symbol_q[lane] <= unit_q[lane].symbol;
        unit_distance_q[lane] <= unit_q[lane].distance;
        unit_big_q[lane] <= magnitude[MAG_W];
        unit_square_q[lane] <= magnitude_square(magnitude[MAG_W-1:0]);
      end
    end
  end

  // Store parents from the expansion and refill the ones that gave
  // survivors. Both never hit one store at once, because a store is
  // written only while it is not selecting.
  kb_child_t [LANES-1:0] new_child;

  // Decide each parent's refill once, so a store entry only chooses
  // between it and its own second child.
  logic [PARENTS-1:0] step_parent;
  logic [PARENTS-1:0] step_from_new;
  kb_child_t [PARENTS-1:0] step_second;
  kb_zigzag_t [PARENTS-1:0] step_zigzag;

  always_comb begin
    for (int unsigned parent = 0; parent < PARENTS; parent++) begin
      logic first_hit;
      logic second_hit;
      first_hit = update_first_q[1] == rank_t'(parent);
      second_hit = !update_same_q[1] && update_second_q[1] == rank_t'(parent);
      step_parent[parent] = first_hit || second_hit;
      step_from_new[parent] = first_hit && update_same_q[1];
      step_second[parent] = (first_hit && !update_same_q[1]) ? new_child[0] : new_child[1];
      step_zigzag[parent] = first_hit ? update_first_zigzag_q[1] : update_second_zigzag_q[1];
    end
  end

  always_comb begin
    for (int unsigned lane = 0; lane < LANES; lane++) begin
      new_child[lane].valid = unit_valid_q[lane] && !update_absent_q[1];
      new_child[lane].symbol = unit_symbol_q[lane];
      new_child[lane].distance =
          dist_add(unit_distance_q[lane], square_to_dist(unit_big_q[lane], unit_square_q[lane]));
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned store = 0; store < LEVEL_STORES; store++) begin
        logic hit;
        logic here;
        hit = run && expand_slot == slot_t'(slot) && expand_store == store_t'(store);
        here = run && update_q[1] && update_slot_q[1] == slot_t'(slot)
            && active_store_q[slot] == store_t'(store);
        if (run && up_forward_valid && up_forward_slot == slot_t'(slot) && next_store(
                fill_ptr_q[slot]
            ) == store_t'(store)) begin
          info_q[slot][store].id <= up_forward_id;
        end
        if (hit && expand_done) begin
          info_q[slot][store].parents <= expand_count;
          info_q[slot][store].diag <= expand_diag;
          info_q[slot][store].points <= expand_points;
          info_q[slot][store].kbest <= expand_kbest;
        end
        for (int unsigned parent = 0; parent < PARENTS; parent++) begin
          if (hit && expand_lane_valid[parent%LANES] && pair_match(expand_rank, parent)) begin
            child_q[slot][store][parent] <= expand_child[parent%LANES];
          end
          if (here && step_parent[parent]) begin
            child_q[slot][store][parent].first <= step_from_new[parent] ? new_child[0]
                : child_q[slot][store][parent].second;
            child_q[slot][store][parent].second <= step_second[parent];
            child_q[slot][store][parent].zigzag <= step_zigzag[parent];
          end
        end
      end
    end
  end

  // A store can be reserved while its selection still runs, provided that
  // selection ends before the first new parent leaves the expansion. This
  // level launches a slot one cycle before the upstream level does, so two
  // turns or fewer are left exactly when four or fewer survivors are. The
  // free flags use registered state only, so no launch waits on another
  // level's launch in the same cycle.
  logic [SLOTS-1:0] ending;

  always_comb begin
    busy = |active_q;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      ending[slot] = active_q[slot] && 32'(target_q[slot]) <= 32'(emitted_q[slot]) + EARLY_LEFT;
      up_slot_free[slot] = occupancy_q[slot] < OCCUPANCY_W'(LEVEL_STORES)
          || (EARLY_RESERVE && occupancy_q[slot] == OCCUPANCY_W'(LEVEL_STORES) && ending[slot]);
      busy = busy || occupancy_q[slot] != '0;
    end
  end

endmodule
