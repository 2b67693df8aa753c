// Following merge checker

module aly_mix_follow_checker
  import aly_pkg::*;
#(
    parameter int unsigned WIDTH        = 32,
    parameter bit          EARLY_MARKER = 1'b0
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     in_a_valid,
    input logic                     in_a_ready,
    input logic       [  WIDTH-1:0] in_a_data,
    input logic                     in_b_valid,
    input logic                     in_b_ready,
    input logic       [  WIDTH-1:0] in_b_data,
    input logic                     out_valid,
    input logic                     out_ready,
    input logic       [  WIDTH-1:0] out_data,
    input logic                     head_valid,
    input mix_entry_t               head,
    input item_hdr_t                item,
    input logic                     fire,
    input logic       [NUM_CTX-1:0] early_q
);

  // every item passed belongs to the entry at the head
  a_item_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire |-> head_valid && item.ctx == head.ctx &&
      (head.marker || item.marker || item.symbol == head.symbol))
  else $error("aly_mix_follow: passed an item of another job or symbol");

  if (!EARLY_MARKER) begin : g_no_early
    a_marker_early :
    assert property (@(posedge clk) disable iff (!rst_n) fire && item.marker |-> head.marker)
    else $error("aly_mix_follow: marker passed inside a symbol entry");
  end

  a_early_once :
  assert property (@(posedge clk) disable iff (!rst_n) fire && item.marker |-> !early_q[item.ctx])
  else $error("aly_mix_follow: second marker of a job");

  a_segment_items :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_a_ready |-> head_valid && !head.source_b) and
      (in_b_ready |-> head_valid && head.source_b))
  else $error("aly_mix_follow: took an item outside the entry's source");

  a_a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_a_valid && !in_a_ready |=> in_a_valid && $stable(
      in_a_data
  ))
  else $error("aly_mix_follow: source a dropped or changed an item");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_b_valid && !in_b_ready |=> in_b_valid && $stable(
      in_b_data
  ))
  else $error("aly_mix_follow: source b dropped or changed an item");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("aly_mix_follow: output changed while held");

endmodule
