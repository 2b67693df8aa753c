// FIFO checker

module aly_fifo_checker #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 4,
    parameter bit HEAD_REGISTER = 1'b0,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  // check the occupancy bound where the count field can exceed it
  if ((1 << COUNT_W) - 1 > DEPTH) begin : g_count_range
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
    else $error("aly_fifo: occupancy above depth");
  end

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("aly_fifo: output changed while stalled");

  // A RAM FIFO shows its head one cycle after the entry is counted.
  if (HEAD_REGISTER) begin : g_head_register
    a_valid_counted :
    assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (count != '0))
    else $error("aly_fifo: valid without an entry");

    a_head_loaded :
    assert property (@(posedge clk) disable iff (!rst_n) (count != '0) && !out_valid |=> out_valid)
    else $error("aly_fifo: head not loaded after one cycle");
  end else begin : g_flop
    a_empty_not_valid :
    assert property (@(posedge clk) disable iff (!rst_n) (count == '0) == !out_valid)
    else $error("aly_fifo: valid disagrees with occupancy");
  end

  // the producer must hold an offered item
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid && !in_ready |=> in_valid && $stable(
      in_data
  ))
  else $error("aly_fifo: producer dropped or changed an item");

endmodule
