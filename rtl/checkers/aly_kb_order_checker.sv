// K-best level order checker

module aly_kb_order_checker
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter int unsigned LEVEL_STORES = STORES,
    // the first level is reserved on acceptance, ten cycles before its forward
    parameter bit RESERVE_AHEAD = 1'b0,
    // a proof of one level takes its input rules as given
    parameter bit ASSUME_INPUTS = 1'b0,
    parameter bit EARLY_RESERVE = 1'b1,
    localparam int unsigned DEPTH = LEVEL_STORES + 1,
    localparam int unsigned QUEUE_COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned AHEAD_W = $clog2(LEVEL_STORES + 2),
    localparam int unsigned STORE_W = $clog2(LEVEL_STORES),
    localparam int unsigned OCCUPANCY_W = $clog2(LEVEL_STORES + 2),
    localparam int unsigned INFO_W = VECTOR_ID_W + $bits(
        count_t
    ) + $bits(
        row_t
    ) + 5 + $bits(
        kbest_e
    ),
    localparam int unsigned META_W = SLOT_W + STORE_W + RANK_W + $bits(
        count_t
    ) + 5 + $bits(
        kbest_e
    ) + 1,
    localparam int unsigned EXPAND_STAGES = 9
) (
    input logic clk,
    input logic rst_n,
    input logic run,
    input logic up_reserve_valid,
    input slot_t up_reserve_slot,
    input logic up_forward_valid,
    input slot_t up_forward_slot,
    input vector_id_t up_forward_id,
    input logic [1:0] up_lane_valid,
    input logic up_done,
    input slot_t up_slot,
    input logic [SLOTS-1:0] up_slot_free,
    input logic down_forward_valid,
    input slot_t down_forward_slot,
    input vector_id_t down_forward_id,
    input logic [1:0] down_lane_valid,
    input logic down_done,
    input slot_t down_slot,
    // level state for the induction
    input slot_t phase,
    input logic [STORE_W-1:0] fill_ptr_q[SLOTS],
    input logic [STORE_W-1:0] select_ptr_q[SLOTS],
    input logic [OCCUPANCY_W-1:0] occupancy_q[SLOTS],
    input logic [SLOTS-1:0] active_q,
    input logic [STORE_W-1:0] active_store_q[SLOTS],
    input logic [LEVEL_STORES-1:0] complete_q[SLOTS],
    // store_info_t of the level, the vector id on top
    input logic [SLOTS-1:0][LEVEL_STORES-1:0][INFO_W-1:0] info_q,
    input logic [EXPAND_STAGES-1:0] expand_done_q,
    input logic [1:0] expand_lanes_q[EXPAND_STAGES],
    // meta_t of the expansion, slot and store on top
    input logic [META_W-1:0] expand_meta_q[EXPAND_STAGES],
    input logic merge_issued_q,
    input slot_t merge_issued_slot_q,
    input logic merge_valid,
    input slot_t merge_slot
);

  // vectors forwarded in and not yet forwarded on, oldest first
  vector_id_t [DEPTH-1:0] ids_q[SLOTS];
  logic [QUEUE_COUNT_W-1:0] count_q[SLOTS];
  logic [AHEAD_W-1:0] ahead_q[SLOTS];
  logic [SLOTS-1:0] up_open_q;
  logic [SLOTS-1:0] down_open_q;
  logic [SLOTS-1:0] push;
  logic [SLOTS-1:0] pop;
  logic [SLOTS-1:0] reserve;
  logic [SLOTS-1:0] up_end;
  logic [SLOTS-1:0] down_end;
  logic up_ok;
  logic down_ok;
  logic order_ok;
  logic room_ok;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      reserve[slot] = run && up_reserve_valid && up_reserve_slot == slot_t'(slot);
      push[slot] = run && up_forward_valid && up_forward_slot == slot_t'(slot);
      pop[slot] = run && down_forward_valid && down_forward_slot == slot_t'(slot);
      up_end[slot] = run && up_done && up_slot == slot_t'(slot);
      down_end[slot] = run && down_done && down_slot == slot_t'(slot);
    end
  end

  // track ids, reservations and open emissions per slot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      up_open_q   <= '0;
      down_open_q <= '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        count_q[slot] <= '0;
        ahead_q[slot] <= '0;
      end
    end else begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (push[slot] || up_end[slot]) begin
          up_open_q[slot] <= push[slot];
        end
        if (pop[slot] || down_end[slot]) begin
          down_open_q[slot] <= pop[slot];
        end
        if (push[slot] != pop[slot]) begin
          count_q[slot] <= push[slot] ? count_q[slot] + 1'b1 : count_q[slot] - 1'b1;
        end
        if (RESERVE_AHEAD && reserve[slot] != push[slot]) begin
          ahead_q[slot] <= reserve[slot] ? ahead_q[slot] + 1'b1 : ahead_q[slot] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned index = 0; index < DEPTH; index++) begin
        if (pop[slot] && index + 1 < DEPTH) begin
          ids_q[slot][index] <= ids_q[slot][index+1];
        end
        if (push[slot] && 32'(count_q[slot]) - 32'(pop[slot]) == index) begin
          ids_q[slot][index] <= up_forward_id;
        end
      end
    end
  end

  // Input rules: slots are in range, a reservation finds a free store, and per slot a vector's
  // forward and the done of its last survivor alternate. The done comes
  // with a survivor, because the expansion takes its slot from the lanes.
  always_comb begin
    up_ok = !(run && up_reserve_valid && 32'(up_reserve_slot) >= SLOTS)
        && !(run && up_forward_valid && 32'(up_forward_slot) >= SLOTS)
        && !(run && (up_done || |up_lane_valid) && 32'(up_slot) >= SLOTS);
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (reserve[slot] && !up_slot_free[slot]) begin
        up_ok = 1'b0;
      end
      if (push[slot] && up_open_q[slot]) begin
        up_ok = 1'b0;
      end
      if (up_end[slot] && (!up_open_q[slot] || !up_lane_valid[0])) begin
        up_ok = 1'b0;
      end
      if (RESERVE_AHEAD && push[slot] && ahead_q[slot] == '0) begin
        up_ok = 1'b0;
      end
    end
  end

  // the same rules on the way out, apart from the free store
  always_comb begin
    down_ok = 1'b1;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (pop[slot] && down_open_q[slot]) begin
        down_ok = 1'b0;
      end
      if (down_end[slot] && (!down_open_q[slot] || !down_lane_valid[0])) begin
        down_ok = 1'b0;
      end
    end
  end

  // each slot passes its ids on in the order they came in
  always_comb begin
    order_ok = 1'b1;
    room_ok  = 1'b1;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (pop[slot] && (count_q[slot] == '0 || ids_q[slot][0] != down_forward_id)) begin
        order_ok = 1'b0;
      end
      if (32'(count_q[slot]) > DEPTH) begin
        room_ok = 1'b0;
      end
    end
  end

  // Strengthen the induction: per slot, stores from the select pointer on
  // hold the waiting ids in order, the fill pointer is the newest of them,
  // and only those stores or the selecting one can be complete.
  function automatic slot_t slot_back(slot_t slot, int unsigned steps);
    return slot_t'((32'(slot) + SLOTS - steps) % SLOTS);
  endfunction

  function automatic logic [STORE_W-1:0] store_step(logic [STORE_W-1:0] store, int unsigned steps);
    return STORE_W'((32'(store) + steps) % LEVEL_STORES);
  endfunction

  logic [16:0] state_bad;
  logic [SLOTS-1:0] launched;
  logic [QUEUE_COUNT_W:0] waiting[SLOTS];

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_waiting
    assign launched[slot] = down_forward_valid && down_forward_slot == slot_t'(slot);
    assign waiting[slot]  = (QUEUE_COUNT_W + 1)'(count_q[slot]) - (QUEUE_COUNT_W + 1)'(launched[slot]);
  end

  function automatic logic is_waiting(int unsigned slot, logic [STORE_W-1:0] store,
                                      logic [STORE_W-1:0] select, int unsigned pending);
    return (32'(store) + LEVEL_STORES - 32'(select)) % LEVEL_STORES < pending && slot < SLOTS;
  endfunction

  always_comb begin
    state_bad = '0;
    if (32'(phase) >= SLOTS || (down_forward_valid && down_forward_slot != phase)
        || (down_done && (!down_lane_valid[0] || 32'(down_slot) >= SLOTS))) begin
      state_bad[0] = 1'b1;
    end
    if (merge_issued_q && (merge_issued_slot_q != slot_back(
            phase, 1
        ) || !active_q[merge_issued_slot_q])) begin
      state_bad[1] = 1'b1;
    end
    if (merge_valid && (merge_slot != slot_back(phase, 2) || !active_q[merge_slot])) begin
      state_bad[2] = 1'b1;
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (32'(count_q[slot]) < 32'(launched[slot]) || 32'(waiting[slot]) > LEVEL_STORES) begin
        state_bad[3] = 1'b1;
      end
      if (32'(occupancy_q[slot]) != (RESERVE_AHEAD ? 32'(ahead_q[slot]) : 0) + 32'(waiting[slot]) + 32'(active_q[slot])) begin
        state_bad[4] = 1'b1;
      end
      if (32'(occupancy_q[slot]) > LEVEL_STORES + 32'(EARLY_RESERVE)) begin
        state_bad[5] = 1'b1;
      end
      if (32'(occupancy_q[slot]) > LEVEL_STORES && !active_q[slot]) begin
        state_bad[6] = 1'b1;
      end
      if (waiting[slot] != 0 && fill_ptr_q[slot] != store_step(
              select_ptr_q[slot], 32'(waiting[slot]) - 1
          )) begin
        state_bad[7] = 1'b1;
      end
      if (waiting[slot] == 0 && fill_ptr_q[slot] != store_step(
              select_ptr_q[slot], LEVEL_STORES - 1
          )) begin
        state_bad[8] = 1'b1;
      end
      if (active_q[slot] && active_store_q[slot] != store_step(
              select_ptr_q[slot], LEVEL_STORES - 1
          )) begin
        state_bad[9] = 1'b1;
      end
      if (launched[slot] && (!active_q[slot] || ids_q[slot][0] != down_forward_id)) begin
        state_bad[10] = 1'b1;
      end
      if (down_open_q[slot] != ((active_q[slot] && !launched[slot]) || (down_done && down_slot == slot_t'(slot)))) begin
        state_bad[11] = 1'b1;
      end
      if (down_done && down_slot == slot_t'(slot) && active_q[slot]) begin
        state_bad[12] = 1'b1;
      end
      if (up_open_q[slot] && (waiting[slot] == 0 || (complete_q[slot][fill_ptr_q[slot]]
          && !(active_q[slot] && active_store_q[slot] == fill_ptr_q[slot])))) begin
        state_bad[13] = 1'b1;
      end
      for (int unsigned index = 0; index < LEVEL_STORES; index++) begin
        logic [STORE_W-1:0] store;
        store = store_step(select_ptr_q[slot], index);
        if (index < 32'(waiting[slot]) && info_q[slot][store][INFO_W-1-:VECTOR_ID_W]
            != ids_q[slot][32'(launched[slot])+index]) begin
          state_bad[14] = 1'b1;
        end
        if (complete_q[slot][index] && !(active_q[slot] && active_store_q[slot] == STORE_W'(index))
            && !is_waiting(
                slot, STORE_W'(index), select_ptr_q[slot], 32'(waiting[slot])
            )) begin
          state_bad[15] = 1'b1;
        end
      end
    end
    for (int unsigned stage = 0; stage < EXPAND_STAGES; stage++) begin
      slot_t meta_slot;
      logic [STORE_W-1:0] meta_store;
      meta_slot  = expand_meta_q[stage][META_W-1-:SLOT_W];
      meta_store = expand_meta_q[stage][META_W-1-SLOT_W-:STORE_W];
      if (expand_done_q[stage] && (!expand_lanes_q[stage][0] || 32'(meta_slot) >= SLOTS
          || !is_waiting(
              32'(meta_slot), meta_store, select_ptr_q[meta_slot], 32'(waiting[meta_slot])
          ) || (up_open_q[meta_slot] && meta_store == fill_ptr_q[meta_slot]) ||
              (complete_q[meta_slot][meta_store] &&
               !(active_q[meta_slot] && active_store_q[meta_slot] == meta_store)))) begin
        state_bad[16] = 1'b1;
      end
    end
  end

  // no two dones in the expansion finish the same store
  logic done_unique;

  always_comb begin
    done_unique = 1'b1;
    for (int unsigned stage = 0; stage < EXPAND_STAGES; stage++) begin
      for (int unsigned other = stage + 1; other < EXPAND_STAGES; other++) begin
        if (expand_done_q[stage] && expand_done_q[other]
            && expand_meta_q[stage][META_W-1-:SLOT_W+STORE_W]
            == expand_meta_q[other][META_W-1-:SLOT_W+STORE_W]) begin
          done_unique = 1'b0;
        end
      end
    end
  end

  a_order_done_unique :
  assert property (@(posedge clk) !rst_n || done_unique)
  else $error("aly_kb: two dones in the expansion for one store");

  a_order_state :
  assert property (@(posedge clk) !rst_n || state_bad == '0)
  else $error("aly_kb: level store state differs from the ids it holds");

  if (ASSUME_INPUTS) begin : g_assume
    m_order_in :
    assume property (@(posedge clk) !rst_n || up_ok);
  end else begin : g_assert
    a_order_in :
    assert property (@(posedge clk) !rst_n || up_ok)
    else $error("aly_kb: forward, done or reservation out of turn at a level input");
  end

  a_order_out :
  assert property (@(posedge clk) !rst_n || down_ok)
  else $error("aly_kb: forward or done out of turn at a level output");

  a_order_ids :
  assert property (@(posedge clk) !rst_n || order_ok)
  else $error("aly_kb: a level forwarded a vector out of its slot's order");

  a_order_room :
  assert property (@(posedge clk) !rst_n || room_ok)
  else $error("aly_kb: more vectors in a level slot than its stores hold");

endmodule
