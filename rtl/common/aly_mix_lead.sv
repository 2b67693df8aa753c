// Segment merge that decides the order

module aly_mix_lead
  import aly_pkg::*;
#(
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     job_valid,
    input  ctx_t                     job_ctx,
    input  logic                     job_b,
    input  symbol_t    [NUM_CTX-1:0] job_last_symbol,
    input  logic                     release_valid,
    input  ctx_t                     release_ctx,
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
    output logic       [  WIDTH-1:0] out_data,
    output logic                     entry_valid,
    input  logic                     entry_ready,
    output mix_entry_t               entry,
    input  logic                     follow_idle
);

  logic [NUM_CTX-1:0] pending_q;
  logic [NUM_CTX-1:0][NUM_CTX-1:0] blocker_q;
  logic [NUM_CTX-1:0] release_mask;
  logic active_q;
  mix_entry_t segment_q;
  logic last_b_q;
  logic clean_q;
  logic open_q;
  logic due_q;

  logic a_clear;
  logic marker_next;
  logic stay;
  logic take_a;
  logic take_b;
  logic pick_b;
  logic decide;
  logic head_valid;
  ctx_t head_ctx;
  symbol_t head_symbol;
  logic head_marker;
  logic head_last;
  logic belongs;
  logic fire;
  logic end_clean;
  logic end_cut;
  logic end_due;

  // B jobs still in the shared unit ahead of each A job
  always_comb begin
    release_mask = '0;
    if (release_valid) begin
      release_mask[release_ctx] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      blocker_q <= '0;
    end else if (job_valid || release_valid) begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (job_valid && job_ctx == ctx_t'(c)) begin
          pending_q[c] <= job_b;
          blocker_q[c] <= job_b ? '0 : pending_q & ~release_mask;
        end else begin
          pending_q[c] <= pending_q[c] && !release_mask[c];
          blocker_q[c] <= blocker_q[c] & ~release_mask;
        end
      end
    end
  end

  // Decide a job's marker next once its last symbol or a cut symbol has
  // ended, and hold the source until the marker arrives. The marker needs no
  // further decision to get there, and the other source's segment could
  // hold the job's record for a whole symbol.
  assign marker_next = open_q && head_valid && head_marker && head_ctx == segment_q.ctx;
  assign stay = due_q || marker_next || !clean_q || !follow_idle;

  // Choose the next segment. Leaving the source of the previous segment
  // needs a clean end and an idle follower, so a cut symbol is always
  // followed by its own job's marker.
  assign a_clear = blocker_q[in_a_hdr.ctx] == '0;
  assign take_a = in_a_valid && a_clear && (!last_b_q || !stay);
  assign take_b = in_b_valid && (last_b_q || !stay);
  assign pick_b = take_b && (!take_a || !last_b_q);
  assign decide = !active_q && (take_a || take_b) && entry_ready;

  assign entry_valid = decide;
  always_comb begin
    entry.source_b = pick_b;
    entry.ctx = pick_b ? in_b_hdr.ctx : in_a_hdr.ctx;
    entry.symbol = pick_b ? in_b_hdr.symbol : in_a_hdr.symbol;
    entry.marker = pick_b ? in_b_hdr.marker : in_a_hdr.marker;
  end

  // pass the items of the segment
  assign head_valid = segment_q.source_b ? in_b_valid : in_a_valid;
  assign head_ctx = segment_q.source_b ? in_b_hdr.ctx : in_a_hdr.ctx;
  assign head_symbol = segment_q.source_b ? in_b_hdr.symbol : in_a_hdr.symbol;
  assign head_marker = segment_q.source_b ? in_b_hdr.marker : in_a_hdr.marker;
  assign head_last = segment_q.source_b ? in_b_hdr.symbol_last : in_a_hdr.symbol_last;
  assign belongs = head_ctx == segment_q.ctx &&
      (segment_q.marker ? head_marker : !head_marker && head_symbol == segment_q.symbol);

  assign out_valid = active_q && head_valid && belongs;
  assign out_data = segment_q.source_b ? in_b_data : in_a_data;
  assign in_a_ready = active_q && !segment_q.source_b && belongs && out_ready;
  assign in_b_ready = active_q && segment_q.source_b && belongs && out_ready;
  assign fire = out_valid && out_ready;

  assign end_clean = fire && (head_marker || head_last);
  assign end_cut = active_q && head_valid && !belongs;
  assign end_due = !segment_q.marker &&
      (end_cut || segment_q.symbol == job_last_symbol[segment_q.ctx]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q  <= 1'b0;
      segment_q <= '0;
      last_b_q  <= 1'b0;
      clean_q   <= 1'b1;
      open_q    <= 1'b0;
      due_q     <= 1'b0;
    end else begin
      if (decide) begin
        active_q  <= 1'b1;
        segment_q <= entry;
        last_b_q  <= pick_b;
        open_q    <= !entry.marker;
        due_q     <= 1'b0;
      end else if (end_clean || end_cut) begin
        active_q <= 1'b0;
        clean_q  <= end_clean;
        due_q    <= end_due;
      end
    end
  end

endmodule
