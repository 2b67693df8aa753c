// K-best engine checker

module aly_kb_checker
  import aly_pkg::*;
#(
    parameter  int unsigned OUT_DEPTH   = 4,
    localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1)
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
    input kb_list_t                     kb_coll_list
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

  c_freeze :
  cover property (@(posedge clk) disable iff (!rst_n) freeze_q);

endmodule
