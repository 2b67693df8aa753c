// LLR unit checker

module aly_llr_checker
  import aly_pkg::*;
(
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
    input logic       bypass_valid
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

endmodule
