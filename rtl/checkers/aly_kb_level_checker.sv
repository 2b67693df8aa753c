// K-best level stage checker

module aly_kb_level_checker
  import aly_pkg::*;
  import aly_kb_pkg::*;
  import aly_kb_tree_order_pkg::*;
#(
    parameter  int unsigned LEVEL         = 0,
    parameter  int unsigned PARENTS       = K_MAX,
    parameter  int unsigned LEVEL_STORES  = STORES,
    parameter  bit          EARLY_RESERVE = 1'b1,
    localparam int unsigned OCCUPANCY_W   = $clog2(LEVEL_STORES + 2),
    localparam int unsigned STORE_W       = $clog2(LEVEL_STORES),
    localparam int unsigned UNIT_W        = 2 * ($bits(resid_t) + 1 + PAM_W + DIST_W)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        run,
    input logic                        busy,
    input logic     [ OCCUPANCY_W-1:0] occupancy_q      [SLOTS],
    input logic     [       SLOTS-1:0] active_q,
    input logic                        merge_valid,
    input slot_t                       merge_slot,
    input kb_pair_t                    merge_pair,
    input logic                        merge_in_valid,
    input kb_pair_t [       K_MAX-1:0] merge_leaf,
    input logic                        merge_final_valid,
    input count_t                      emitted_next,
    input count_t                      target_q         [SLOTS],
    input count_t                      emitted_q        [SLOTS],
    input slot_t                       phase,
    input logic                        up_reserve_valid,
    input slot_t                       up_reserve_slot,
    input logic     [             1:0] up_lane_valid,
    input logic                        up_done,
    input slot_t                       up_slot,
    input rank_t                       up_rank,
    input logic     [             1:0] expand_lane_valid,
    input slot_t                       expand_slot,
    input logic     [     STORE_W-1:0] expand_store,
    input rank_t                       expand_rank,
    input logic     [LEVEL_STORES-1:0] complete_q       [SLOTS],
    input logic                        absent_in,
    input terms_t   [             1:0] terms_q,
    input logic                        absent_update,
    input logic     [      UNIT_W-1:0] unit_q,
    // load enables for the activity count
    input logic     [       SLOTS-1:0] reserve,
    input logic     [       SLOTS-1:0] finish,
    input logic                        launch,
    input slot_t                       launch_slot,
    input logic                        up_forward_valid,
    input logic                        expand_done,
    input logic                        round_final,
    input logic                        take_first,
    input logic                        take_second,
    input logic                        update,
    input logic                        update_present,
    input logic                        update_q_0,
    input logic                        update_q_1,
    input logic                        update_same_1,
    input logic                        update_absent_0,
    input logic                        path_write,
    input logic                        path_read
);

  // Enabled flop bits of this level on each edge, for the engine's target 4
  // count. Widths are the declared ones, so constant bits count too.
  localparam int unsigned SELECT_BITS = $bits(kb_select_t);
  localparam int unsigned INFO_BITS = VECTOR_ID_W + $bits(
      count_t
  ) + $bits(
      row_t
  ) + 5 + $bits(
      kbest_e
  );
  localparam int unsigned LAUNCH_BITS = STORE_W + VECTOR_ID_W + 2 * $bits(
      count_t
  ) + $bits(
      row_t
  ) + 5;
  localparam int unsigned UPDATE_BITS = $bits(slot_t) + 1 + 2 * RANK_W + 2 * $bits(kb_zigzag_t);
  localparam int unsigned UNIT_BITS = 2 * (1 + PAM_W + DIST_W + $bits(resid_t));
  localparam int unsigned SQUARE_BITS = 2 * (1 + PAM_W + DIST_W + 1 + $bits(square_t));
  localparam int unsigned META_BITS = $bits(
      slot_t
  ) + STORE_W + RANK_W + $bits(
      count_t
  ) + 5 + $bits(
      kbest_e
  ) + 1;
  localparam int unsigned CARRY_BITS = DIST_W + PAM_W * LEVEL;
  localparam int unsigned PAIRS = (PARENTS + 1) / 2;
  localparam int unsigned PAIR_W = (PAIRS > 1) ? $clog2(PAIRS) : 0;
  localparam int unsigned WORD_BITS = ((PARENTS > 1) ? 2 : 1) * path_width(LEVEL);
  localparam int unsigned PATH_DEPTH = 1 << (SLOT_W + STORE_W + PAIR_W);
  // a path RAM this small is built of flops
  localparam bit PATH_FLOPS = PATH_DEPTH * WORD_BITS <= 4096;
  localparam int unsigned PATH_COPIES = (PARENTS > 1) ? 2 : 1;
  // survivors left at most for an early reservation, as in the level
  localparam int unsigned EARLY_RESERVE_LEFT = 4;

  function automatic int unsigned ones(logic [1:0] lanes);
    return 32'(lanes[0]) + 32'(lanes[1]);
  endfunction

  int unsigned cycle_bits;

  always_comb begin
    cycle_bits = 0;

    // valids and pointers
    if (run) begin
      cycle_bits += 4 + 2 + 2 + 2 + 9 * 2 + 9;
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (run && reserve[slot] != finish[slot]) begin
        cycle_bits += OCCUPANCY_W;
      end
      if (finish[slot]) begin
        cycle_bits += 1 + 1 + PARENTS;
      end
    end
    if (run && up_forward_valid) begin
      cycle_bits += STORE_W + VECTOR_ID_W;
    end

    // parents from the expansion and refills
    if (run) begin
      cycle_bits += ones(expand_lane_valid) * (SELECT_BITS + 1);
      if (|expand_lane_valid && expand_done) begin
        cycle_bits += 1 + INFO_BITS - VECTOR_ID_W;
      end
      if (update_q_1) begin
        cycle_bits += (update_same_1 ? 1 : 2) * SELECT_BITS;
      end
    end

    // launch, survivors and the next-child pipeline
    if (launch) begin
      cycle_bits += STORE_W + 1 + LAUNCH_BITS + $bits(slot_t) + VECTOR_ID_W;
    end
    if (run && merge_valid) begin
      cycle_bits += $bits(slot_t) + RANK_W + $bits(count_t);
      if (!round_final) begin
        cycle_bits += $bits(count_t);
      end
    end
    if (run && take_first) begin
      cycle_bits += $bits(kb_survivor_t);
    end
    if (run && take_second) begin
      cycle_bits += $bits(kb_survivor_t);
    end
    if (run && update) begin
      cycle_bits += UPDATE_BITS;
    end
    if (update_present) begin
      cycle_bits += UNIT_BITS;
    end
    if (run && update_q_0) begin
      cycle_bits += UPDATE_BITS + (update_absent_0 ? 0 : SQUARE_BITS);
    end
    if (PATH_FLOPS) begin
      cycle_bits += (path_write ? PATH_COPIES * WORD_BITS : 0) + (path_read ? PATH_COPIES * WORD_BITS : 0);
    end

    // top-two tree
    if (run && u_merge.in_valid) begin
      cycle_bits += $bits(slot_t) + 4 * $bits(kb_pair_t);
    end
    if (run && u_merge.valid_q) begin
      cycle_bits += $bits(slot_t) + $bits(kb_pair_t);
    end

    // expansion
    if (run && |u_expand.in_lane_valid) begin
      cycle_bits += META_BITS;
    end
    for (int unsigned lane = 0; lane < 2; lane++) begin
      if (run && u_expand.in_lane_valid[lane]) begin
        cycle_bits += CARRY_BITS;
      end
      if (u_expand.operand_load[lane]) begin
        cycle_bits += $bits(terms_t);
      end
      if (u_expand.lane_go[0][lane]) begin
        cycle_bits += 3 * $bits(resid_t);
      end
      if (u_expand.lane_go[1][lane]) begin
        cycle_bits += $bits(resid_t);
      end
      if (u_expand.lane_go[2][lane]) begin
        cycle_bits += 2 * MIDPOINTS + 1 + $bits(resid_t);
      end
      if (u_expand.lane_go[3][lane]) begin
        cycle_bits += PAM_W + $bits(resid_t);
      end
      if (u_expand.lane_go[4][lane]) begin
        cycle_bits += 2 * $bits(resid_t) + PAM_W;
      end
      if (u_expand.lane_go[5][lane]) begin
        cycle_bits += 1 + PAM_W + $bits(kb_zigzag_t) + 3 * $bits(resid_t) + PAM_W;
      end
      if (u_expand.lane_go[6][lane]) begin
        cycle_bits += 2 + 2 * $bits(square_t) + 1 + PAM_W + $bits(kb_zigzag_t) + PAM_W +
            $bits(resid_t);
      end
      if (run && u_expand.lanes_q[7][lane]) begin
        cycle_bits += SELECT_BITS + $bits(kb_path_t);
      end
    end
    if (|u_expand.operand_load) begin
      cycle_bits += $bits(row_t);
    end
    if (u_expand.lane_go[1][0] || u_expand.lane_go[1][1]) begin
      cycle_bits += MIDPOINTS * $bits(row_t);
    end
    for (int unsigned stage = 1; stage < 9; stage++) begin
      if (run && |u_expand.lanes_q[stage-1]) begin
        cycle_bits += META_BITS;
      end
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (run && u_expand.lanes_q[stage-1][lane]) begin
          cycle_bits += CARRY_BITS;
        end
      end
      if (u_expand.stage_present[stage-1]) begin
        cycle_bits += $bits(row_t);
      end
    end
  end


  // follow the tree's leaves to its result
  kb_pair_t [K_MAX-1:0] merge_leaf_q;
  kb_pair_t [K_MAX-1:0] merge_leaf_out_q;

  always_ff @(posedge clk) begin
    if (run && merge_in_valid) begin
      merge_leaf_q <= merge_leaf;
    end
    if (run && merge_final_valid) begin
      merge_leaf_out_q <= merge_leaf_q;
    end
  end

  a_merge_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) run && merge_in_valid |-> leaf_legal(
      merge_leaf, PARENTS
  ))
  else $error("aly_kb_level: tree leaves out of order or misnumbered");

  a_merge_top_two :
  assert property (@(posedge clk) disable iff (!rst_n) merge_valid |-> is_top_two(
      merge_pair, merge_leaf_out_q
  ))
  else $error("aly_kb_level: tree result is not the top two of its leaves");

  // one reservation ahead of the stores while a selection ends
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(occupancy_q[slot]) <= LEVEL_STORES + 32'(EARLY_RESERVE))
    else $error("aly_kb_level: more vectors than stores");
  end

  // Free stores follow registered state, so the upstream level asks on a
  // phase at which this level has already launched the slot. A reservation
  // arrives one cycle after the upstream launch, with the phase one further on.
  if (LEVEL != 0) begin : g_reserve
    logic [SLOTS-1:0] ending_q;

    always_ff @(posedge clk) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (run) begin
          ending_q[slot] <= active_q[slot]
              && 32'(target_q[slot]) <= 32'(emitted_q[slot]) + EARLY_RESERVE_LEFT;
        end
      end
    end

    a_reserve_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        run && up_reserve_valid |-> 32'(up_reserve_slot) == (32'(phase) + SLOTS - 1) % SLOTS)
    else $error("aly_kb_level: reservation out of step with the level's phase");

    // The upstream level emits a slot's survivors two phases after its
    // own turn of the slot, which is one phase before this level's turn.
    a_lane_phase :
    assert property (@(posedge clk) disable iff (!rst_n)
        run && (|up_lane_valid || up_done) |-> 32'(up_slot) == (32'(phase) + 1) % SLOTS)
    else $error("aly_kb_level: survivors out of step with the level's phase");

    // a full slot takes a reservation only for a selection already running
    a_reserve_early :
    assert property (@(posedge clk) disable iff (!rst_n)
        run && up_reserve_valid && 32'(occupancy_q[up_reserve_slot]) == LEVEL_STORES
        |-> EARLY_RESERVE && ending_q[up_reserve_slot] && active_q[up_reserve_slot])
    else $error("aly_kb_level: early reservation without a selection that was ending");
  end

  a_busy_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|active_q || occupancy_q[0] != '0 || occupancy_q[1] != '0 || occupancy_q[2] != '0
      || occupancy_q[3] != '0 || occupancy_q[4] != '0) |-> busy)
  else $error("aly_kb_level: busy low while the level holds a vector");

  a_round_active :
  assert property (@(posedge clk) disable iff (!rst_n) run && merge_valid |-> active_q[merge_slot])
  else $error("aly_kb_level: round result for an idle slot");

  // the target never exceeds the children, so an active round finds one
  a_round_finds :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && merge_valid |-> merge_pair.first.valid)
  else $error("aly_kb_level: round without a candidate");

  a_round_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && merge_valid && merge_pair.second.valid
      |-> merge_pair.first.distance <= merge_pair.second.distance)
  else $error("aly_kb_level: survivors out of order");

  a_round_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && merge_valid |-> emitted_next <= target_q[merge_slot])
  else $error("aly_kb_level: more survivors than the target");

  // Over all turns of a vector the survivors come in distance order and
  // reach the target exactly. With the top-two result of every turn and the
  // children of each parent in order, they are the K smallest children.
  dist_t last_distance_q[SLOTS];

  always_ff @(posedge clk) begin
    if (launch) begin
      last_distance_q[launch_slot] <= '0;
    end
    if (run && merge_valid && merge_pair.first.valid) begin
      last_distance_q[merge_slot] <= (take_second ? merge_pair.second.distance :
          merge_pair.first.distance);
    end
  end

  a_vector_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && merge_valid && merge_pair.first.valid |->
      merge_pair.first.distance >= last_distance_q[merge_slot])
  else $error("aly_kb_level: survivor smaller than an earlier survivor of its vector");

  a_vector_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && merge_valid && round_final |-> emitted_next == target_q[merge_slot])
  else $error("aly_kb_level: vector ended before its target");

  a_expand_open_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && |expand_lane_valid |-> !complete_q[expand_slot][32'(expand_store)])
  else $error("aly_kb_level: parent written into a completed or selecting store");

  // parents arrive in pairs, which the path RAM stores as one word
  a_expand_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && |expand_lane_valid |-> expand_lane_valid[0] && !expand_rank[0])
  else $error("aly_kb_level: parent pair split or starting at an odd rank");

  // Parents come in pairs from rank 0 up, and a pair is split only by the
  // vector's done. They never outnumber the parents of a store, and the
  // pair that fills the store ends the vector.
  int unsigned lane_end;

  assign lane_end = 32'(up_rank) + ones(up_lane_valid);

  a_lane_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && |up_lane_valid |-> up_lane_valid[0] && !up_rank[0]
      && (up_lane_valid[1] || up_done) && lane_end <= PARENTS && (lane_end < PARENTS || up_done))
  else $error("aly_kb_level: parents split, beyond the store or past the last pair");

  // operands of an absent layer's level keep their values
  a_isolate_expand :
  assert property (@(posedge clk) disable iff (!rst_n) absent_in |=> $stable(terms_q))
  else $error("aly_kb_level: expansion operands loaded for an absent layer");

  a_isolate_update :
  assert property (@(posedge clk) disable iff (!rst_n) absent_update |=> $stable(unit_q))
  else $error("aly_kb_level: next-child operands loaded for an absent layer");

endmodule
