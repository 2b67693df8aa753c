// Top-two tree proof harness

module aly_kb_merge_formal
  import aly_pkg::*;
  import aly_kb_pkg::*;
  import aly_kb_tree_order_pkg::*;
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

  // Load the tree on every cycle when asked to. Without held results every
  // state is set by the last two inputs, which keeps k-induction short.
  always_comb begin
    assume (leaf_legal(in_leaf, PARENTS));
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
  assert property (@(posedge clk) !final_valid || leaf_legal(leaf_q, PARENTS));

  a_final_top_two :
  assert property (@(posedge clk) !final_valid || is_top_two(u_merge.final_best, leaf_q));

endmodule
