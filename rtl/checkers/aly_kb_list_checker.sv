// K-best list stage checker

module aly_kb_list_checker
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    // a proof of this stage alone takes its input rules as given
    parameter  bit          ASSUME_INPUTS  = 1'b0,
    // ids per slot between the forward and the head read: two buffers and
    // two more lists waiting for the read side
    localparam int unsigned DEPTH          = 5,
    localparam int unsigned QUEUE_COUNT_W  = $clog2(DEPTH + 1),
    localparam int unsigned HELD           = 3,
    localparam int unsigned HELD_W         = $clog2(HELD + 1),
    localparam int unsigned OUT_DEPTH      = 8,
    localparam int unsigned PUSHED_W       = VECTOR_ID_W + $bits(count_t),
    localparam int unsigned PUSHED_PTR_W   = $clog2(OUT_DEPTH),
    localparam int unsigned PUSHED_COUNT_W = $clog2(OUT_DEPTH + 1)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 run,
    input logic                                 up_forward_valid,
    input slot_t                                up_forward_slot,
    input vector_id_t                           up_forward_id,
    input logic       [               1:0]      up_lane_valid,
    input logic                                 up_done,
    input slot_t                                up_slot,
    input logic       [         SLOTS-1:0]      up_slot_free,
    input logic                                 head_read,
    input vector_id_t                           head_read_id,
    input logic                                 head_land,
    input kb_head_t                             head,
    input logic                                 out_valid,
    input logic                                 out_ready,
    input kb_list_t                             out_list,
    // stage state for the induction
    input vector_id_t [         SLOTS-1:0][1:0] buffer_id_q,
    input logic       [               1:0]      occupancy_q       [    SLOTS],
    input logic                                 fill_ptr_q        [    SLOTS],
    input logic                                 read_ptr_q        [    SLOTS],
    input logic       [               1:0]      complete_q        [    SLOTS],
    input slot_t                                out_slot_q,
    // pushed_t records of the read queue, the id on top
    input logic       [      PUSHED_W-1:0]      pushed_data_q     [OUT_DEPTH],
    input logic       [  PUSHED_PTR_W-1:0]      pushed_read_ptr_q,
    input logic       [  PUSHED_PTR_W-1:0]      pushed_write_ptr_q,
    input logic       [PUSHED_COUNT_W-1:0]      pushed_count_q,
    input logic                                 land_q,
    input logic                                 land_first_q,
    input logic                                 land_last_q,
    input logic                                 reading_q,
    input logic                                 land_target_q,
    input logic                                 read_target_q,
    input logic       [               1:0]      full_q,
    input logic                                 show_q,
    input kb_list_t   [               1:0]      list_q
);

  // the seed entry and ctx a list must carry for its head
  typedef struct packed {
    ctx_t ctx;
    kb_entry_t seed;
  } expected_t;

  function automatic expected_t expected_entry(kb_head_t word);
    expected_t expected;
    expected = '0;
    expected.ctx = word.ctx;
    if (word.seed_valid) begin
      expected.seed.valid = 1'b1;
      expected.seed.distance = word.seed_distance;
      for (int unsigned level = 0; level < LEVELS_MAX; level++) begin
        if (level < 2 * 32'(word.layers)) begin
          expected.seed.sym[level] = word.seed[level];
        end
      end
    end
    return expected;
  endfunction

  vector_id_t [DEPTH-1:0] ids_q[SLOTS];
  logic [QUEUE_COUNT_W-1:0] count_q[SLOTS];
  logic [SLOTS-1:0] open_q;
  slot_t read_slot_q;
  expected_t [HELD-1:0] held_q;
  logic [HELD_W-1:0] held_count_q;
  logic [SLOTS-1:0] push;
  logic [SLOTS-1:0] read;
  logic [SLOTS-1:0] ended;
  logic pop;
  logic in_ok;
  logic read_ok;
  logic room_ok;
  logic out_ok;

  assign pop = out_valid && out_ready;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      push[slot]  = run && up_forward_valid && up_forward_slot == slot_t'(slot);
      read[slot]  = head_read && read_slot_q == slot_t'(slot);
      ended[slot] = run && up_done && up_slot == slot_t'(slot);
    end
  end

  // note forwarded ids per slot, read them back in slot rotation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
      read_slot_q <= '0;
      held_count_q <= '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        count_q[slot] <= '0;
      end
    end else begin
      if (head_read) begin
        read_slot_q <= (read_slot_q == slot_t'(SLOTS - 1)) ? '0 : read_slot_q + 1'b1;
      end
      if (head_land != pop) begin
        held_count_q <= head_land ? held_count_q + 1'b1 : held_count_q - 1'b1;
      end
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (push[slot] || ended[slot]) begin
          open_q[slot] <= push[slot];
        end
        if (push[slot] != read[slot]) begin
          count_q[slot] <= push[slot] ? count_q[slot] + 1'b1 : count_q[slot] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned index = 0; index < DEPTH; index++) begin
        if (read[slot] && index + 1 < DEPTH) begin
          ids_q[slot][index] <= ids_q[slot][index+1];
        end
        if (push[slot] && 32'(count_q[slot]) - 32'(read[slot]) == index) begin
          ids_q[slot][index] <= up_forward_id;
        end
      end
    end
  end

  // keep what each landed head promises, oldest first
  always_ff @(posedge clk) begin
    for (int unsigned index = 0; index < HELD; index++) begin
      if (pop && index + 1 < HELD) begin
        held_q[index] <= held_q[index+1];
      end
      if (head_land && 32'(held_count_q) - 32'(pop) == index) begin
        held_q[index] <= expected_entry(head);
      end
    end
  end

  // Input rules: slots in range, a forward finds a free buffer, and per
  // slot a forward and the done of its last survivor alternate.
  always_comb begin
    in_ok = !(run && up_forward_valid && 32'(up_forward_slot) >= SLOTS)
        && !(run && (up_done || |up_lane_valid) && 32'(up_slot) >= SLOTS);
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (push[slot] && (!up_slot_free[slot] || open_q[slot])) begin
        in_ok = 1'b0;
      end
      if (ended[slot] && (!open_q[slot] || !up_lane_valid[0])) begin
        in_ok = 1'b0;
      end
    end
  end

  // heads are read in slot rotation, each slot in forward order
  always_comb begin
    read_ok = 1'b1;
    room_ok = 32'(held_count_q) <= HELD;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (read[slot] && (count_q[slot] == '0 || ids_q[slot][0] != head_read_id)) begin
        read_ok = 1'b0;
      end
      if (32'(count_q[slot]) > DEPTH) begin
        room_ok = 1'b0;
      end
    end
  end

  assign out_ok = held_count_q != '0 && out_list.ctx == held_q[0].ctx
      && out_list.entry[LIST_MAX-1] == held_q[0].seed;

  // Strengthen the induction. The read queue holds lists in slot rotation
  // from the next slot to read, each slot's buffers hold its later ids, and
  // the two list registers alternate from the one on show.
  function automatic int unsigned queued(int unsigned slot, slot_t first, int unsigned entries);
    int unsigned offset;
    offset = (slot + SLOTS - 32'(first)) % SLOTS;
    return (entries > offset) ? (entries - offset - 1) / SLOTS + 1 : 0;
  endfunction

  logic [9:0] state_bad;

  always_comb begin
    int unsigned entries;
    int unsigned started;
    logic assembling;
    logic head_pending;
    state_bad = '0;
    entries = 32'(pushed_count_q);
    assembling = land_q && !land_first_q;
    head_pending = land_q && land_first_q;
    started = 32'(held_count_q) + 32'(head_pending);
    if (entries > OUT_DEPTH || 32'(read_slot_q) >= SLOTS
        || 32'(pushed_write_ptr_q) != (32'(pushed_read_ptr_q) + entries) % OUT_DEPTH
        || 32'(out_slot_q) != (32'(read_slot_q) + entries) % SLOTS) begin
      state_bad[0] = 1'b1;
    end
    for (int unsigned index = 0; index < OUT_DEPTH; index++) begin
      int unsigned slot;
      logic [PUSHED_PTR_W-1:0] where;
      slot  = (32'(read_slot_q) + index) % SLOTS;
      where = PUSHED_PTR_W'((32'(pushed_read_ptr_q) + index) % OUT_DEPTH);
      if (index < entries && (32'(count_q[slot]) <= index / SLOTS
          || pushed_data_q[where][PUSHED_W-1-:VECTOR_ID_W] != ids_q[slot][index/SLOTS])) begin
        state_bad[1] = 1'b1;
      end
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      int unsigned ahead;
      ahead = queued(slot, read_slot_q, entries);
      if (32'(occupancy_q[slot]) > 2 || 32'(count_q[slot]) != ahead + 32'(occupancy_q[slot])) begin
        state_bad[2] = 1'b1;
      end
      if (fill_ptr_q[slot] != (read_ptr_q[slot] ^ (occupancy_q[slot] != 2'd1))) begin
        state_bad[3] = 1'b1;
      end
      for (int unsigned buffer = 0; buffer < 2; buffer++) begin
        if (buffer < 32'(occupancy_q[slot])
            && buffer_id_q[slot][read_ptr_q[slot]^buffer[0]] != ids_q[slot][ahead+buffer]) begin
          state_bad[4] = 1'b1;
        end
        if (complete_q[slot][read_ptr_q[slot]^buffer[0]] && buffer >= 32'(occupancy_q[slot])) begin
          state_bad[5] = 1'b1;
        end
      end
      if (open_q[slot] && (occupancy_q[slot] == '0 || complete_q[slot][fill_ptr_q[slot]])) begin
        state_bad[6] = 1'b1;
      end
    end
    if (started > 2 || 32'(held_count_q) < 32'(assembling)
        || read_target_q != (show_q ^ !started[0])
        || (head_pending && (land_target_q != read_target_q || full_q[land_target_q]))
        || (assembling && land_target_q != (show_q ^ (held_count_q == 2)))
        || reading_q != (land_q && !land_last_q)) begin
      state_bad[7] = 1'b1;
    end
    if (full_q[show_q] != (32'(held_count_q) - 32'(assembling) >= 1)
        || full_q[!show_q] != (32'(held_count_q) - 32'(assembling) >= 2)) begin
      state_bad[8] = 1'b1;
    end
    for (int unsigned index = 0; index < 2; index++) begin
      if (index < 32'(held_count_q) && (list_q[show_q^index[0]].ctx != held_q[index].ctx
          || list_q[show_q^index[0]].entry[LIST_MAX-1] != held_q[index].seed)) begin
        state_bad[9] = 1'b1;
      end
    end
  end

  a_list_state :
  assert property (@(posedge clk) !rst_n || state_bad == '0)
  else $error("aly_kb_list: buffers, read queue or list registers differ from the ids they hold");

  if (ASSUME_INPUTS) begin : g_assume
    m_list_in :
    assume property (@(posedge clk) !rst_n || in_ok);
  end else begin : g_assert
    a_list_in :
    assert property (@(posedge clk) !rst_n || in_ok)
    else $error("aly_kb_list: forward or done out of turn");
  end

  a_list_head_order :
  assert property (@(posedge clk) !rst_n || read_ok)
  else $error("aly_kb_list: list head read out of slot rotation or forward order");

  a_list_room :
  assert property (@(posedge clk) !rst_n || room_ok)
  else $error("aly_kb_list: more lists in flight than the stage holds");

  // every list on offer carries the seed entry of its own head
  a_list_seed :
  assert property (@(posedge clk) !rst_n || !out_valid || out_ok)
  else $error("aly_kb_list: list without the seed entry of its head");

endmodule
