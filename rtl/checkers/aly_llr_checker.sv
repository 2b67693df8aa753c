// LLR unit checker

module aly_llr_checker
  import aly_pkg::*;
#(
    parameter int unsigned LANES = 5,
    parameter int unsigned SLOTS = LAYERS_MAX * QM_MAX,
    parameter int unsigned LEVEL_BITS = QM_MAX / 2,
    parameter int unsigned CAND_W = 26,
    parameter int unsigned CLAMP_W = 19,
    parameter int unsigned PRODUCT_W = 27,
    parameter int unsigned KIND_W = 3,
    parameter int unsigned LANE_W = DIST_W + 20 + LEVELS_MAX * LEVEL_BITS
) (
    input logic       clk,
    input logic       rst_n,
    input logic       gate_open,
    input logic       array_llr_valid,
    input logic       array_llr_ready,
    input list_item_t array_llr_item,
    input logic       llr_wr_valid,
    input logic       llr_wr_ready,
    input llr_item_t  llr_wr_item,
    input logic       bypass_push,
    input logic       bypass_ready,
    input logic       bypass_pop,
    input logic       bypass_valid,

    input logic                                                 issue_list,
    input logic         [    LANES-1:0]                         chunk_lane_valid,
    input logic         [    LANES-1:0][LANE_W-1:0]             lane_s1,
    input logic                                                 advance,
    input logic                                                 load_s2,
    input logic                                                 load_s3,
    input logic                                                 load_s4,
    input logic                                                 load_s5,
    input logic                                                 load_s6,
    input layer_count_t                                         layers_s1,
    input layer_count_t                                         layers_s2,
    input layer_count_t                                         layers_s3,
    input layer_count_t                                         layers_s4,
    input layer_count_t                                         layers_s5,
    input logic         [    LANES-1:0][ SLOTS-1:0]             lane_slot_bits_s2,
    input logic         [    SLOTS-1:0][       1:0][CAND_W-1:0] quad_min_s3,
    input logic         [    SLOTS-1:0]                         tail_bits_s3,
    input logic         [    SLOTS-1:0][       1:0][CAND_W-1:0] acc_s4,
    input logic signed  [  CLAMP_W-1:0]                         diff_s5          [SLOTS],
    input logic         [    SLOTS-1:0][KIND_W-1:0]             kind_s5,
    input logic signed  [PRODUCT_W-1:0]                         product_s6       [SLOTS],
    input logic         [    SLOTS-1:0][KIND_W-1:0]             kind_s6
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned PTR_W = $clog2(DEPTH);

  typedef struct packed {
    logic marker;
    logic list;
    logic [LAYERS_MAX-1:0][QM_MAX-1:0] checked;
    logic [LAYERS_MAX-1:0][QM_MAX-1:0] best_bit;
  } expect_t;

  // invert the 3GPP PAM mapping by search
  function automatic logic [QM_MAX/2-1:0] dim_bits(int k, int value);
    int t;
    for (int bits = 0; bits < (1 << k); bits++) begin
      t = 1 - 2 * ((bits >> (k - 1)) & 1);
      for (int j = k - 2; j >= 0; j--) begin
        t = (1 - 2 * ((bits >> j) & 1)) * ((1 << (k - 1 - j)) - t);
      end
      if (t == value) begin
        return (QM_MAX / 2)'(bits);
      end
    end
    return '0;
  endfunction

  function automatic longint energy(int k, int value);
    longint points;
    points = (longint'(1) << (2 * k)) - 1;
    return (192 * value * value + points) / (2 * points);
  endfunction

  function automatic expect_t expect_of(logic marker, logic bypass, layer_count_t layer_count,
                                        logic [LAYERS_MAX-1:0][LAYER_W-1:0] perm,
                                        mod_e [LAYERS_MAX-1:0] mod_sorted,
                                        kb_entry_t [LIST_MAX-1:0] entry);
    expect_t result;
    longint metric;
    longint best_metric;
    int best;
    int layers;
    int k;
    int level;
    result = '0;
    result.marker = marker;
    result.list = !marker && !bypass;
    layers = int'(layer_count);
    best = -1;
    best_metric = 0;
    for (int e = 0; e < LIST_MAX; e++) begin
      if (entry[e].valid) begin
        metric = longint'(entry[e].distance);
        for (int l = 0; l < 2 * layers; l++) begin
          metric -= energy(int'(mod_sorted[layers-1-l/2]) + 1, int'(entry[e].sym[l]));
        end
        if (best < 0 || metric < best_metric) begin
          best = e;
          best_metric = metric;
        end
      end
    end
    if (result.list && best >= 0) begin
      for (int p = 0; p < layers; p++) begin
        k = int'(mod_sorted[p]) + 1;
        for (int b = 0; b < 2 * k; b++) begin
          level = 2 * (layers - 1 - p) + b % 2;
          result.checked[perm[p]][b] = 1'b1;
          result.best_bit[perm[p]][b] = dim_bits(k, int'(entry[best].sym[level])) [b/2];
        end
      end
    end
    return result;
  endfunction

  expect_t expect_q[DEPTH];
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [PTR_W:0] count_q;
  logic in_fire;
  logic out_fire;
  expect_t head;
  logic sign_ok;

  assign in_fire = array_llr_valid && array_llr_ready;
  assign out_fire = llr_wr_valid && llr_wr_ready;
  assign head = expect_q[read_ptr_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
    end else begin
      if (in_fire) begin
        expect_q[write_ptr_q] <= expect_of(
            array_llr_item.hdr.marker,
            array_llr_item.bypass,
            array_llr_item.layers,
            array_llr_item.perm,
            array_llr_item.mod_sorted,
            array_llr_item.entry
        );
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (out_fire) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      count_q <= count_q + (PTR_W + 1)'(in_fire) - (PTR_W + 1)'(out_fire);
    end
  end

  // compare signs, zero agreeing with either bit
  always_comb begin
    sign_ok = 1'b1;
    for (int l = 0; l < LAYERS_MAX; l++) begin
      for (int b = 0; b < QM_MAX; b++) begin
        if (head.checked[l][b]) begin
          if (head.best_bit[l][b] && llr_wr_item.llr[l][b] > 0) begin
            sign_ok = 1'b0;
          end
          if (!head.best_bit[l][b] && llr_wr_item.llr[l][b] < 0) begin
            sign_ok = 1'b0;
          end
        end
      end
    end
  end

  a_sign :
  assert property (@(posedge clk) disable iff (!rst_n) out_fire && head.list |-> sign_ok)
  else $error("aly_llr: LLR sign disagrees with the best list entry");

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_fire |-> count_q != '0 && llr_wr_item.hdr.marker == head.marker)
  else $error("aly_llr: item or marker out of order");

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_llr_valid && !array_llr_ready |=> array_llr_valid && $stable(
      array_llr_item
  ))
  else $error("aly_llr: list item changed while held");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_wr_valid && !llr_wr_ready |=> llr_wr_valid && $stable(
      llr_wr_item
  ))
  else $error("aly_llr: output changed while stalled");

  a_ready_gated :
  assert property (@(posedge clk) disable iff (!rst_n) array_llr_ready |-> gate_open)
  else $error("aly_llr: ready while the gate is closed");

  a_bypass_room :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_push |-> bypass_ready)
  else $error("aly_llr: bypass FIFO overflow");

  a_bypass_data :
  assert property (@(posedge clk) disable iff (!rst_n) bypass_pop |-> bypass_valid)
  else $error("aly_llr: bypass LLRs missing");

  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= (PTR_W + 1)'(DEPTH - 1))
  else $error("aly_llr: checker queue overflow");

  // operand registers of absent levels and layers never load
  for (genvar j = 0; j < LANES; j++) begin : g_lane
    for (genvar level = 0; level < LEVELS_MAX; level++) begin : g_level
      a_absent_level_s1 :
      assert property (@(posedge clk) disable iff (!rst_n)
          issue_list && chunk_lane_valid[j] && level >= 2 * int'(array_llr_item.layers) |=>
          $stable(
          lane_s1[j][level*LEVEL_BITS+:LEVEL_BITS]
      ))
      else $error("aly_llr: lane %0d loaded bits of absent level %0d", j, level);
    end
  end

  logic [SLOTS-1:0][  CLAMP_W-1:0] diff_s5_packed;
  logic [SLOTS-1:0][PRODUCT_W-1:0] product_s6_packed;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      diff_s5_packed[slot] = diff_s5[slot];
      product_s6_packed[slot] = product_s6[slot];
    end
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    localparam int unsigned Position = slot / QM_MAX;

    a_absent_s2 :
    assert property (@(posedge clk) disable iff (!rst_n)
        advance && load_s2 && Position >= int'(layers_s1) |=> $stable(
        lane_slot_bits_s2[0][slot]
    ) && $stable(
        lane_slot_bits_s2[LANES-1][slot]
    ))
    else $error("aly_llr: stage 2 loaded slot %0d of an absent layer", slot);

    a_absent_s3 :
    assert property (@(posedge clk) disable iff (!rst_n)
        advance && load_s3 && Position >= int'(layers_s2) |=> $stable(
        quad_min_s3[slot]
    ) && $stable(
        tail_bits_s3[slot]
    ))
    else $error("aly_llr: stage 3 loaded slot %0d of an absent layer", slot);

    a_absent_s4 :
    assert property (@(posedge clk) disable iff (!rst_n)
        advance && load_s4 && Position >= int'(layers_s3) |=> $stable(
        acc_s4[slot]
    ))
    else $error("aly_llr: stage 4 loaded slot %0d of an absent layer", slot);

    a_absent_s5 :
    assert property (@(posedge clk) disable iff (!rst_n)
        advance && load_s5 && Position >= int'(layers_s4) |=> $stable(
        diff_s5_packed[slot]
    ) && $stable(
        kind_s5[slot]
    ))
    else $error("aly_llr: stage 5 loaded slot %0d of an absent layer", slot);

    a_absent_s6 :
    assert property (@(posedge clk) disable iff (!rst_n)
        advance && load_s6 && Position >= int'(layers_s5) |=> $stable(
        product_s6_packed[slot]
    ) && $stable(
        kind_s6[slot]
    ))
    else $error("aly_llr: stage 6 loaded slot %0d of an absent layer", slot);
  end

endmodule
