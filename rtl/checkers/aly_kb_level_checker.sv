// K-best level stage checker

module aly_kb_level_checker
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter  int unsigned LEVEL_STORES  = STORES,
    parameter  bit          EARLY_RESERVE = 1'b1,
    localparam int unsigned OCCUPANCY_W   = $clog2(LEVEL_STORES + 2),
    localparam int unsigned STORE_W       = $clog2(LEVEL_STORES)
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
    input count_t                      emitted_next,
    input count_t                      target_q         [SLOTS],
    input logic     [             1:0] expand_lane_valid,
    input slot_t                       expand_slot,
    input logic     [     STORE_W-1:0] expand_store,
    input rank_t                       expand_rank,
    input logic     [LEVEL_STORES-1:0] complete_q       [SLOTS],
    input logic                        absent_in,
    input terms_t   [             1:0] terms_q,
    input logic                        absent_update,
    input logic     [ 2*$bits(resid_t)+2*(1+PAM_W+DIST_W)-1:0] unit_q
);

  // one reservation ahead of the stores while a selection ends
  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n)
        32'(occupancy_q[slot]) <= LEVEL_STORES + 32'(EARLY_RESERVE))
    else $error("aly_kb_level: more vectors than stores");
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

  a_expand_open_buffer :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && |expand_lane_valid |-> !complete_q[expand_slot][32'(expand_store)])
  else $error("aly_kb_level: parent written into a completed or selecting store");

  // parents arrive in pairs, which the path RAM stores as one word
  a_expand_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      run && |expand_lane_valid |-> expand_lane_valid[0] && !expand_rank[0])
  else $error("aly_kb_level: parent pair split or starting at an odd rank");

  // operands of an absent layer's level keep their values
  a_isolate_expand :
  assert property (@(posedge clk) disable iff (!rst_n) absent_in |=> $stable(terms_q))
  else $error("aly_kb_level: expansion operands loaded for an absent layer");

  a_isolate_update :
  assert property (@(posedge clk) disable iff (!rst_n) absent_update |=> $stable(unit_q))
  else $error("aly_kb_level: next-child operands loaded for an absent layer");

endmodule
