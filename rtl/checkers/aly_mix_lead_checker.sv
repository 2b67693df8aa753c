// Deciding merge checker

module aly_mix_lead_checker
  import aly_pkg::*;
#(
    parameter int unsigned WIDTH = 32
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  job_valid,
    input ctx_t                                  job_ctx,
    input logic                                  job_b,
    input symbol_t    [NUM_CTX-1:0]              job_last_symbol,
    input logic                                  release_valid,
    input ctx_t                                  release_ctx,
    input logic                                  in_a_valid,
    input logic                                  in_a_ready,
    input logic       [  WIDTH-1:0]              in_a_data,
    input item_hdr_t                             in_a_hdr,
    input logic                                  in_b_valid,
    input logic                                  in_b_ready,
    input logic       [  WIDTH-1:0]              in_b_data,
    input item_hdr_t                             in_b_hdr,
    input logic                                  out_valid,
    input logic                                  out_ready,
    input logic       [  WIDTH-1:0]              out_data,
    input logic                                  entry_valid,
    input logic                                  entry_ready,
    input mix_entry_t                            entry,
    input logic                                  follow_idle,
    input logic                                  decide,
    input logic                                  pick_b,
    input logic                                  active_q,
    input mix_entry_t                            segment_q,
    input logic                                  last_b_q,
    input logic                                  clean_q,
    input logic       [NUM_CTX-1:0]              pending_q,
    input logic       [NUM_CTX-1:0][NUM_CTX-1:0] blocker_q
);

  logic a_clear;
  logic switch_free;
  logic a_waiting;
  logic b_waiting;
  logic [1:0] a_starts_q;
  logic [1:0] b_starts_q;
  logic own_marker;

  assign a_clear = blocker_q[in_a_hdr.ctx] == '0;
  assign switch_free = clean_q && follow_idle;
  assign a_waiting = in_a_valid && a_clear && !(active_q && !segment_q.source_b);
  assign b_waiting = in_b_valid && !(active_q && segment_q.source_b);

  // count the other source's segments started while a head waits, leaving
  // out the starts that an aborted job forces onto one source and a job's
  // marker right behind its own symbol
  assign own_marker = entry.marker && !segment_q.marker && entry.ctx == segment_q.ctx &&
      pick_b == segment_q.source_b;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_starts_q <= '0;
      b_starts_q <= '0;
    end else begin
      if (!b_waiting || (decide && pick_b)) begin
        a_starts_q <= '0;
      end else if (decide && switch_free && !own_marker && a_starts_q != '1) begin
        a_starts_q <= a_starts_q + 1'b1;
      end
      if (!a_waiting || (decide && !pick_b)) begin
        b_starts_q <= '0;
      end else if (decide && switch_free && !own_marker && b_starts_q != '1) begin
        b_starts_q <= b_starts_q + 1'b1;
      end
    end
  end

  // A ready DFT-spread symbol waits for at most one CP-OFDM segment, and a
  // clear CP-OFDM symbol for at most one DFT-spread segment.
  a_b_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) a_starts_q <= 2'd1)
  else $error("aly_mix_lead: a waiting source b head saw two source a segments start");

  a_a_wait_bound :
  assert property (@(posedge clk) disable iff (!rst_n) b_starts_q <= 2'd1)
  else $error("aly_mix_lead: a waiting clear source a head saw two source b segments start");

  // Keep the start order and the source b jobs not yet released, apart
  // from the merge's own masks.
  logic [7:0] start_count_q;
  logic [NUM_CTX-1:0][7:0] stamp_q;
  logic [NUM_CTX-1:0] b_open_q;
  logic older_b_open;
  logic [7:0] age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_count_q <= '0;
      stamp_q <= '0;
      b_open_q <= '0;
    end else begin
      if (job_valid) begin
        start_count_q <= start_count_q + 1'b1;
        stamp_q[job_ctx] <= start_count_q;
        b_open_q[job_ctx] <= job_b;
      end
      if (release_valid) begin
        b_open_q[release_ctx] <= 1'b0;
      end
    end
  end

  always_comb begin
    older_b_open = 1'b0;
    age = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      age = stamp_q[in_a_hdr.ctx] - stamp_q[c];
      if (b_open_q[c] && ctx_t'(c) != in_a_hdr.ctx && !age[7] && age != '0) begin
        older_b_open = 1'b1;
      end
    end
  end

  // no source a segment while an older source b job is in the shared unit
  a_a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) decide && !pick_b |-> !older_b_open)
  else $error("aly_mix_lead: source a segment chosen before older source b jobs cleared");

  // leave a source only after a clean end with the follower idle
  a_switch_rule :
  assert property (@(posedge clk) disable iff (!rst_n) decide && pick_b != last_b_q |-> switch_free)
  else $error("aly_mix_lead: source changed after a cut segment or with the follower busy");

  a_release_pending :
  assert property (@(posedge clk) disable iff (!rst_n) release_valid |-> pending_q[release_ctx])
  else $error("aly_mix_lead: release of a context with no source b job pending");

  a_job_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> !pending_q[job_ctx])
  else $error("aly_mix_lead: job started in a context whose source b marker is still due");

  // Note the marker that must be decided next, from the items taken: the
  // job's last symbol ended, or a symbol segment met a marker and was cut.
  logic fire_a;
  logic fire_b;
  item_hdr_t fired;
  logic segment_head_marker;
  logic segment_head_valid;
  logic last_symbol_end;
  logic cut;
  logic expect_q;
  logic expect_b_q;
  ctx_t expect_ctx_q;
  logic expect_head;
  longint unsigned wait_q;
  longint unsigned wait_max_q;
  longint unsigned due_count_q;

  assign fire_a = in_a_valid && in_a_ready;
  assign fire_b = in_b_valid && in_b_ready;
  assign fired = fire_b ? in_b_hdr : in_a_hdr;
  assign segment_head_marker = segment_q.source_b ? in_b_hdr.marker : in_a_hdr.marker;
  assign segment_head_valid = segment_q.source_b ? in_b_valid : in_a_valid;
  assign last_symbol_end = (fire_a || fire_b) && !fired.marker && fired.symbol_last &&
      fired.symbol == job_last_symbol[fired.ctx];
  assign cut = active_q && !segment_q.marker && segment_head_valid && segment_head_marker;
  assign expect_head = expect_b_q ? in_b_valid && in_b_hdr.marker && in_b_hdr.ctx == expect_ctx_q
                                  : in_a_valid && in_a_hdr.marker && in_a_hdr.ctx == expect_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q <= 1'b0;
      expect_b_q <= 1'b0;
      expect_ctx_q <= '0;
      wait_q <= 0;
      wait_max_q <= 0;
      due_count_q <= 0;
    end else begin
      if (last_symbol_end || cut) begin
        expect_q <= 1'b1;
        expect_b_q <= segment_q.source_b;
        expect_ctx_q <= segment_q.ctx;
        wait_q <= 0;
        due_count_q <= due_count_q + 1;
      end else if (decide) begin
        expect_q <= 1'b0;
      end else if (expect_q && !expect_head) begin
        wait_q <= wait_q + 1;
      end
      if (expect_q && expect_head && wait_q > wait_max_q) begin
        wait_max_q <= wait_q;
      end
    end
  end

  // the job's own marker is the next decision
  a_marker_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && expect_q |-> entry.marker && entry.ctx == expect_ctx_q &&
      pick_b == expect_b_q)
  else $error("aly_mix_lead: a job's last symbol or cut symbol was not followed by its marker");

  // and it is decided on the cycle it reaches the head, room permitting
  a_marker_prompt :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_q && !active_q && expect_head && entry_ready |-> decide)
  else $error("aly_mix_lead: a due marker at the head of its source was not decided");

  final begin
    if (due_count_q != 0) begin
      $display(
          "aly_mix_lead_checker: %0d markers due, longest wait for one to reach the head %0d cycles",
          due_count_q, wait_max_q);
    end
  end

  a_entry_room :
  assert property (@(posedge clk) disable iff (!rst_n) entry_valid |-> entry_ready)
  else $error("aly_mix_lead: decision without room in the follower FIFOs");

  a_segment_items :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_a_ready |-> active_q && !segment_q.source_b) and
      (in_b_ready |-> active_q && segment_q.source_b))
  else $error("aly_mix_lead: took an item outside the segment's source");

  a_a_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_a_valid && !in_a_ready |=> in_a_valid && $stable(
      in_a_data
  ))
  else $error("aly_mix_lead: source a dropped or changed an item");

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_b_valid && !in_b_ready |=> in_b_valid && $stable(
      in_b_data
  ))
  else $error("aly_mix_lead: source b dropped or changed an item");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && !out_ready |=> out_valid && $stable(
      out_data
  ))
  else $error("aly_mix_lead: output changed while held");

endmodule
