// K-best top-two tree order

package aly_kb_tree_order_pkg;
  import aly_pkg::*;
  import aly_kb_pkg::*;

  // Candidate 2p + s is child s of parent p, so the index order is the tie
  // order of the key (distance, parent rank, child rank).
  function automatic kb_cand_t leaf_cand(kb_pair_t [K_MAX-1:0] leaf, rank_t parent, logic second);
    return second ? leaf[parent].second : leaf[parent].first;
  endfunction

  function automatic logic [RANK_W:0] cand_index(kb_cand_t cand);
    return {cand.parent, cand.second};
  endfunction

  function automatic logic key_less(kb_cand_t left, kb_cand_t right);
    return left.distance < right.distance ||
        (left.distance == right.distance && cand_index(left) < cand_index(right));
  endfunction

  // Each winner is a leaf, the second differs from the first, and no other
  // valid leaf has a smaller key than the winner it could replace.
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

  // each parent offers its next two children in order, under its own rank
  function automatic logic leaf_legal(kb_pair_t [K_MAX-1:0] leaf, int unsigned parents);
    logic legal;
    legal = 1'b1;
    for (int unsigned p = 0; p < K_MAX; p++) begin
      legal &= !leaf[p].first.valid || (leaf[p].first.parent == rank_t'(p) && !leaf[p].first.second);
      legal &= !leaf[p].second.valid || (leaf[p].second.parent == rank_t'(p) && leaf[p].second.second);
      legal &= !leaf[p].second.valid ||
          (leaf[p].first.valid && leaf[p].first.distance <= leaf[p].second.distance);
      legal &= p < parents || (!leaf[p].first.valid && !leaf[p].second.valid);
    end
    return legal;
  endfunction

endpackage
