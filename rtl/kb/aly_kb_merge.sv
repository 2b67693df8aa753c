// K-best top-two selector

module aly_kb_merge
  import aly_pkg::*;
  import aly_kb_pkg::*;
(
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 run,
    input  logic                 in_valid,
    input  slot_t                in_slot,
    input  kb_pair_t [K_MAX-1:0] in_leaf,
    output logic                 final_valid,
    output slot_t                final_slot,
    output rank_t                final_first,
    output rank_t                final_second,
    output logic                 out_valid,
    output slot_t                out_slot,
    output kb_pair_t             out_pair
);

  localparam int unsigned GROUPS = 4;
  localparam int unsigned GROUP_SIZE = K_MAX / GROUPS;

  logic valid_q;
  slot_t slot_q;
  kb_pair_t group_q[GROUPS];
  kb_pair_t group_best[GROUPS];
  kb_pair_t final_best;

  // reduce each group of four parents
  always_comb begin
    for (int unsigned group = 0; group < GROUPS; group++) begin
      kb_pair_t low;
      kb_pair_t high;
      low = pair_merge(in_leaf[GROUP_SIZE*group], in_leaf[GROUP_SIZE*group+1]);
      high = pair_merge(in_leaf[GROUP_SIZE*group+2], in_leaf[GROUP_SIZE*group+3]);
      group_best[group] = pair_merge(low, high);
    end
  end

  // reduce the four groups
  always_comb begin
    kb_pair_t low;
    kb_pair_t high;
    low = pair_merge(group_q[0], group_q[1]);
    high = pair_merge(group_q[2], group_q[3]);
    final_best = pair_merge(low, high);
  end

  // the winners a cycle early, to address the parent RAMs
  assign final_valid  = valid_q;
  assign final_slot   = slot_q;
  assign final_first  = final_best.first.parent;
  assign final_second = final_best.second.parent;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q   <= 1'b0;
      out_valid <= 1'b0;
    end else if (run) begin
      valid_q   <= in_valid;
      out_valid <= valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (run && in_valid) begin
      slot_q <= in_slot;
      for (int unsigned group = 0; group < GROUPS; group++) begin
        group_q[group] <= group_best[group];
      end
    end
    if (run && valid_q) begin
      out_slot <= slot_q;
      out_pair <= final_best;
    end
  end

endmodule
