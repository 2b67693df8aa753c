// QR unit checker

module aly_qr_checker
  import aly_pkg::*;
  import aly_qr_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned NUM_ANTENNAS = ANTENNAS_MAX,
    parameter int unsigned RESULT_DEPTH = 16,
    localparam int unsigned BEATS = (NUM_ANTENNAS + NUM_LAYERS + BEAT_ROWS - 1) / BEAT_ROWS,
    localparam int unsigned COUNT_W = $clog2(RESULT_DEPTH + 1)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      gate_open,
    input logic                      busy,
    input job_t       [ NUM_CTX-1:0] cfg_all_job,
    input logic                      rd_qr_chan_valid,
    input logic                      rd_qr_chan_ready,
    input chan_item_t                rd_qr_chan_item,
    input logic                      rd_qr_re_valid,
    input logic                      rd_qr_re_ready,
    input re_item_t                  rd_qr_re_item,
    input logic                      qr_disp_valid,
    input logic                      qr_disp_ready,
    input rot_item_t                 qr_disp_item,
    input logic                      head_valid,
    input ctx_t                      head_ctx,
    input logic                      head_marker,
    input logic                      head_release,
    input logic                      head_discard,
    input logic                      head_closing,
    input logic                      re_drop,
    input logic       [NUM_LAYERS:0] step_valid,
    input logic       [NUM_LAYERS:0] step_first,
    input logic       [NUM_LAYERS:0] step_last,
    input logic       [ COUNT_W-1:0] result_count
);

  // ---------------------------------------------------------------------------
  // Handshakes

  a_chan_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_qr_chan_valid && !rd_qr_chan_ready |=> rd_qr_chan_valid && $stable(
      rd_qr_chan_item
  ))
  else $error("aly_qr: channel producer changed a held item");

  a_re_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_qr_re_valid && !rd_qr_re_ready |=> rd_qr_re_valid && $stable(
      rd_qr_re_item
  ))
  else $error("aly_qr: RE producer changed a held item");

  a_disp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      qr_disp_valid && !qr_disp_ready |=> qr_disp_valid && $stable(
      qr_disp_item
  ))
  else $error("aly_qr: rot item changed while stalled");

  // no transfer on an edge the gated clock does not deliver
  a_gate_chan :
  assert property (@(posedge clk) disable iff (!rst_n) !gate_open |-> !rd_qr_chan_ready)
  else $error("aly_qr: channel ready while the gate is closed");

  a_gate_re :
  assert property (@(posedge clk) disable iff (!rst_n) !gate_open |-> !rd_qr_re_ready)
  else $error("aly_qr: RE ready while the gate is closed");

  a_reset_chan :
  assert property (@(posedge clk) !rst_n |-> !rd_qr_chan_ready && !rd_qr_re_ready && !qr_disp_valid)
  else $error("aly_qr: handshake open during reset");

  a_busy_output :
  assert property (@(posedge clk) disable iff (!rst_n) qr_disp_valid |-> busy)
  else $error("aly_qr: output valid while not busy");

  a_busy_head :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> busy)
  else $error("aly_qr: result held while not busy");

  // ---------------------------------------------------------------------------
  // Decomposition pipeline

  logic [3:0] since_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start_q <= 4'd15;
    end else if (step_valid[0] && step_first[0]) begin
      since_start_q <= 4'd1;
    end else if (since_start_q != 4'd15) begin
      since_start_q <= since_start_q + 1'b1;
    end
  end

  // the step scalars are held in single registers, so starts must keep their spacing
  a_start_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      step_valid[0] && step_first[0] |-> since_start_q >= 4'(DECOMP_INTERVAL))
  else $error("aly_qr: decompositions started closer than the interval");

  for (genvar step = 0; step <= NUM_LAYERS; step++) begin : g_step_beats
    logic [3:0] beat_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_q <= '0;
      end else if (step_valid[step]) begin
        beat_q <= step_last[step] ? '0 : beat_q + 1'b1;
      end
    end

    a_beats :
    assert property (@(posedge clk) disable iff (!rst_n)
        step_valid[step] |-> (step_first[step] == (beat_q == '0))
        && (step_last[step] == (beat_q == 4'(BEATS - 1))))
    else $error("aly_qr: step %0d item is not %0d contiguous beats", step, BEATS);

    a_contiguous :
    assert property (@(posedge clk) disable iff (!rst_n)
        step_valid[step] && !step_last[step] |=> step_valid[step])
    else $error("aly_qr: step %0d beats not contiguous", step);
  end

  a_result_depth :
  assert property (@(posedge clk) disable iff (!rst_n) result_count <= COUNT_W'(RESULT_DEPTH))
  else $error("aly_qr: result queue overflow");

  // ---------------------------------------------------------------------------
  // RE pairing

  job_t re_job;
  logic re_qr;
  assign re_job = cfg_all_job[rd_qr_re_item.hdr.ctx];
  assign re_qr  = job_needs_qr(re_job);

  // Jobs of different modes take turns at symbol ends, so an RE of the next
  // job can wait while the last group of the previous one is released.
  a_head_job :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_qr_re_valid && re_qr && head_valid && !head_closing |->
      head_ctx == rd_qr_re_item.hdr.ctx)
  else $error("aly_qr: head of the result queue belongs to another job");

  // a job that ends normally consumes every group before its marker
  a_no_leftover :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_discard |-> rd_qr_re_item.hdr.status == STATUS_ABORTED)
  else $error("aly_qr: groups left over at the end of a job that was not aborted");

  a_discard_group :
  assert property (@(posedge clk) disable iff (!rst_n) head_discard |-> head_valid && !head_marker)
  else $error("aly_qr: a marker was discarded as a group");

  // Record the status of each job's channel marker, so that a dropped RE
  // can be checked against it.
  logic [NUM_CTX-1:0] chan_aborted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_aborted_q <= '0;
    end else begin
      if (rd_qr_chan_valid && rd_qr_chan_ready && rd_qr_chan_item.hdr.marker) begin
        chan_aborted_q[rd_qr_chan_item.hdr.ctx] <= rd_qr_chan_item.hdr.status == STATUS_ABORTED;
      end
      if (rd_qr_re_valid && rd_qr_re_ready && rd_qr_re_item.hdr.marker) begin
        chan_aborted_q[rd_qr_re_item.hdr.ctx] <= 1'b0;
      end
    end
  end

  // only the first RE of a group cut short by an abort is dropped
  a_drop_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_qr_re_valid && re_drop |-> !rd_qr_re_item.hdr.marker
      && chan_aborted_q[rd_qr_re_item.hdr.ctx]
      && (!re_qr || (head_valid && head_marker && head_ctx == rd_qr_re_item.hdr.ctx)))
  else $error("aly_qr: RE dropped although its group was not cut by an abort");

  a_drop_ready :
  assert property (@(posedge clk) disable iff (!rst_n) re_drop |-> rd_qr_re_ready)
  else $error("aly_qr: RE dropped without a handshake");

  a_release_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_release |-> head_valid)
  else $error("aly_qr: release without a head");

  // count the REs rotated with the head group
  localparam int unsigned GROUP_COUNT_W = $clog2(DFTS_SIZE_MAX + 1);

  logic [GROUP_COUNT_W-1:0] group_res_q;
  logic re_rotated;
  logic head_dfts;
  logic [GROUP_COUNT_W-1:0] group_size;

  assign re_rotated = rd_qr_re_valid && rd_qr_re_ready && re_qr && !rd_qr_re_item.hdr.marker
      && head_valid && !head_marker;
  assign head_dfts = cfg_all_job[head_ctx].mode_dfts;
  always_comb begin
    if (head_dfts) begin
      group_size = GROUP_COUNT_W'(12 * int'(cfg_all_job[head_ctx].num_prb));
    end else begin
      group_size = GROUP_COUNT_W'(gran_size(cfg_all_job[head_ctx].gran));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_res_q <= '0;
    end else if (head_release || head_discard) begin
      group_res_q <= '0;
    end else if (re_rotated) begin
      group_res_q <= group_res_q + 1'b1;
    end
  end

  // A group of a CP-OFDM job covers G REs and one of a DFT-spread job all M
  // samples of its symbol, so a group released without its marker has exactly
  // that many.
  a_group_size :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_release && !head_discard && head_valid && !head_marker |-> group_res_q == group_size)
  else $error("aly_qr: group released after %0d REs, expected %0d", group_res_q, group_size);

  a_dfts_group_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      re_rotated && re_job.mode_dfts |-> (group_res_q + 1'b1 == group_size)
      == rd_qr_re_item.hdr.symbol_last)
  else $error("aly_qr: sample %0d of %0d has the wrong symbol_last", group_res_q, group_size);

  // every RE item leaves once, in order
  typedef struct packed {
    logic marker;
    ctx_t ctx;
    subcarrier_t subcarrier;
  } order_t;

  order_t order_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      order_q.delete();
    end else begin
      if (rd_qr_re_valid && rd_qr_re_ready && !re_drop) begin
        order_q.push_back({rd_qr_re_item.hdr.marker, rd_qr_re_item.hdr.ctx, rd_qr_re_item.subcarrier
                          });
      end
      if (qr_disp_valid && qr_disp_ready) begin
        if (order_q.size() == 0) begin
          $error("aly_qr: rot item without an RE item");
        end else begin
          if (order_q[0] != {qr_disp_item.hdr.marker, qr_disp_item.hdr.ctx, qr_disp_item.subcarrier}) begin
            $error("aly_qr: rot item out of order");
          end
          void'(order_q.pop_front());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath activity, reported at the end of a run

  longint unsigned cycles_q;
  longint unsigned beat_cycles_q;
  longint unsigned rotate_cycles_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycles_q <= 0;
      beat_cycles_q <= 0;
      rotate_cycles_q <= 0;
    end else if (gate_open) begin
      cycles_q <= cycles_q + 1;
      beat_cycles_q <= beat_cycles_q + longint'($countones(step_valid));
      rotate_cycles_q <= rotate_cycles_q + longint'(rd_qr_re_valid && rd_qr_re_ready);
    end
  end

  final begin
    if (cycles_q != 0) begin
      $display(
          "aly_qr_checker: %0d open cycles, decomposition beat duty %0.3f, RE accept duty %0.3f",
          cycles_q, real'(beat_cycles_q) / (real'(cycles_q) * real'(NUM_LAYERS + 1)),
          real'(rotate_cycles_q) / real'(cycles_q));
    end
  end

  // ---------------------------------------------------------------------------
  // Target 4 activity

  // The counters sit in every flop-holding block of the unit; this sums them
  // and adds the unit's own start flop, which loads on every edge.
  localparam longint unsigned RUN_BITS = 1;

  longint unsigned run_enable_bits_q;
  longint unsigned step_enable_bits[NUM_LAYERS];
  longint unsigned step_flop_bits[NUM_LAYERS];
  longint unsigned enable_bits;
  longint unsigned flop_bits;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_enable_bits_q <= 0;
    end else begin
      run_enable_bits_q <= run_enable_bits_q + RUN_BITS;
    end
  end

  for (genvar step = 0; step < NUM_LAYERS; step++) begin : g_step_activity
    assign step_enable_bits[step] = g_step[step].u_step.u_activity.enable_bits_q +
        g_step[step].u_step.u_update.u_activity.enable_bits_q +
        g_step[step].u_step.u_rsqrt.u_activity.enable_bits_q +
        g_step[step].u_step.u_meta_fifo.u_activity.enable_bits_q +
        g_step[step].u_step.u_row_ram.u_activity.enable_bits_q;
    assign step_flop_bits[step] = g_step[step].u_step.u_activity.flop_bits +
        g_step[step].u_step.u_update.u_activity.flop_bits +
        g_step[step].u_step.u_rsqrt.u_activity.flop_bits +
        g_step[step].u_step.u_meta_fifo.u_activity.flop_bits +
        g_step[step].u_step.u_row_ram.u_activity.flop_bits;
  end

  always_comb begin
    enable_bits = run_enable_bits_q + u_front.u_activity.enable_bits_q +
        u_result.u_activity.enable_bits_q + u_result.u_result_ram.u_activity.enable_bits_q +
        u_rotate.u_activity.enable_bits_q + u_rotate.u_tri_fifo.u_activity.enable_bits_q +
        u_rotate.u_tri_fifo.u_ram.u_activity.enable_bits_q +
        u_rotate.u_head_fifo.u_activity.enable_bits_q;
    flop_bits = RUN_BITS + u_front.u_activity.flop_bits + u_result.u_activity.flop_bits +
        u_result.u_result_ram.u_activity.flop_bits + u_rotate.u_activity.flop_bits +
        u_rotate.u_tri_fifo.u_activity.flop_bits + u_rotate.u_tri_fifo.u_ram.u_activity.flop_bits +
        u_rotate.u_head_fifo.u_activity.flop_bits;
    for (int step = 0; step < NUM_LAYERS; step++) begin
      enable_bits += step_enable_bits[step];
      flop_bits += step_flop_bits[step];
    end
  end

`ifdef ALY_ACTIVITY
  import "DPI-C" function void aly_activity_report(
    input string unit,
    input longint unsigned enable_bits,
    input longint unsigned flop_bits
  );

  final begin
    aly_activity_report("aly_qr", enable_bits, flop_bits);
  end
`endif

endmodule
