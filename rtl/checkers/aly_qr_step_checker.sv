// QR step isolation checker

module aly_qr_step_checker
  import aly_pkg::*;
  import aly_qr_pkg::*;
#(
    parameter int unsigned STEP = 0,
    parameter int unsigned WORKING = 4,
    parameter int unsigned PAIRS = 6,
    parameter int unsigned GRAM_ROWS = BEAT_ROWS,
    parameter int unsigned QUEUE_W = 1
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         in_valid,
    input logic                         in_first,
    input qr_meta_t                     in_meta,
    input logic                         gram_valid,
    input logic                         gram_first,
    input logic        [   QUEUE_W-1:0] queue_count,
    input logic                         g1_valid_q,
    input logic                         g1_last_q,
    input logic                         g2_done_q,
    input logic signed [    PROD_W-1:0] norm_prod_g1[GRAM_ROWS][WORKING],
    input logic signed [    PROD_W-1:0] cross_re_g1 [GRAM_ROWS][  PAIRS],
    input logic signed [    PROD_W-1:0] cross_im_g1 [GRAM_ROWS][  PAIRS],
    input logic signed [     ACC_W-1:0] norm_acc_g2 [  WORKING],
    input logic signed [     ACC_W-1:0] cross_re_g2 [    PAIRS],
    input logic signed [     ACC_W-1:0] cross_im_g2 [    PAIRS],
    input logic        [RSQRT_IN_W-1:0] norm_s1     [  WORKING],
    input gram_cplx_t                   gram_s1     [    PAIRS]
);

  // position of a column pair, as the unit numbers them
  function automatic int unsigned pair_index(int unsigned low, int unsigned high);
    return low * (2 * WORKING - low - 1) / 2 + high - low - 1;
  endfunction

  // present columns of the item in each stage, from its own meta
  logic [WORKING-1:0] item_present_q;
  logic [WORKING-1:0] in_present;
  logic [WORKING-1:0] g1_present_q;
  logic [WORKING-1:0] g2_present_q;

  always_comb begin
    for (int slot = 0; slot < WORKING; slot++) begin
      in_present[slot] = gram_first ? !in_meta.hdr.marker &&
          (STEP + slot < int'(in_meta.layers)) : item_present_q[slot];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_present_q <= '0;
      g1_present_q   <= '0;
      g2_present_q   <= '0;
    end else begin
      if (gram_first) begin
        item_present_q <= in_present;
      end
      if (gram_valid) begin
        g1_present_q <= in_present;
      end
      if (g1_valid_q && g1_last_q) begin
        g2_present_q <= g1_present_q;
      end
    end
  end

  // copy the unpacked registers for $stable
  logic [GRAM_ROWS-1:0][WORKING-1:0][PROD_W-1:0] norm_prod_g1_packed;
  logic [GRAM_ROWS-1:0][PAIRS-1:0][2*PROD_W-1:0] cross_g1_packed;
  logic [WORKING-1:0][ACC_W-1:0] norm_acc_g2_packed;
  logic [PAIRS-1:0][2*ACC_W-1:0] cross_g2_packed;
  logic [WORKING-1:0][RSQRT_IN_W-1:0] norm_s1_packed;
  logic [PAIRS-1:0][$bits(gram_cplx_t)-1:0] gram_s1_packed;

  always_comb begin
    for (int row = 0; row < GRAM_ROWS; row++) begin
      for (int slot = 0; slot < WORKING; slot++) begin
        norm_prod_g1_packed[row][slot] = norm_prod_g1[row][slot];
      end
      for (int pair = 0; pair < PAIRS; pair++) begin
        cross_g1_packed[row][pair] = {cross_re_g1[row][pair], cross_im_g1[row][pair]};
      end
    end
    for (int slot = 0; slot < WORKING; slot++) begin
      norm_acc_g2_packed[slot] = norm_acc_g2[slot];
      norm_s1_packed[slot] = norm_s1[slot];
    end
    for (int pair = 0; pair < PAIRS; pair++) begin
      cross_g2_packed[pair] = {cross_re_g2[pair], cross_im_g2[pair]};
      gram_s1_packed[pair]  = gram_s1[pair];
    end
  end

  // A step that queues Gram rows must have served them all before the next
  // item starts, because the first row of an item bypasses the queue.
  a_rows_drained :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_first |-> queue_count == '0)
  else $error("aly_qr step %0d: Gram rows of the previous item still queued", STEP);

  // operand registers of absent columns never load
  for (genvar slot = 0; slot < WORKING; slot++) begin : g_slot
    a_absent_norm_g1 :
    assert property (@(posedge clk) disable iff (!rst_n) gram_valid && !in_present[slot] |=> $stable(
        norm_prod_g1_packed[0][slot]
    ) && $stable(
        norm_prod_g1_packed[GRAM_ROWS-1][slot]
    ))
    else $error("aly_qr step %0d: norm product of absent column %0d loaded", STEP, slot);

    a_absent_norm_g2 :
    assert property (@(posedge clk) disable iff (!rst_n)
        g1_valid_q && !g1_present_q[slot] |=> $stable(
        norm_acc_g2_packed[slot]
    ))
    else $error("aly_qr step %0d: norm sum of absent column %0d loaded", STEP, slot);

    a_absent_norm_s1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        g2_done_q && !g2_present_q[slot] |=> $stable(
        norm_s1_packed[slot]
    ))
    else $error("aly_qr step %0d: norm of absent column %0d loaded", STEP, slot);
  end

  for (genvar low = 0; low < WORKING; low++) begin : g_low
    for (genvar high = low + 1; high < WORKING; high++) begin : g_high
      localparam int unsigned Pair = pair_index(low, high);

      a_absent_cross_g1 :
      assert property (@(posedge clk) disable iff (!rst_n)
          gram_valid && !in_present[high] |=> $stable(
          cross_g1_packed[0][Pair]
      ) && $stable(
          cross_g1_packed[GRAM_ROWS-1][Pair]
      ))
      else $error("aly_qr step %0d: cross product of absent column %0d loaded", STEP, high);

      a_absent_cross_g2 :
      assert property (@(posedge clk) disable iff (!rst_n)
          g1_valid_q && !g1_present_q[high] |=> $stable(
          cross_g2_packed[Pair]
      ))
      else $error("aly_qr step %0d: cross sum of absent column %0d loaded", STEP, high);

      a_absent_gram_s1 :
      assert property (@(posedge clk) disable iff (!rst_n)
          g2_done_q && !g2_present_q[high] |=> $stable(
          gram_s1_packed[Pair]
      ))
      else $error("aly_qr step %0d: Gram entry of absent column %0d loaded", STEP, high);
    end
  end

endmodule
