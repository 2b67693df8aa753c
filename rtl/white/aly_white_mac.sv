// Multiply-accumulate of the whitening solver

module aly_white_mac
  import aly_white_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                issue,
    input  term_t               issue_term,
    input  logic                issue_first,
    input  logic                round,
    input  logic  [SHIFT_W-1:0] round_shift,
    output acc_t                rounded
);

  localparam int unsigned A_LOW_W = 19;
  localparam int unsigned B_LOW_W = 16;
  localparam int unsigned PART_W = OP_A_W + OP_B_W;

  term_t term_s1_q;
  logic issue_s1_q;
  logic first_s1_q;
  logic signed [PART_W-1:0] part_ll_s2_q;
  logic signed [PART_W-1:0] part_lh_s2_q;
  logic signed [PART_W-1:0] part_hl_s2_q;
  logic signed [PART_W-1:0] part_hh_s2_q;
  logic negate_s2_q;
  logic issue_s2_q;
  logic first_s2_q;
  acc_t acc_q;
  acc_t rounded_q;

  // operands, four partial products, accumulate
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_s1_q <= 1'b0;
      issue_s2_q <= 1'b0;
    end else begin
      issue_s1_q <= issue;
      issue_s2_q <= issue_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      term_s1_q  <= issue_term;
      first_s1_q <= issue_first;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_s1_q) begin
      logic signed [A_LOW_W:0] a_low;
      logic signed [OP_A_W-A_LOW_W-1:0] a_high;
      logic signed [B_LOW_W:0] b_low;
      logic signed [OP_B_W-B_LOW_W-1:0] b_high;
      a_low  = {1'b0, term_s1_q.a[A_LOW_W-1:0]};
      a_high = term_s1_q.a[OP_A_W-1:A_LOW_W];
      b_low  = {1'b0, term_s1_q.b[B_LOW_W-1:0]};
      b_high = term_s1_q.b[OP_B_W-1:B_LOW_W];
      part_ll_s2_q <= PART_W'(a_low) * PART_W'(b_low);
      part_lh_s2_q <= PART_W'(a_low) * PART_W'(b_high);
      part_hl_s2_q <= PART_W'(a_high) * PART_W'(b_low);
      part_hh_s2_q <= PART_W'(a_high) * PART_W'(b_high);
      negate_s2_q  <= term_s1_q.negate;
      first_s2_q   <= first_s1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue_s2_q) begin
      acc_t product;
      product = acc_t'(part_ll_s2_q) + (acc_t'(part_lh_s2_q) <<< B_LOW_W)
          + (acc_t'(part_hl_s2_q) <<< A_LOW_W) + (acc_t'(part_hh_s2_q) <<< (A_LOW_W + B_LOW_W));
      if (first_s2_q) begin
        acc_q <= negate_s2_q ? -product : product;
      end else begin
        acc_q <= negate_s2_q ? acc_q - product : acc_q + product;
      end
    end
  end

  // round the finished sum
  always_ff @(posedge clk) begin
    if (round) begin
      rounded_q <= (acc_q + (acc_t'(1) <<< (round_shift - 1'b1))) >>> round_shift;
    end
  end

  assign rounded = rounded_q;

endmodule
