// Top-two tree proof harness

module aly_kb_merge_formal
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter int unsigned PARENTS = 4,
    parameter bit ALWAYS_LOADED = 1'b0
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 run,
    input logic                 in_valid,
    input slot_t                in_slot,
    input kb_pair_t [K_MAX-1:0] in_leaf
);

  logic final_valid;
  slot_t final_slot;
  rank_t final_first;
  rank_t final_second;
  logic out_valid;
  slot_t out_slot;
  kb_pair_t out_pair;

  aly_kb_merge u_merge (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (run),
      .in_valid    (in_valid),
      .in_slot     (in_slot),
      .in_leaf     (in_leaf),
      .final_valid (final_valid),
      .final_slot  (final_slot),
      .final_first (final_first),
      .final_second(final_second),
      .out_valid   (out_valid),
      .out_slot    (out_slot),
      .out_pair    (out_pair)
  );

  // candidate 2p + s is child s of parent p, so the index order is the tie order
  function automatic kb_cand_t leaf_cand(kb_pair_t [K_MAX-1:0] leaf, rank_t parent, logic second);
    return second ? leaf[parent].second : leaf[parent].first;
  endfunction

  function automatic logic [RANK_W:0] cand_index(kb_cand_t cand);
    return {cand.parent, cand.second};
  endfunction

  // key order: distance, then parent rank, then child rank
  function automatic logic key_less(kb_cand_t left, kb_cand_t right);
    return left.distance < right.distance ||
        (left.distance == right.distance && cand_index(left) < cand_index(right));
  endfunction

  // A pair is the top two of the leaves when each winner is a leaf, the
  // second differs from the first, and no other valid leaf has a smaller key
  // than the winner it could replace. A missing winner means no leaf is left.
  function automatic logic is_top_two(kb_pair_t pair, kb_pair_t [K_MAX-1:0] leaf);
    logic good;
    kb_cand_t cand;
    good = 1'b1;
    if (pair.first.valid) begin
      good &= leaf_cand(leaf, pair.first.parent, pair.first.second) == pair.first;
    end
    if (pair.second.valid) begin
      good &= pair.first.valid && cand_index(pair.second) != cand_index(pair.first);
      good &= leaf_cand(leaf, pair.second.parent, pair.second.second) == pair.second;
    end
    for (int unsigned i = 0; i < 2 * K_MAX; i++) begin
      cand = leaf_cand(leaf, rank_t'(i / 2), i % 2 == 1);
      if (cand.valid) begin
        good &= pair.first.valid && !key_less(cand, pair.first);
        if ((RANK_W + 1)'(i) != cand_index(pair.first)) begin
          good &= pair.second.valid && !key_less(cand, pair.second);
        end
      end
    end
    return good;
  endfunction

  // The level feeds each parent's next two children in order, labelled with
  // the parent's rank, and holds at most K parents, the survivors of the
  // level above.
  function automatic logic leaf_legal(kb_pair_t [K_MAX-1:0] leaf);
    logic legal;
    legal = 1'b1;
    for (int unsigned p = 0; p < K_MAX; p++) begin
      legal &= !leaf[p].first.valid || (leaf[p].first.parent == rank_t'(p) && !leaf[p].first.second);
      legal &= !leaf[p].second.valid || (leaf[p].second.parent == rank_t'(p) && leaf[p].second.second);
      legal &= !leaf[p].second.valid ||
          (leaf[p].first.valid && leaf[p].first.distance <= leaf[p].second.distance);
      legal &= p < PARENTS || (!leaf[p].first.valid && !leaf[p].second.valid);
    end
    return legal;
  endfunction

  // Load the tree on every cycle when asked to. Without held results every
  // state is set by the last two inputs, which keeps k-induction short.
  always_comb begin
    assume (leaf_legal(in_leaf));
    if (ALWAYS_LOADED) begin
      assume (run && in_valid);
    end
  end

  // start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // follow the leaves and slot through both stages
  kb_pair_t [K_MAX-1:0] leaf_q;
  kb_pair_t [K_MAX-1:0] leaf_out_q;
  slot_t slot_q;
  slot_t slot_out_q;

  always_ff @(posedge clk) begin
    if (run && in_valid) begin
      leaf_q <= in_leaf;
      slot_q <= in_slot;
    end
    if (run && final_valid) begin
      leaf_out_q <= leaf_q;
      slot_out_q <= slot_q;
    end
  end

  // the winners as the parent RAMs are addressed, and as registered
  a_final_parents :
  assert property (@(posedge clk) !final_valid ||
      (final_first == u_merge.final_best.first.parent &&
      final_second == u_merge.final_best.second.parent));

  a_final_slot :
  assert property (@(posedge clk) !final_valid || final_slot == slot_q);

  a_top_two :
  assert property (@(posedge clk) !out_valid || is_top_two(out_pair, leaf_out_q));

  a_out_slot :
  assert property (@(posedge clk) !out_valid || out_slot == slot_out_q);

  // The lemmas below make the proof inductive. While a result is held the
  // leaves it came from were legal, and the tree output is their top two.
  a_held_legal :
  assert property (@(posedge clk) !final_valid || leaf_legal(leaf_q));

  a_final_top_two :
  assert property (@(posedge clk) !final_valid || is_top_two(u_merge.final_best, leaf_q));

endmodule
