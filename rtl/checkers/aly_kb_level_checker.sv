// K-best level stage checker

module aly_kb_level_checker
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter  int unsigned LOAD_BUFFERS = BUFFERS,
    localparam int unsigned OCCUPANCY_W  = $clog2(LOAD_BUFFERS + 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        run,
    input logic     [ OCCUPANCY_W-1:0] occupancy_q      [SLOTS],
    input logic     [       SLOTS-1:0] active_q,
    input logic                        merge_valid,
    input slot_t                       merge_slot,
    input kb_pair_t                    merge_pair,
    input count_t                      emitted_next,
    input count_t                      target_q         [SLOTS],
    input logic     [             1:0] expand_lane_valid,
    input slot_t                       expand_slot,
    input buffer_t                     expand_buffer,
    input logic     [LOAD_BUFFERS-1:0] complete_q       [SLOTS]
);

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    a_occupancy :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy_q[slot]) <= LOAD_BUFFERS)
    else $error("aly_kb_level: more vectors than buffers");
  end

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
      run && |expand_lane_valid |-> !complete_q[expand_slot][32'(expand_buffer)])
  else $error("aly_kb_level: parent written into a completed buffer");

endmodule
