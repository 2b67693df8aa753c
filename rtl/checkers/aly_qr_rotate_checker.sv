// QR rotator isolation checker

module aly_qr_rotate_checker
  import aly_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned HALF = 4,
    parameter int unsigned CPROD_W = 2 * SAMPLE_W + 1,
    parameter int unsigned ROT_ACC_W = CPROD_W + 4,
    parameter int unsigned OUT_DEPTH = 12,
    parameter int unsigned RESERVE_W = $clog2(OUT_DEPTH + 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    input job_t        [  NUM_CTX-1:0] cfg_all_job,
    input logic                        a_valid_q,
    input logic                        a_rotate_q,
    input ctx_t                        a_ctx,
    input logic                        b_valid_q,
    input logic                        b_rotate,
    input ctx_t                        b_ctx,
    input logic signed [  CPROD_W-1:0] prod_re_b  [NUM_LAYERS][HALF],
    input logic signed [  CPROD_W-1:0] prod_im_b  [NUM_LAYERS][HALF],
    input logic signed [ROT_ACC_W-1:0] acc_re_c   [NUM_LAYERS],
    input logic signed [ROT_ACC_W-1:0] acc_im_c   [NUM_LAYERS],
    input logic        [RESERVE_W-1:0] reserved,
    input logic        [RESERVE_W-1:0] tri_count,
    input logic        [RESERVE_W-1:0] head_count
);

  // copy the unpacked registers for $stable
  logic [NUM_LAYERS-1:0][HALF-1:0][2*CPROD_W-1:0] prod_b_packed;
  logic [NUM_LAYERS-1:0][2*ROT_ACC_W-1:0] acc_c_packed;
  layer_count_t a_layers;
  layer_count_t b_layers;

  always_comb begin
    for (int position = 0; position < NUM_LAYERS; position++) begin
      for (int antenna = 0; antenna < HALF; antenna++) begin
        prod_b_packed[position][antenna] = {
          prod_re_b[position][antenna], prod_im_b[position][antenna]
        };
      end
      acc_c_packed[position] = {acc_re_c[position], acc_im_c[position]};
    end
  end

  // layer count of the job in each stage, from the context table
  assign a_layers = cfg_all_job[a_ctx].layers;
  assign b_layers = cfg_all_job[b_ctx].layers;

  // The output queues ignore their input readies, so the reservation must
  // bound both of them.
  a_reserve_depth :
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= RESERVE_W'(OUT_DEPTH))
  else $error("aly_qr rotator: %0d entries reserved, depth %0d", reserved, OUT_DEPTH);

  a_reserve_tri :
  assert property (@(posedge clk) disable iff (!rst_n) tri_count <= reserved)
  else $error("aly_qr rotator: triangle queue holds %0d, %0d reserved", tri_count, reserved);

  a_reserve_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_count <= reserved)
  else $error("aly_qr rotator: head queue holds %0d, %0d reserved", head_count, reserved);

  // operand registers of absent sorted positions never load
  for (genvar position = 0; position < NUM_LAYERS; position++) begin : g_position
    a_absent_product :
    assert property (@(posedge clk) disable iff (!rst_n)
        a_valid_q && (!a_rotate_q || position >= int'(a_layers)) |=> $stable(
        prod_b_packed[position]
    ))
    else $error("aly_qr rotator: products of absent position %0d loaded", position);

    a_absent_sum :
    assert property (@(posedge clk) disable iff (!rst_n)
        b_valid_q && (!b_rotate || position >= int'(b_layers)) |=> $stable(
        acc_c_packed[position]
    ))
    else $error("aly_qr rotator: sum of absent position %0d loaded", position);
  end

endmodule
