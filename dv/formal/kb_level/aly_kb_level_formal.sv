// K-best level selection proof harness

module aly_kb_level_formal
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter  int unsigned NUM_LAYERS    = 2,
    parameter  int unsigned LEVEL         = 1,
    parameter  int unsigned PARENTS       = 2,
    parameter  bit          EARLY_RESERVE = 1'b1,
    parameter  bit          ONE_VECTOR    = 1'b0,
    parameter  bit          TIED          = 1'b0,
    parameter  int unsigned DISTANCE_BITS = DIST_W,
    localparam int unsigned CHILDREN      = 4,
    localparam int unsigned INDEX_W       = 3,
    localparam int unsigned STAGES        = 9,
    localparam int unsigned ROW_BITS      = row_width(LEVEL)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        run,
    input logic                        row_write,
    input vector_id_t                  row_write_id,
    input logic         [ROW_BITS-1:0] row_write_data,
    input logic                        up_forward_valid,
    input slot_t                       up_forward_slot,
    input vector_id_t                  up_forward_id,
    input logic                        up_read_valid,
    input vector_id_t                  up_read_id,
    input logic         [         1:0] up_lane_valid,
    input logic                        up_done,
    input slot_t                       up_slot,
    input rank_t                       up_rank,
    input count_t                      up_count,
    input kb_survivor_t [         1:0] up_entry,
    input logic         [   SLOTS-1:0] down_slot_free,
    input logic                        track_start,
    input logic                        track_two,
    input logic                        track_four,
    input dist_t        [CHILDREN-1:0] track_distance0,
    input dist_t        [CHILDREN-1:0] track_distance1
);

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic [$clog2(STORES)-1:0] store_t;

  typedef struct packed {
    logic  valid;
    dist_t distance;
  } expect_t;

  typedef enum logic [2:0] {
    TRACK_IDLE,
    TRACK_OPEN,
    TRACK_EXPAND,
    TRACK_WAIT,
    TRACK_ACTIVE,
    TRACK_DONE
  } track_e;

  logic [SLOTS-1:0] up_slot_free;
  logic down_forward_valid;
  slot_t down_forward_slot;
  vector_id_t down_forward_id;
  logic down_read_valid;
  vector_id_t down_read_id;
  logic [1:0] down_lane_valid;
  logic down_done;
  slot_t down_slot;
  rank_t down_rank;
  count_t down_count;
  kb_survivor_t [1:0] down_entry;
  logic busy;
  slot_t phase_q;

  // A level reserves a store with the same forward that fills it.
  aly_kb_level #(
      .NUM_LAYERS   (NUM_LAYERS),
      .LEVEL        (LEVEL),
      .PARENTS      (PARENTS),
      .LEVEL_STORES (STORES),
      .EARLY_RESERVE(EARLY_RESERVE)
  ) u_level (
      .clk               (clk),
      .rst_n             (rst_n),
      .run               (run),
      .phase             (phase_q),
      .row_write         (row_write),
      .row_write_id      (row_write_id),
      .row_write_data    (row_write_data),
      .up_reserve_valid  (up_forward_valid),
      .up_reserve_slot   (up_forward_slot),
      .up_forward_valid  (up_forward_valid),
      .up_forward_slot   (up_forward_slot),
      .up_forward_id     (up_forward_id),
      .up_read_valid     (up_read_valid),
      .up_read_id        (up_read_id),
      .up_lane_valid     (up_lane_valid),
      .up_done           (up_done),
      .up_slot           (up_slot),
      .up_rank           (up_rank),
      .up_count          (up_count),
      .up_entry          (up_entry),
      .up_slot_free      (up_slot_free),
      .down_slot_free    (down_slot_free),
      .down_forward_valid(down_forward_valid),
      .down_forward_slot (down_forward_slot),
      .down_forward_id   (down_forward_id),
      .down_read_valid   (down_read_valid),
      .down_read_id      (down_read_id),
      .down_lane_valid   (down_lane_valid),
      .down_done         (down_done),
      .down_slot         (down_slot),
      .down_rank         (down_rank),
      .down_count        (down_count),
      .down_entry        (down_entry),
      .busy              (busy)
  );

  // turn on the engine's common phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (run) begin
      phase_q <= (phase_q == slot_t'(SLOTS - 1)) ? '0 : phase_q + 1'b1;
    end
  end

  // The step count is a constant at every call, so no divider is built.
  function automatic slot_t slot_add(slot_t slot, int unsigned steps);
    logic [SLOT_W:0] sum;
    sum = (SLOT_W + 1)'(slot) + (SLOT_W + 1)'(steps % SLOTS);
    return slot_t'((sum >= (SLOT_W + 1)'(SLOTS)) ? sum - (SLOT_W + 1)'(SLOTS) : sum);
  endfunction

  function automatic store_t next_store(store_t store);
    return (store == store_t'(STORES - 1)) ? '0 : store + 1'b1;
  endfunction

  // reset once, in the first cycle, and keep the tracked vector's children fixed
  logic first_q = 1'b1;
  logic track_two_q;
  logic track_four_q;
  dist_t [1:0][CHILDREN-1:0] distance_q;
  dist_t [1:0][CHILDREN-1:0] distance;

  assign distance = {track_distance1, track_distance0};

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    track_two_q <= track_two;
    track_four_q <= track_four;
    distance_q <= distance;
  end

  // child k of parent p of the tracked vector
  logic [1:0] parents;
  index_t points;
  index_t target;

  assign parents = track_two ? 2'd2 : 2'd1;
  assign points  = track_four ? index_t'(4) : index_t'(2);
  assign target  = (track_two || track_four) ? index_t'(4) : index_t'(2);

  function automatic expect_t child(logic parent, index_t index);
    expect_t result;
    result.valid = 32'(parent) < 32'(parents) && index < points;
    result.distance = distance[parent][index[1:0]];
    return result;
  endfunction

  function automatic logic child_matches(kb_child_t actual, expect_t expected);
    return actual.valid == expected.valid && (!expected.valid || actual.distance == expected.distance);
  endfunction

  // follow the tracked vector from its forward to its last turn
  track_e state_q;
  slot_t track_slot_q;
  store_t track_store_q;
  logic [3:0] age_q;
  logic track_push;
  logic track_lanes;
  logic track_written;
  logic track_launch;
  logic track_turn;

  assign track_push = run && up_forward_valid && track_start && state_q == TRACK_IDLE;
  assign track_lanes = run && state_q == TRACK_OPEN && |up_lane_valid && up_slot == track_slot_q;
  assign track_written = run && state_q == TRACK_EXPAND && age_q == 4'(STAGES - 1);
  assign track_launch = u_level.launch && u_level.launch_slot == track_slot_q &&
      u_level.launch_store == track_store_q && state_q == TRACK_WAIT;
  assign track_turn = run && u_level.merge_valid && u_level.merge_slot == track_slot_q &&
      state_q == TRACK_ACTIVE;

  // the model: next child of each parent, survivors so far and the refill in flight
  index_t [1:0] next_q;
  index_t emitted_q;
  logic [1:0] refill_q;
  logic refill_first_q;
  logic refill_second_q;
  expect_t [1:0] head;
  logic [1:0] open;
  logic best;
  index_t [1:0] after_first;
  expect_t [1:0] head_after;
  logic second_open;
  logic second_best;
  index_t [1:0] after_second;
  logic take_second;
  logic last_turn;

  always_comb begin
    for (int unsigned p = 0; p < 2; p++) begin
      head[p] = child(p[0], next_q[p]);
      open[p] = head[p].valid;
    end
    best = open[1] && (!open[0] || head[1].distance < head[0].distance);
    after_first = next_q;
    after_first[best] = next_q[best] + 1'b1;
    for (int unsigned p = 0; p < 2; p++) begin
      head_after[p] = child(p[0], after_first[p]);
    end
    second_open = head_after[0].valid || head_after[1].valid;
    second_best = head_after[1].valid &&
        (!head_after[0].valid || head_after[1].distance < head_after[0].distance);
    take_second = second_open && emitted_q + 1'b1 < target;
    after_second = after_first;
    if (take_second) begin
      after_second[second_best] = after_first[second_best] + 1'b1;
    end
    last_turn = !(take_second && emitted_q + 3'd2 < target);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= TRACK_IDLE;
      next_q    <= '0;
      emitted_q <= '0;
      refill_q  <= '0;
    end else if (run) begin
      refill_q <= {refill_q[0], track_turn && !last_turn};
      case (state_q)
        TRACK_IDLE: begin
          if (track_push) begin
            state_q <= TRACK_OPEN;
            track_slot_q <= up_forward_slot;
            track_store_q <= next_store(u_level.fill_ptr_q[up_forward_slot]);
          end
        end
        TRACK_OPEN: begin
          if (track_lanes) begin
            state_q <= TRACK_EXPAND;
            age_q   <= '0;
          end
        end
        TRACK_EXPAND: begin
          age_q <= age_q + 1'b1;
          if (track_written) begin
            state_q <= TRACK_WAIT;
          end
        end
        TRACK_WAIT: begin
          if (track_launch) begin
            state_q <= TRACK_ACTIVE;
          end
        end
        TRACK_ACTIVE: begin
          if (track_turn) begin
            next_q <= after_second;
            emitted_q <= emitted_q + 1'b1 + index_t'(take_second);
            refill_first_q <= best;
            refill_second_q <= second_best;
            if (last_turn) begin
              state_q <= TRACK_DONE;
            end
          end
        end
        default: begin
        end
      endcase
    end
  end

  // children that the refill of the last turn brings, by lane
  expect_t [1:0] refill_child;

  always_comb begin
    if (refill_first_q == refill_second_q) begin
      refill_child[0] = child(refill_first_q, next_q[refill_first_q]);
      refill_child[1] = child(refill_first_q, next_q[refill_first_q] + 1'b1);
    end else begin
      refill_child[0] = child(refill_first_q, next_q[refill_first_q] + 1'b1);
      refill_child[1] = child(refill_second_q, next_q[refill_second_q] + 1'b1);
    end
  end

  // Environment: reset comes once, the tracked vector's children stay fixed,
  // fit DISTANCE_BITS and come in non-decreasing distance per parent, and
  // the upstream level keeps its phase and pair rules (a_reserve_phase,
  // a_lane_phase and a_lane_pairs in aly_kb_level_checker). With two
  // parents per store each vector's parents therefore come as one pair
  // with its done.
  always_comb begin
    assume (first_q != rst_n);
    if (!first_q) begin
      assume (track_two == track_two_q && track_four == track_four_q);
      assume (distance == distance_q);
    end
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned k = 0; k < CHILDREN; k++) begin
        if (k + 1 < CHILDREN) begin
          assume (distance[p][k] <= distance[p][k+1]);
        end
        assume (64'(distance[p][k]) < (64'(1) << DISTANCE_BITS));
      end
    end
    if (rst_n && run && up_forward_valid) begin
      assume (up_forward_slot == slot_add(phase_q, SLOTS - 1));
    end
    if (rst_n && run && (|up_lane_valid || up_done)) begin
      assume (up_slot == slot_add(phase_q, 1));
    end
    if (rst_n && run && |up_lane_valid) begin
      assume (up_lane_valid[0] && !up_rank[0] && (up_lane_valid[1] || up_done) &&
          32'(up_rank) + 32'(up_lane_valid[0]) + 32'(up_lane_valid[1]) <= PARENTS &&
          (32'(up_rank) + 32'(up_lane_valid[0]) + 32'(up_lane_valid[1]) < PARENTS || up_done));
    end
    if (rst_n && track_lanes) begin
      assume (up_lane_valid[1] == track_two);
    end
  end

  // The expansion and the next-child arithmetic are cut loose. Every round
  // of another vector finds a candidate (a_round_finds), the tracked
  // parents leave the expansion with their first two children, and each
  // refill of the tracked vector brings the next children in order.
  always_comb begin
    if (rst_n && run && u_level.merge_valid && !track_turn) begin
      assume (u_level.merge_pair.first.valid);
    end
    if (rst_n && track_written) begin
      assume (u_level.expand_count == count_t'(parents) && u_level.expand_points == 5'(points));
      assume (u_level.expand_kbest == KBEST_4);
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (u_level.expand_lane_valid[lane]) begin
          assume (child_matches(u_level.expand_child[lane].first, child(lane[0], index_t'(0))));
          assume (child_matches(u_level.expand_child[lane].second, child(lane[0], index_t'(1))));
        end
      end
    end
    if (rst_n && run && refill_q[1]) begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        assume (child_matches(u_level.new_child[lane], refill_child[lane]));
      end
    end
  end

  // Each turn of the tracked vector takes the smallest keys left, in key
  // order (distance, parent rank, child rank), and the vector ends after
  // exactly min(K, parents x points) survivors.
  function automatic logic pair_expected(kb_pair_t pair);
    return pair.first.valid && pair.first.parent == rank_t'(best) && !pair.first.second &&
        pair.first.distance == head[best].distance && pair.second.valid == second_open &&
        (!second_open || (pair.second.parent == rank_t'(second_best) &&
        pair.second.second == (second_best == best) &&
        pair.second.distance == head_after[second_best].distance));
  endfunction

  a_turn_pair :
  assert property (@(posedge clk) !(rst_n && track_turn) || (u_level.take_first &&
      pair_expected(
      u_level.merge_pair
  ) && u_level.take_second == take_second));

  a_turn_count :
  assert property (@(posedge clk) !(rst_n && track_turn) || u_level.round_final == last_turn);

  // no child left has a smaller key than a survivor of the turn
  logic model_bad;

  always_comb begin
    model_bad = 1'b0;
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned index = 0; index < CHILDREN; index++) begin
        expect_t other;
        other = child(p[0], index_t'(index));
        if (other.valid && index_t'(index) >= next_q[p] && (other.distance < head[best].distance
            || (other.distance == head[best].distance && p < 32'(best)))) begin
          model_bad = 1'b1;
        end
        if (take_second && other.valid && index_t'(index) >= after_first[p] &&
            (other.distance < head_after[second_best].distance ||
            (other.distance == head_after[second_best].distance && p < 32'(second_best)))) begin
          model_bad = 1'b1;
        end
      end
    end
  end

  a_turn_smallest :
  assert property (@(posedge clk) !(rst_n && track_turn) || !model_bad);

  // The induction is strengthened by lemmas on the level's own state. The
  // upstream phase rules lock every pipeline stage to a slot, so each lemma
  // names the phase at which a slot sits in each stage.
  logic [7:0] level_bad;

  always_comb begin
    level_bad = '0;

    // expansion stages carry one pair with its done, in the slot of their phase
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      slot_t slot;
      store_t store;
      slot  = u_level.u_expand.meta_q[stage].slot;
      store = u_level.u_expand.meta_q[stage].buffer;
      if (u_level.u_expand.done_q[stage] && !u_level.u_expand.lanes_q[stage][0]) begin
        level_bad[0] = 1'b1;
      end
      if (|u_level.u_expand.lanes_q[stage] && (!u_level.u_expand.lanes_q[stage][0] ||
          !u_level.u_expand.done_q[stage] || u_level.u_expand.meta_q[stage].rank != '0 ||
          slot != slot_add(phase_q, 2 * SLOTS - stage))) begin
        level_bad[0] = 1'b1;
      end

      // a pair for the selecting store is of a vector reserved early
      if (|u_level.u_expand.lanes_q[stage] && 32'(slot) < SLOTS && u_level.active_q[slot] &&
          u_level.active_store_q[slot] == store && (stage > 2 ||
          32'(u_level.target_q[slot]) > 32'(u_level.emitted_q[slot]) + 2)) begin
        level_bad[1] = 1'b1;
      end
    end

    // the selection loop of a slot, stage by stage
    if (u_level.update_q[0] && (u_level.update_slot_q[0] != slot_add(phase_q, SLOTS - 3) ||
        !u_level.active_q[u_level.update_slot_q[0]])) begin
      level_bad[2] = 1'b1;
    end
    if (u_level.update_q[1] && (u_level.update_slot_q[1] != slot_add(phase_q, SLOTS - 4) ||
        !u_level.active_q[u_level.update_slot_q[1]])) begin
      level_bad[2] = 1'b1;
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (u_level.active_q[slot]) begin
        if (phase_q == slot_add(slot_t'(slot), 1) && !u_level.u_merge.valid_q) begin
          level_bad[3] = 1'b1;
        end
        if (phase_q == slot_add(slot_t'(slot), 2) && !u_level.merge_valid) begin
          level_bad[3] = 1'b1;
        end
        if (phase_q == slot_add(slot_t'(slot), 3) && !u_level.update_q[0]) begin
          level_bad[3] = 1'b1;
        end
        if (phase_q == slot_add(slot_t'(slot), 4) && !u_level.update_q[1]) begin
          level_bad[3] = 1'b1;
        end
      end

      // a selection stops at its target, which is at most K
      if (u_level.active_q[slot] && (32'(u_level.target_q[slot]) > K_MAX ||
          (u_level.emitted_q[slot] >= u_level.target_q[slot] && u_level.emitted_q[slot] != '0))) begin
        level_bad[6] = 1'b1;
      end

      // a store is complete exactly when its parents are in
      for (int unsigned store = 0; store < STORES; store++) begin
        if (u_level.complete_q[slot][store] != u_level.loaded_q[slot][store][0] ||
            (u_level.loaded_q[slot][store][1] && !u_level.loaded_q[slot][store][0])) begin
          level_bad[4] = 1'b1;
        end
      end

      // a vector reserved early waits for a selection with two turns left at most
      if (u_level.u_order_checker.up_open_q[slot] && u_level.active_q[slot] &&
          u_level.fill_ptr_q[slot] == u_level.active_store_q[slot] &&
          32'(u_level.target_q[slot]) > 32'(u_level.emitted_q[slot]) +
          ((phase_q == slot_add(slot_t'(slot), 1) || phase_q == slot_add(slot_t'(slot), 2))
          ? 4 : 2)) begin
        level_bad[5] = 1'b1;
      end
    end
  end

  a_level_state :
  assert property (@(posedge clk) !rst_n || level_bad == '0);

  // the tracked vector in each of its states
  logic [7:0] track_bad;
  logic track_in_store;
  logic track_selecting;

  assign track_selecting = u_level.active_q[track_slot_q] &&
      u_level.active_store_q[track_slot_q] == track_store_q;

  always_comb begin
    logic [1:0] taken;
    track_bad = '0;
    track_in_store = state_q == TRACK_WAIT || state_q == TRACK_ACTIVE;

    // model counts
    if (32'(emitted_q) != 32'(next_q[0]) + 32'(next_q[1]) || (!track_two && next_q[1] != '0) ||
        next_q[0] > points || next_q[1] > points || emitted_q > target ||
        (state_q != TRACK_ACTIVE && state_q != TRACK_DONE && emitted_q != '0) ||
        (state_q == TRACK_ACTIVE && emitted_q >= target) ||
        (state_q == TRACK_DONE && emitted_q != target) ||
        (state_q > TRACK_DONE) || (state_q != TRACK_IDLE && 32'(track_slot_q) >= SLOTS)) begin
      track_bad[0] = 1'b1;
    end
    if (refill_q != '0 && (state_q != TRACK_ACTIVE ||
        refill_q != {phase_q == slot_add(track_slot_q, 4), phase_q == slot_add(track_slot_q, 3)}))
        begin
      track_bad[0] = 1'b1;
    end
    if (state_q == TRACK_ACTIVE && (phase_q == slot_add(track_slot_q, 3) ||
        phase_q == slot_add(track_slot_q, 4)) && refill_q == '0) begin
      track_bad[0] = 1'b1;
    end
    if (refill_q != '0 && !track_two && (refill_first_q || refill_second_q)) begin
      track_bad[0] = 1'b1;
    end

    // open: the forward is in, its pair is not
    if (state_q == TRACK_OPEN && (!u_level.u_order_checker.up_open_q[track_slot_q] ||
        u_level.fill_ptr_q[track_slot_q] != track_store_q)) begin
      track_bad[1] = 1'b1;
    end

    // in the expansion at the stage of its age
    if (state_q == TRACK_EXPAND && (32'(age_q) >= STAGES ||
        u_level.u_expand.lanes_q[age_q] != {track_two, 1'b1} ||
        u_level.u_expand.meta_q[age_q].slot != track_slot_q ||
        u_level.u_expand.meta_q[age_q].buffer != track_store_q)) begin
      track_bad[2] = 1'b1;
    end

    // no other pair for its store, and no stale store before it is written
    for (int unsigned stage = 0; stage < STAGES; stage++) begin
      if ((state_q == TRACK_OPEN || state_q == TRACK_EXPAND || track_in_store) &&
          !(state_q == TRACK_EXPAND && 4'(stage) == age_q) &&
          !(state_q == TRACK_ACTIVE) &&
          |u_level.u_expand.lanes_q[stage] &&
          u_level.u_expand.meta_q[stage].slot == track_slot_q &&
          u_level.u_expand.meta_q[stage].buffer == track_store_q) begin
        track_bad[3] = 1'b1;
      end
    end
    if ((state_q == TRACK_OPEN || state_q == TRACK_EXPAND) && !track_selecting &&
        u_level.complete_q[track_slot_q][track_store_q]) begin
      track_bad[3] = 1'b1;
    end

    // in its store, waiting or selecting
    if (track_in_store && (!u_level.complete_q[track_slot_q][track_store_q] ||
        u_level.loaded_q[track_slot_q][track_store_q] != {track_two, 1'b1})) begin
      track_bad[4] = 1'b1;
    end
    if (state_q == TRACK_WAIT && (track_selecting ||
        u_level.info_q[track_slot_q][track_store_q].parents != count_t'(parents) ||
        u_level.info_q[track_slot_q][track_store_q].points != 5'(points) ||
        u_level.info_q[track_slot_q][track_store_q].kbest != KBEST_4)) begin
      track_bad[4] = 1'b1;
    end
    if (state_q == TRACK_ACTIVE && (!track_selecting ||
        u_level.target_q[track_slot_q] != count_t'(target) ||
        u_level.emitted_q[track_slot_q] != count_t'(emitted_q))) begin
      track_bad[5] = 1'b1;
    end

    // each parent holds its next two children, or those before the last
    // turn until its refill lands
    for (int unsigned p = 0; p < PARENTS; p++) begin
      index_t index;
      taken = '0;
      if (refill_q != '0) begin
        taken = 2'(refill_first_q == p[0]) + 2'(refill_second_q == p[0]);
      end
      index = next_q[p] - index_t'(taken);
      if (track_in_store && p < 32'(parents) && (!child_matches(
              u_level.child_q[track_slot_q][track_store_q][p].first, child(p[0], index)
          ) || !child_matches(
              u_level.child_q[track_slot_q][track_store_q][p].second, child(p[0], index + 1'b1)
          ))) begin
        track_bad[6] = 1'b1;
      end
    end

    // the selection loop holds the turn and the refill of the tracked vector
    if (state_q == TRACK_ACTIVE) begin
      if (phase_q == slot_add(track_slot_q, 1) && !pair_expected(u_level.u_merge.final_best)) begin
        track_bad[7] = 1'b1;
      end
      if (phase_q == slot_add(track_slot_q, 2) && !pair_expected(u_level.merge_pair)) begin
        track_bad[7] = 1'b1;
      end
      for (int unsigned stage = 0; stage < 2; stage++) begin
        if (refill_q[stage] && (u_level.update_first_q[stage] != rank_t'(refill_first_q) ||
            u_level.update_second_q[stage] != rank_t'(refill_second_q) ||
            u_level.update_same_q[stage] != (refill_first_q == refill_second_q))) begin
          track_bad[7] = 1'b1;
        end
      end
    end
  end

  a_track_state :
  assert property (@(posedge clk) !rst_n || track_bad == '0);

  // A witness of the last turn needs only the tracked vector with fixed
  // distances, and the solver finds it far faster that way. Tied distances
  // give a bounded run that a fault in the tie rule must fail.
  always_comb begin
    if (ONE_VECTOR && rst_n) begin
      assume (run && down_slot_free == '1);
      assume (!up_forward_valid || track_start);
      assume (track_two && track_four);
      if (TIED) begin
        assume (distance == {24'd3, 24'd2, 24'd1, 24'd0, 24'd3, 24'd2, 24'd1, 24'd0});
      end else begin
        assume (distance == {24'd7, 24'd5, 24'd3, 24'd1, 24'd6, 24'd4, 24'd2, 24'd0});
      end
    end
  end

  c_done :
  cover property (@(posedge clk) rst_n && track_turn && track_two && track_four && last_turn);

endmodule
