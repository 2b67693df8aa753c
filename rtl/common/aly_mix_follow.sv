// Segment merge that follows the decided order

module aly_mix_follow
  import aly_pkg::*;
#(
    parameter int unsigned WIDTH        = 32,
    parameter int unsigned ENTRIES      = 4,
    parameter bit          EARLY_MARKER = 1'b0
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     entry_valid,
    output logic                     entry_ready,
    input  mix_entry_t               entry,
    input  logic       [NUM_CTX-1:0] b_silent,
    output logic                     idle,
    input  logic                     in_a_valid,
    output logic                     in_a_ready,
    input  logic       [  WIDTH-1:0] in_a_data,
    input  item_hdr_t                in_a_hdr,
    input  logic                     in_b_valid,
    output logic                     in_b_ready,
    input  logic       [  WIDTH-1:0] in_b_data,
    input  item_hdr_t                in_b_hdr,
    output logic                     out_valid,
    input  logic                     out_ready,
    output logic       [  WIDTH-1:0] out_data
);

  logic head_valid;
  logic head_pop;
  mix_entry_t head;
  logic [$clog2(ENTRIES+1)-1:0] entry_count;
  logic [NUM_CTX-1:0] early_q;

  logic item_valid;
  item_hdr_t item;
  logic skip;
  logic belongs;
  logic fire;
  logic early_pass;

  // decisions of the leader, oldest first
  aly_fifo #(
      .WIDTH($bits(mix_entry_t)),
      .DEPTH(ENTRIES)
  ) u_entries (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (entry_valid),
      .in_ready (entry_ready),
      .in_data  (entry),
      .out_valid(head_valid),
      .out_ready(head_pop),
      .out_data (head),
      .count    (entry_count)
  );

  // An entry with nothing to pass here ends at once: a symbol that source b
  // never sends, or any entry of a job whose marker already went early.
  assign skip = head_valid &&
      ((head.source_b && !head.marker && b_silent[head.ctx]) || early_q[head.ctx]);

  // pass the items that belong to the head entry
  assign item_valid = head.source_b ? in_b_valid : in_a_valid;
  assign item = head.source_b ? in_b_hdr : in_a_hdr;
  assign belongs = item.ctx == head.ctx && (head.marker || (EARLY_MARKER && item.marker) ||
      (!item.marker && item.symbol == head.symbol));

  assign out_valid = head_valid && !skip && item_valid && belongs;
  assign out_data = head.source_b ? in_b_data : in_a_data;
  assign in_a_ready = head_valid && !skip && !head.source_b && belongs && out_ready;
  assign in_b_ready = head_valid && !skip && head.source_b && belongs && out_ready;
  assign fire = out_valid && out_ready;

  assign head_pop = skip || (fire && (item.marker || (!head.marker && item.symbol_last))) ||
      (head_valid && !skip && item_valid && !belongs);

  // Keep the job's channel marker noted when it passes inside a symbol, so
  // that the job's later entries pass nothing.
  assign early_pass = EARLY_MARKER && fire && item.marker && !head.marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_q <= '0;
    end else if (early_pass) begin
      early_q[head.ctx] <= 1'b1;
    end else if (skip && head.marker) begin
      early_q[head.ctx] <= 1'b0;
    end
  end

  assign idle = entry_count == '0 && early_q == '0;

endmodule
