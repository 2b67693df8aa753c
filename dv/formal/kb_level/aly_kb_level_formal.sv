// K-best level selection proof harness

module aly_kb_level_formal
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter  int unsigned NUM_LAYERS = 2,
    parameter  int unsigned LEVEL      = 1,
    parameter  int unsigned PARENTS    = 2,
    parameter  bit          ONE_VECTOR = 1'b0,
    localparam int unsigned CHILDREN   = 4,
    localparam int unsigned INDEX_W    = 3,
    localparam int unsigned ROW_BITS   = row_width(LEVEL)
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
    input vector_id_t                  track_id,
    input logic                        track_two,
    input logic                        track_four,
    input dist_t        [CHILDREN-1:0] track_distance0,
    input dist_t        [CHILDREN-1:0] track_distance1
);

  typedef logic [INDEX_W-1:0] index_t;

  typedef struct packed {
    logic  valid;
    dist_t distance;
  } expect_t;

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

  aly_kb_level #(
      .NUM_LAYERS   (NUM_LAYERS),
      .LEVEL        (LEVEL),
      .PARENTS      (PARENTS),
      .LEVEL_STORES (STORES),
      .EARLY_RESERVE(1'b1)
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

  // every level turns on the engine's common phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (run) begin
      phase_q <= (phase_q == slot_t'(SLOTS - 1)) ? '0 : phase_q + 1'b1;
    end
  end

  // reset once, in the first cycle, and keep the tracked vector's children fixed
  logic first_q = 1'b1;
  vector_id_t track_id_q;
  logic track_two_q;
  logic track_four_q;
  dist_t [1:0][CHILDREN-1:0] distance_q;
  dist_t [1:0][CHILDREN-1:0] distance;

  assign distance = {track_distance1, track_distance0};

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    track_id_q <= track_id;
    track_two_q <= track_two;
    track_four_q <= track_four;
    distance_q <= distance;
  end

  always_comb begin
    assume (first_q != rst_n);
    if (!first_q) begin
      assume (track_id == track_id_q && track_two == track_two_q && track_four == track_four_q);
      assume (distance == distance_q);
    end
    for (int unsigned p = 0; p < 2; p++) begin
      for (int unsigned k = 0; k + 1 < CHILDREN; k++) begin
        assume (distance[p][k] <= distance[p][k+1]);
      end
    end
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
  logic  push;
  logic  track_push;
  logic  track_open_q;
  logic  track_seen_q;
  slot_t track_slot_q;
  logic  track_lanes;
  logic  expand_track;
  logic  track_loaded_q;
  logic  track_active;
  logic  track_turn;
  logic  track_done_q;

  assign push = run && up_forward_valid;
  assign track_push = push && up_forward_id == track_id;
  assign track_lanes = run && track_open_q && up_slot == track_slot_q && (up_done || |up_lane_valid);
  assign expand_track = run && |u_level.expand_lane_valid &&
      u_level.info_q[u_level.expand_slot][u_level.expand_store].id == track_id && track_seen_q &&
      !track_loaded_q;
  assign track_active = track_seen_q && u_level.active_q[track_slot_q] &&
      u_level.active_id_q[track_slot_q] == track_id;
  assign track_turn = run && u_level.merge_valid && u_level.merge_slot == track_slot_q &&
      track_active;

  // Offer the tracked id once, send its parents as one pair of ranks 0 and
  // 1 with its done, send parents only between a forward and its done, and
  // reserve a store only while one is empty, because early reservation
  // relies on the timing of the real upstream level. The children of other
  // vectors are free, so their rounds are assumed to find a candidate, as
  // aly_kb_level_checker asserts in simulation.
  always_comb begin
    if (rst_n && up_forward_valid && track_seen_q) begin
      assume (up_forward_id != track_id);
    end
    if (rst_n && track_lanes) begin
      assume (up_lane_valid[0] && up_done && up_rank == '0 && up_lane_valid[1] == track_two);
    end
    if (rst_n && up_forward_valid) begin
      assume (32'(u_level.occupancy_q[up_forward_slot]) < STORES);
    end
    if (rst_n && run && |up_lane_valid) begin
      assume (u_level.u_order_checker.up_open_q[up_slot]);
    end
    if (rst_n && run && u_level.merge_valid && !track_turn) begin
      assume (u_level.merge_pair.first.valid);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_open_q <= 1'b0;
      track_seen_q <= 1'b0;
    end else begin
      if (track_push) begin
        track_open_q <= 1'b1;
        track_seen_q <= 1'b1;
        track_slot_q <= up_forward_slot;
      end else if (track_lanes && up_done) begin
        track_open_q <= 1'b0;
      end
    end
  end

  // The expansion and the next-child arithmetic are cut loose. The tracked
  // parents enter with their first two children and each refill brings the
  // next children in order.
  always_comb begin
    if (rst_n && expand_track) begin
      assume (u_level.expand_done && u_level.expand_lane_valid[1] == track_two);
      assume (u_level.expand_count == count_t'(parents) && u_level.expand_points == 5'(points));
      assume (u_level.expand_kbest == KBEST_4);
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (u_level.expand_lane_valid[lane]) begin
          assume (child_matches(u_level.expand_child[lane].first, child(lane[0], index_t'(0))));
          assume (child_matches(u_level.expand_child[lane].second, child(lane[0], index_t'(1))));
        end
      end
    end
  end

  // the model: next child of each parent and survivors so far
  index_t [1:0] next_q;
  index_t emitted_q;
  expect_t [1:0] head;
  logic [1:0] open;
  logic best;
  index_t [1:0] after_first;
  expect_t [1:0] head_after;
  logic second_open;
  logic second_best;
  index_t [1:0] after_second;
  logic take_second;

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
  end

  // refills in flight, as the selection loop's two stages after a turn
  logic [1:0] refill_q;
  logic [1:0] refill_first_q;
  logic [1:0] refill_second_q;
  index_t [1:0][1:0] before_q;
  expect_t [1:0][1:0] refill_child_q;
  expect_t [1:0] refill_child;

  always_comb begin
    if (best == second_best) begin
      refill_child[0] = child(best, after_second[best]);
      refill_child[1] = child(best, after_second[best] + 1'b1);
    end else begin
      refill_child[0] = child(best, after_second[best] + 1'b1);
      refill_child[1] = child(second_best, after_second[second_best] + 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      track_loaded_q <= 1'b0;
      track_done_q <= 1'b0;
      next_q <= '0;
      emitted_q <= '0;
      refill_q <= '0;
    end else begin
      if (expand_track) begin
        track_loaded_q <= 1'b1;
      end
      if (run) begin
        refill_q <= {refill_q[0], track_turn && take_second && emitted_q + 3'd2 < target};
        before_q[1] <= before_q[0];
        refill_child_q[1] <= refill_child_q[0];
        refill_first_q[1] <= refill_first_q[0];
        refill_second_q[1] <= refill_second_q[0];
      end
      if (track_turn) begin
        next_q <= after_second;
        emitted_q <= emitted_q + 1'b1 + index_t'(take_second);
        before_q[0] <= next_q;
        refill_child_q[0] <= refill_child;
        refill_first_q[0] <= best;
        refill_second_q[0] <= second_best;
        if (!(take_second && emitted_q + 3'd2 < target)) begin
          track_done_q <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && run && refill_q[1]) begin
      assume (u_level.new_child[0].valid == refill_child_q[1][0].valid);
      assume (u_level.new_child[1].valid == refill_child_q[1][1].valid);
      assume (u_level.new_child[0].distance == refill_child_q[1][0].distance);
      assume (u_level.new_child[1].distance == refill_child_q[1][1].distance);
    end
  end

  // Each turn of the tracked vector takes the smallest keys left in order,
  // (distance, parent rank, child rank), and the vector ends after exactly
  // min(K, parents x points) survivors.
  // A witness of the last turn needs only the tracked vector with fixed
  // distances, and the solver finds it far faster that way.
  always_comb begin
    if (ONE_VECTOR && rst_n) begin
      assume (run && down_slot_free == '1);
      assume (!up_forward_valid || up_forward_id == track_id);
      assume (track_two && track_four);
      assume (distance == {24'd7, 24'd5, 24'd3, 24'd1, 24'd6, 24'd4, 24'd2, 24'd0});
    end
  end

  a_turn_first :
  assert property (@(posedge clk) !(rst_n && track_turn) ||
      (u_level.take_first && u_level.merge_pair.first.parent == rank_t'(best) &&
      u_level.merge_pair.first.distance == head[best].distance));

  a_turn_second :
  assert property (@(posedge clk) !(rst_n && track_turn) ||
      (u_level.take_second == take_second && (!take_second ||
      (u_level.merge_pair.second.parent == rank_t'(second_best) &&
      u_level.merge_pair.second.distance == head_after[second_best].distance))));

  a_turn_count :
  assert property (@(posedge clk) !(rst_n && track_turn) ||
      u_level.round_final == !(take_second && emitted_q + 3'd2 < target));

  a_turn_after_done :
  assert property (@(posedge clk) !(rst_n && track_turn) || !track_done_q);

  // The tree result of the tracked vector is its top two while it is held,
  // also while the engine is frozen.
  function automatic logic pair_expected(kb_pair_t pair);
    return pair.first.valid && pair.first.parent == rank_t'(best) &&
        pair.first.distance == head[best].distance && pair.second.valid == second_open &&
        (!second_open || (pair.second.parent == rank_t'(second_best) &&
        pair.second.distance == head_after[second_best].distance));
  endfunction

  a_tree_held :
  assert property (@(posedge clk) !(rst_n && u_level.u_merge.valid_q &&
      u_level.u_merge.slot_q == track_slot_q && track_active && !track_done_q) ||
      pair_expected(
      u_level.u_merge.final_best
  ));

  a_pair_held :
  assert property (@(posedge clk) !(rst_n && u_level.merge_valid &&
      u_level.merge_slot == track_slot_q && track_active && !track_done_q) ||
      pair_expected(
      u_level.merge_pair
  ));

  // Strengthen the induction: the tracked store holds each parent's next
  // two children, as they were before the last turn until its refill lands.
  logic store_bad;

  always_comb begin
    int unsigned waiting;
    store_bad = 1'b0;
    waiting   = 0;
    for (int unsigned store = 0; store < STORES; store++) begin
      if (track_seen_q && u_level.complete_q[track_slot_q][store] &&
          u_level.info_q[track_slot_q][store].id == track_id &&
          !(u_level.active_q[track_slot_q] && u_level.active_store_q[track_slot_q] == 1'(store))) begin
        waiting++;
      end
    end
    if (waiting != 32'(track_loaded_q && !track_done_q && !track_active)) begin
      store_bad = 1'b1;
    end
    for (int unsigned store = 0; store < STORES; store++) begin
      logic here;
      here = track_loaded_q && !track_done_q &&
          (track_active ? u_level.active_store_q[track_slot_q] == 1'(store) :
          u_level.complete_q[track_slot_q][store] &&
          u_level.info_q[track_slot_q][store].id == track_id);
      if (here && !track_active && (u_level.info_q[track_slot_q][store].parents != count_t'(parents)
          || u_level.info_q[track_slot_q][store].points != 5'(points)
          || u_level.info_q[track_slot_q][store].kbest != KBEST_4)) begin
        store_bad = 1'b1;
      end
      if (here && track_active && (u_level.target_q[track_slot_q] != count_t'(target)
          || u_level.emitted_q[track_slot_q] != count_t'(emitted_q))) begin
        store_bad = 1'b1;
      end
      if (here) begin
        for (int unsigned p = 0; p < PARENTS; p++) begin
          index_t index;
          index = (|refill_q) ? (refill_q[1] ? before_q[1][p] : before_q[0][p]) : next_q[p];
          if (u_level.loaded_q[track_slot_q][store][p] != (p < 32'(parents))) begin
            store_bad = 1'b1;
          end
          if (p < 32'(parents) && (!child_matches(
                  u_level.child_q[track_slot_q][store][p].first, child(p[0], index)
              ) || !child_matches(
                  u_level.child_q[track_slot_q][store][p].second, child(p[0], index + 1'b1)
              ))) begin
            store_bad = 1'b1;
          end
        end
      end
    end
  end

  // The harness's own flags agree, no slot holds more vectors than stores,
  // and every parent in the expansion is for its slot's open store or ahead
  // of the done of its store, never for a complete store.
  logic [3:0] state_bad;

  always_comb begin
    state_bad = '0;
    state_bad[0] = (track_loaded_q && !track_seen_q) || (track_done_q && !track_loaded_q) ||
        (track_open_q && (!track_seen_q || track_loaded_q)) ||
        (track_seen_q && 32'(track_slot_q) >= SLOTS) || emitted_q > target ||
        next_q[0] > points || next_q[1] > points || (|refill_q && track_done_q) ||
        4'(emitted_q) != 4'(next_q[0]) + 4'(next_q[1]) || (!track_two && next_q[1] != '0) ||
        (|refill_q && emitted_q == '0) ||
        (!track_loaded_q && emitted_q != '0) || (track_loaded_q && !track_done_q &&
        emitted_q >= target) || (track_done_q && emitted_q != target) ||
        (!track_active && !track_done_q && emitted_q != '0) ||
        (track_open_q && !u_level.u_order_checker.up_open_q[track_slot_q]) || (track_open_q &&
        u_level.info_q[track_slot_q][u_level.fill_ptr_q[track_slot_q]].id != track_id);
    for (int unsigned stage = 0; stage < 2; stage++) begin
      if (refill_q[stage] && (!track_active || !u_level.update_q[stage] ||
          u_level.update_slot_q[stage] != track_slot_q ||
          u_level.update_first_q[stage] != rank_t'(refill_first_q[stage]) ||
          u_level.update_same_q[stage] != (refill_first_q[stage] == refill_second_q[stage]) ||
          u_level.update_second_q[stage] != rank_t'(refill_second_q[stage]))) begin
        state_bad[0] = 1'b1;
      end
      if (!refill_q[stage] && track_active && u_level.update_q[stage] &&
          u_level.update_slot_q[stage] == track_slot_q) begin
        state_bad[0] = 1'b1;
      end
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      logic mine;
      int unsigned copies;
      mine = track_seen_q && slot_t'(slot) == track_slot_q;
      if (32'(u_level.occupancy_q[slot]) > STORES) begin
        state_bad[1] = 1'b1;
      end
      if (u_level.active_q[slot] && u_level.active_id_q[slot] == track_id &&
          (!mine || !track_loaded_q || track_done_q)) begin
        state_bad[1] = 1'b1;
      end
      copies = 0;
      for (int unsigned index = 0; index < STORES + 1; index++) begin
        if (index < 32'(u_level.u_order_checker.count_q[slot]) &&
            u_level.u_order_checker.ids_q[slot][index] == track_id) begin
          copies++;
        end
      end
      if (copies > 1 || (copies == 1 && (!mine || track_done_q || (track_active &&
          !(down_forward_valid && down_forward_id == track_id))))) begin
        state_bad[1] = 1'b1;
      end
      if (mine && !track_active && !track_done_q && copies != 1) begin
        state_bad[1] = 1'b1;
      end
    end
    for (int unsigned stage = 0; stage < 9; stage++) begin
      slot_t slot;
      logic [$clog2(STORES)-1:0] store;
      slot  = u_level.u_expand.meta_q[stage].slot;
      store = u_level.u_expand.meta_q[stage].buffer;
      if (|u_level.u_expand.lanes_q[stage] &&
          (32'(slot) >= SLOTS || u_level.complete_q[slot][store])) begin
        state_bad[2] = 1'b1;
      end
      if (|u_level.u_expand.lanes_q[stage] && track_open_q && slot == track_slot_q &&
          store == u_level.fill_ptr_q[track_slot_q]) begin
        state_bad[2] = 1'b1;
      end
      if (|u_level.u_expand.lanes_q[stage] && 32'(slot) < SLOTS) begin
        logic closed;
        closed = 1'b0;
        for (int unsigned younger = 0; younger <= stage; younger++) begin
          if (u_level.u_expand.done_q[younger] && u_level.u_expand.meta_q[younger].slot == slot &&
              u_level.u_expand.meta_q[younger].buffer == store) begin
            closed = 1'b1;
          end
        end
        if (!closed && !(u_level.u_order_checker.up_open_q[slot] &&
            store == u_level.fill_ptr_q[slot])) begin
          state_bad[2] = 1'b1;
        end
      end
      for (int unsigned older = stage + 1; older < 9; older++) begin
        if (|u_level.u_expand.lanes_q[stage] && u_level.u_expand.done_q[older] &&
            u_level.u_expand.meta_q[older].slot == slot &&
            u_level.u_expand.meta_q[older].buffer == store) begin
          state_bad[3] = 1'b1;
        end
      end
    end
  end

  a_track_state :
  assert property (@(posedge clk) !rst_n || state_bad == '0);

  a_track_store :
  assert property (@(posedge clk) !rst_n || !store_bad);

  c_done :
  cover property (@(posedge clk) rst_n && track_turn && track_two && track_four &&
      u_level.round_final);

endmodule
