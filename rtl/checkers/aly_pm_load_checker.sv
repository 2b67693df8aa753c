// Load count checker

module aly_pm_load_checker
  import aly_pkg::*;
#(
    localparam int unsigned LOAD_W = 24,
    localparam int unsigned WORK_W = 19
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [NUM_CTX-1:0]             ctx_rise,
    input logic [NUM_CTX-1:0]             ctx_fall,
    input logic                           start_valid_s1,
    input logic                           start_valid_s2,
    input logic                           start_valid_s3,
    input logic                           disp_valid_s1,
    input ctx_t                           disp_ctx_s1,
    input logic [ WORK_W-1:0]             disp_work_s1,
    input logic [NUM_CTX-1:0][WORK_W-1:0] ctx_work_q,
    input logic [ LOAD_W-1:0]             added_q,
    input logic [ LOAD_W-1:0]             removed_q,
    input logic [   WORK_W:0]             removed_pending_q
);

  logic [LOAD_W-1:0] ctx_sum;

  always_comb begin
    ctx_sum = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_sum = ctx_sum + LOAD_W'(ctx_work_q[ctx]);
    end
  end

  // one start and one release per cycle
  a_one_rise :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctx_rise))
  else $error("aly_pm_load: two contexts started in one cycle");

  a_one_fall :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ctx_fall))
  else $error("aly_pm_load: two contexts released in one cycle");

  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_valid_s1 |-> !start_valid_s2 && !start_valid_s3)
  else $error("aly_pm_load: job starts closer than the start pipeline");

  // the totals agree with the context counters
  a_total :
  assert property (@(posedge clk) disable iff (!rst_n)
      added_q - removed_q - LOAD_W'(removed_pending_q) == ctx_sum)
  else
    $error(
        "aly_pm_load: load total 0x%0h differs from the context sum 0x%0h",
        added_q - removed_q - LOAD_W'(removed_pending_q),
        ctx_sum
    );

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      disp_valid_s1 |-> ctx_work_q[disp_ctx_s1] >= disp_work_s1)
  else $error("aly_pm_load: context %0d counted more vectors than its job holds", disp_ctx_s1);

endmodule
