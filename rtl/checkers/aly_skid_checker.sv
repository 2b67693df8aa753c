// Skid buffer checker

module aly_skid_checker #(
    parameter int unsigned WIDTH = 32
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_open,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             head_valid_q,
    input logic             spare_valid_q
);

  a_spare_behind_head :
  assert property (@(posedge clk) disable iff (!rst_n) spare_valid_q |-> head_valid_q)
  else $error("aly_skid: spare entry without a head");

  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready |-> !(head_valid_q && spare_valid_q))
  else $error("aly_skid: ready while both entries are full");

  a_ready_opened :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && in_ready |-> $past(in_open))
  else $error("aly_skid: ready raised without in_open");

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready)
  else $error("aly_skid: ready during reset");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("aly_skid: output changed while stalled");

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ))
  else $error("aly_skid: producer dropped or changed an item");

  // Full rate: an open skid that is drained every cycle stays ready.
  a_full_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_open && !spare_valid_q && (!head_valid_q || out_ready) |=> in_ready)
  else $error("aly_skid: ready dropped while drained every cycle");

endmodule
