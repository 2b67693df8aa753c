// K-best engine checker

module aly_kb_checker
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter  int unsigned NUM_LAYERS  = LAYERS_MAX,
    parameter  int unsigned KBEST_MAX   = K_MAX,
    parameter  int unsigned ENGINE      = 0,
    parameter  int unsigned OUT_DEPTH   = 4,
    localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1),
    localparam int unsigned LEVELS      = 2 * NUM_LAYERS
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         gate_open,
    input logic                         busy,
    input logic                         freeze_q,
    input logic       [OUT_COUNT_W-1:0] out_count,
    input logic                         disp_kb_valid,
    input logic                         disp_kb_ready,
    input kb_vector_t                   disp_kb_vector,
    input logic                         kb_coll_valid,
    input logic                         kb_coll_ready,
    input kb_list_t                     kb_coll_list,
    input logic       [     LEVELS-1:0] level_busy,
    input logic       [     LEVELS-1:0] seed_absent_load,
    input terms_t                       seed_terms      [LEVELS],
    input logic       [            7:0] in_flight_q,
    input logic                         head_write,
    input logic                         head_read
);

  // valid entries form a prefix in key order, the rest are zero
  function automatic logic list_well_formed(kb_list_t list);
    for (int unsigned index = 0; index + 1 < K_MAX; index++) begin
      if (!list.entry[index].valid && list.entry[index+1].valid) begin
        return 1'b0;
      end
      if (list.entry[index+1].valid && list.entry[index].distance > list.entry[index+1].distance) begin
        return 1'b0;
      end
    end
    for (int unsigned index = 0; index < LIST_MAX; index++) begin
      if (!list.entry[index].valid && list.entry[index] != '0) begin
        return 1'b0;
      end
    end
    return list.entry[0].valid;
  endfunction

  a_ready_needs_gate :
  assert property (@(posedge clk) disable iff (!rst_n) disp_kb_ready |-> gate_open)
  else $error("aly_kb: input ready while the clock gate is closed");

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_kb_valid && !disp_kb_ready |=> disp_kb_valid && $stable(
      disp_kb_vector
  ))
  else $error("aly_kb: offered vector changed or withdrawn");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      kb_coll_valid && !kb_coll_ready |=> kb_coll_valid && $stable(
      kb_coll_list
  ))
  else $error("aly_kb: list changed while stalled");

  a_spare_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      !freeze_q |-> out_count < OUT_COUNT_W'(OUT_DEPTH))
  else $error("aly_kb: running with a full output FIFO");

  a_list_well_formed :
  assert property (@(posedge clk) disable iff (!rst_n) kb_coll_valid |-> list_well_formed(
      kb_coll_list
  ))
  else $error("aly_kb: list out of key order or with stray invalid entries");

  a_idle_silent :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !kb_coll_valid)
  else $error("aly_kb: output valid while not busy");

  a_busy_levels :
  assert property (@(posedge clk) disable iff (!rst_n) |level_busy |-> busy)
  else $error("aly_kb: busy low while a level holds a vector");

  // the seed path leaves the operands of an absent layer's level alone
  terms_t [LEVELS-1:0] seed_terms_packed;

  always_comb begin
    for (int unsigned level = 0; level < LEVELS; level++) begin
      seed_terms_packed[level] = seed_terms[level];
    end
  end

  for (genvar level = 0; level < LEVELS; level++) begin : g_isolate
    a_isolate_seed :
    assert property (@(posedge clk) disable iff (!rst_n) seed_absent_load[level] |=> $stable(
        seed_terms_packed[level]
    ))
    else $error("aly_kb: seed operands loaded for an absent layer");
  end

  // Seed rule. The list of every vector holds that vector's seed in its last
  // entry, with the symbols above its layer count zeroed, and no seed entry
  // when the vector has none. Lists leave in acceptance order, so a table
  // indexed by the acceptance count gives the seed each list must carry.
  typedef struct packed {
    ctx_t ctx;
    logic seed_valid;
    pam_t [LEVELS_MAX-1:0] seed;
  } seed_record_t;

  function automatic seed_record_t seed_record(kb_vector_t vector);
    seed_record_t record;
    record = '0;
    record.ctx = vector.ctx;
    record.seed_valid = vector.seed_valid;
    for (int unsigned level = 0; level < LEVELS_MAX; level++) begin
      if (vector.seed_valid && level < 2 * 32'(vector.layers)) begin
        record.seed[level] = vector.seed[level];
      end
    end
    return record;
  endfunction

  seed_record_t seed_table_q[VECTOR_IDS];
  vector_id_t seed_write_q;
  vector_id_t seed_read_q;
  seed_record_t seed_expected;
  logic seed_entry_ok;
  logic seed_ctx_ok;

  // record the seed of each accepted vector
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_write_q <= '0;
      seed_read_q  <= '0;
    end else begin
      if (disp_kb_valid && disp_kb_ready) begin
        seed_write_q <= seed_write_q + 1'b1;
      end
      if (kb_coll_valid && kb_coll_ready) begin
        seed_read_q <= seed_read_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (disp_kb_valid && disp_kb_ready) begin
      seed_table_q[seed_write_q] <= seed_record(disp_kb_vector);
    end
  end

  // compare the oldest record with the list on offer
  assign seed_expected = seed_table_q[seed_read_q];
  assign seed_entry_ok = kb_coll_list.entry[LIST_MAX-1].valid == seed_expected.seed_valid &&
      kb_coll_list.entry[LIST_MAX-1].sym == seed_expected.seed;
  assign seed_ctx_ok = kb_coll_list.ctx == seed_expected.ctx;

  a_seed_entry :
  assert property (@(posedge clk) disable iff (!rst_n) !kb_coll_valid || seed_entry_ok)
  else $error("aly_kb%0d: list without its vector's seed", ENGINE);

  a_list_order :
  assert property (@(posedge clk) disable iff (!rst_n) !kb_coll_valid || seed_ctx_ok)
  else $error("aly_kb%0d: list out of acceptance order", ENGINE);

  // Lifetime of a list head. The head of vector n + 128 is written only
  // after the head of vector n was read in an earlier cycle, because fewer
  // than 128 vectors are in flight at each acceptance.
  localparam int unsigned EVENT_W = 9;

  logic [EVENT_W-1:0] accepts_q;
  logic [EVENT_W-1:0] pops_q;
  logic [EVENT_W-1:0] head_writes_q;
  logic [EVENT_W-1:0] head_reads_q;
  logic signed [EVENT_W-1:0] head_lead;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepts_q <= '0;
      pops_q <= '0;
      head_writes_q <= '0;
      head_reads_q <= '0;
    end else begin
      accepts_q <= accepts_q + EVENT_W'(disp_kb_valid && disp_kb_ready);
      pops_q <= pops_q + EVENT_W'(kb_coll_valid && kb_coll_ready);
      head_writes_q <= head_writes_q + EVENT_W'(head_write);
      head_reads_q <= head_reads_q + EVENT_W'(head_read);
    end
  end

  assign head_lead = head_writes_q - head_reads_q;

  a_flight_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      EVENT_W'(in_flight_q) == accepts_q - pops_q && in_flight_q <= 8'(VECTOR_IDS))
  else $error("aly_kb%0d: in-flight count differs from the vectors accepted and not taken", ENGINE);

  a_head_kept :
  assert property (@(posedge clk) disable iff (!rst_n) head_write |-> head_lead < 9'sd128)
  else $error("aly_kb%0d: list head written before the head 128 vectors older was read", ENGINE);

  c_freeze :
  cover property (@(posedge clk) disable iff (!rst_n) freeze_q);

  // Target 4 activity: on every edge of the engine's own clock, add the
  // width of every register whose load enable is high. FLOP_BITS counts the
  // same registers at their declared widths.
  localparam int unsigned LIST_WORD_W = $clog2((KBEST_MAX + 1) / 2);
  localparam int unsigned CARRY_BITS = $bits(
      ctx_t
  ) + $bits(
      layer_count_t
  ) + 1 + $bits(
      pam_t
  ) * LEVELS_MAX + $bits(
      row_t
  ) * LAYERS_MAX;
  localparam int unsigned SEED_LEVEL_BITS = $bits(
      terms_t
  ) + 5 * $bits(
      resid_t
  ) + 1 + $bits(
      square_t
  ) + DIST_W;
  localparam int unsigned PREP_BITS = 11 + 10 * ($bits(
      slot_t
  ) + VECTOR_ID_W + 1) + $bits(
      kb_vector_t
  ) + $bits(
      kb_work_t
  ) + 8 * CARRY_BITS + $bits(
      slot_t
  ) + LEVELS * SEED_LEVEL_BITS + 2 * (DIST_W + 2) + DIST_W;
  localparam int unsigned PUSHED_BITS = VECTOR_ID_W + $bits(count_t);
  localparam int unsigned LIST_BITS = SLOTS * 2 * (VECTOR_ID_W + $bits(
      count_t
  ) + 1) + SLOTS * 4 + $bits(
      slot_t
  ) + OUT_COUNT_W + OUT_DEPTH * PUSHED_BITS + 2 * $clog2(
      OUT_DEPTH
  ) + OUT_COUNT_W + 2 + 5 + 3 * LIST_WORD_W + 4 + 3 + $bits(
      count_t
  ) + $bits(
      layer_count_t
  ) + 2 * $bits(
      kb_list_t
  );
  localparam int unsigned TOP_BITS = 2 + 2 * $bits(slot_t) + VECTOR_ID_W + 8;

  // flops of one level stage, as aly_kb_level declares them
  function automatic int unsigned level_bits(int unsigned level);
    int unsigned parents;
    int unsigned stores;
    int unsigned store_w;
    int unsigned occupancy_w;
    int unsigned pairs;
    int unsigned word_bits;
    int unsigned depth;
    int unsigned meta;
    int unsigned carry;
    int unsigned expand;
    int unsigned bits;
    parents = (level == 0) ? 1 : KBEST_MAX;
    stores = (level == 0) ? STORES_FIRST : STORES;
    store_w = $clog2(stores);
    occupancy_w = $clog2(stores + 2);
    pairs = (parents + 1) / 2;
    word_bits = ((parents > 1) ? 2 : 1) * path_width(level);
    depth = 1 << (SLOT_W + store_w + ((pairs > 1) ? $clog2(pairs) : 0));
    meta = $bits(slot_t) + store_w + RANK_W + $bits(count_t) + 5 + $bits(kbest_e) + 1;
    carry = DIST_W + PAM_W * level;
    expand = 9 * (3 + meta + 2 * carry + $bits(row_t)) + 2 * ($bits(terms_t) + 3 * $bits(resid_t)) +
        18 * $bits(resid_t) + MIDPOINTS * $bits(row_t) + 2 * (2 * MIDPOINTS + 1) + 12 * PAM_W + 4 *
        $bits(kb_zigzag_t) + 4 * $bits(square_t) + 8 + 2 * ($bits(kb_select_t) + $bits(kb_path_t));
    bits = SLOTS * stores * (parents * ($bits(kb_select_t) + 1) + 1 + VECTOR_ID_W + $bits(count_t) +
                             $bits(row_t) + 5 + $bits(kbest_e));
    bits += SLOTS * (3 * store_w + occupancy_w + 1 + VECTOR_ID_W + 2 * $bits(
        count_t
    ) + $bits(
        row_t
    ) + 5);
    bits += 4 + 2 * $bits(
        slot_t
    ) + VECTOR_ID_W + RANK_W + $bits(
        count_t
    ) + 2 * $bits(
        kb_survivor_t
    );
    bits += 4 + 2 * ($bits(slot_t) + 1 + 2 * RANK_W + 2 * $bits(kb_zigzag_t));
    bits += 2 * (1 + PAM_W + DIST_W + $bits(resid_t)) + 2 * (2 + PAM_W + DIST_W + $bits(square_t));
    bits += 2 + 2 * $bits(slot_t) + 5 * $bits(kb_pair_t) + expand;
    if (depth * word_bits <= 4096) begin
      bits += ((parents > 1) ? 2 : 1) * (depth + 1) * word_bits;
    end
    return bits;
  endfunction

  function automatic int unsigned engine_bits();
    int unsigned bits;
    bits = TOP_BITS + PREP_BITS + LIST_BITS;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      bits += level_bits(level);
    end
    return bits;
  endfunction

  localparam int unsigned FLOP_BITS = engine_bits();

  int unsigned level_cycle_bits[LEVELS];
  int unsigned top_cycle_bits;
  longint unsigned cycle_bits;
  longint unsigned enable_bits_q;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level_bits
    assign level_cycle_bits[level] = g_level[level].u_level.u_checker.cycle_bits;
  end

  always_comb begin
    top_cycle_bits = 0;

    // engine control
    top_cycle_bits += 2;
    if (u_prep.run) begin
      top_cycle_bits += $bits(slot_t);
    end
    if (u_prep.in_valid) begin
      top_cycle_bits += $bits(slot_t) + VECTOR_ID_W;
    end
    if (u_prep.in_valid != (kb_coll_valid && kb_coll_ready)) begin
      top_cycle_bits += 8;
    end

    // preparation and seed path
    if (u_prep.run) begin
      top_cycle_bits += 11;
      if (u_prep.in_valid) begin
        top_cycle_bits += $bits(slot_t) + VECTOR_ID_W + 1 + $bits(kb_vector_t);
      end
      for (int unsigned stage = 1; stage < 10; stage++) begin
        if (u_prep.valid_q[stage-1]) begin
          top_cycle_bits += $bits(slot_t) + VECTOR_ID_W + 1 + ((stage >= 2) ? CARRY_BITS : 0);
        end
      end
      if (u_prep.valid_q[0]) begin
        top_cycle_bits += $bits(kb_work_t);
      end
      if (u_prep.valid_q[9]) begin
        top_cycle_bits += $bits(slot_t);
      end
    end
    for (int unsigned level = 0; level < LEVELS; level++) begin
      if (u_prep.seed_go[1] && u_prep.present[1][level]) begin
        top_cycle_bits += $bits(terms_t);
      end
      if (u_prep.seed_go[2] && u_prep.present[2][level]) begin
        top_cycle_bits += 3 * $bits(resid_t);
      end
      if (u_prep.seed_go[3] && u_prep.present[3][level]) begin
        top_cycle_bits += $bits(resid_t);
      end
      if (u_prep.seed_go[4] && u_prep.present[4][level]) begin
        top_cycle_bits += $bits(resid_t);
      end
      if (u_prep.seed_go[5] && u_prep.present[5][level]) begin
        top_cycle_bits += 1 + $bits(square_t);
      end
      if (u_prep.seed_go[6] && u_prep.present[6][level]) begin
        top_cycle_bits += DIST_W;
      end
    end
    if (u_prep.seed_go[7]) begin
      top_cycle_bits += 2 * (DIST_W + 2);
    end
    if (u_prep.seed_go[8]) begin
      top_cycle_bits += DIST_W;
    end

    // list stage, its write side runs with the engine
    if (u_list.run) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (u_list.reserve[slot]) begin
          top_cycle_bits += 1 + VECTOR_ID_W;
        end
        if (u_list.release_buffer[slot]) begin
          top_cycle_bits += 2;
        end
        if (u_list.reserve[slot] != u_list.release_buffer[slot]) begin
          top_cycle_bits += 2;
        end
      end
      if (u_list.up_done) begin
        top_cycle_bits += 1 + $bits(count_t);
      end
      if (u_list.push) begin
        top_cycle_bits += $bits(slot_t);
      end
    end

    // list read side, which runs through a freeze
    if (u_list.push != u_list.pop) begin
      top_cycle_bits += OUT_COUNT_W;
    end
    if (u_list.push) begin
      top_cycle_bits += PUSHED_BITS + $clog2(OUT_DEPTH);
    end
    if (u_list.start) begin
      top_cycle_bits += $clog2(OUT_DEPTH) + 1 + 5 + LIST_WORD_W + $bits(count_t);
    end
    if (u_list.push != u_list.start) begin
      top_cycle_bits += OUT_COUNT_W;
    end
    if (u_list.issue) begin
      top_cycle_bits += 1 + 3 + LIST_WORD_W;
      if (!u_list.issue_last) begin
        top_cycle_bits += LIST_WORD_W;
      end
    end
    top_cycle_bits += 1;
    if (u_list.pop) begin
      top_cycle_bits += 2;
    end
    if (u_list.land_q && u_list.land_last_q) begin
      top_cycle_bits += 1;
    end
    if (u_list.land_q && u_list.land_first_q) begin
      top_cycle_bits += $bits(layer_count_t) + $bits(kb_list_t);
    end else if (u_list.land_q) begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        if (2 * 32'(u_list.land_word_q) + lane < 32'(u_list.land_count_q)) begin
          top_cycle_bits += $bits(kb_entry_t);
        end
      end
    end
  end

  always_comb begin
    cycle_bits = longint'(top_cycle_bits);
    for (int unsigned level = 0; level < LEVELS; level++) begin
      cycle_bits += longint'(level_cycle_bits[level]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_bits_q <= '0;
    end else begin
      enable_bits_q <= enable_bits_q + cycle_bits;
    end
  end

  // a count above the flop total means an enable is counted twice
  a_activity_bound :
  assert property (@(posedge clk) disable iff (!rst_n) cycle_bits <= longint'(FLOP_BITS))
  else
    $error(
        "aly_kb%0d: %0d enabled flop bits in one cycle, more than its %0d flops",
        ENGINE,
        cycle_bits,
        FLOP_BITS
    );

`ifdef ALY_ACTIVITY
  import "DPI-C" function void aly_activity_report(
    input string unit,
    input longint unsigned enable_bits,
    input longint unsigned flop_bits
  );

  final begin
    aly_activity_report($sformatf("aly_kb%0d", ENGINE), enable_bits_q, longint'(FLOP_BITS));
  end
`endif

endmodule
