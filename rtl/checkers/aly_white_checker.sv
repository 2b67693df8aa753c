// aly_white checker

module aly_white_checker
  import aly_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            gate_open,
    input logic                                            busy,
    input logic                                            mmse_white_valid,
    input logic                                            mmse_white_ready,
    input ginv_item_t                                      mmse_white_item,
    input logic                                            idft_white_valid,
    input logic                                            idft_white_ready,
    input idft_item_t                                      idft_white_item,
    input logic                                            white_qr_chan_valid,
    input logic                                            white_qr_re_valid,
    input logic                                            white_lin_valid,
    input logic                                            acc_active,
    input logic                                            marker_take,
    input logic                                            head_ready,
    input ctx_t                                            head_ctx,
    input symbol_t                                         head_symbol,
    input logic                                            head_drop,
    input status_e                                         head_drop_status,
    input logic                                            marker_join,
    input logic                                            split,
    input logic                                            pivot_valid,
    input logic       [  RSQRT_IN_W-1:0]                   pivot_value,
    input logic                                            chan_push,
    input logic                                            chan_in_ready,
    input chan_item_t                                      chan_in_item,
    input logic                                            out_push,
    input logic                                            re_in_ready,
    input logic                                            lin_in_ready,
    input logic                                            release_valid,
    input logic                                            release_index,
    input logic                                            oldest_index,
    input job_t       [     NUM_CTX-1:0]                   cfg_all_job,
    input logic                                            solve_start,
    input logic                                            solve_done,
    input logic                                            solve_busy,
    input ctx_t                                            solve_ctx,
    input logic       [  LAYERS_MAX-1:0]                   acc_diag_load,
    input logic       [OFF_DIAG_MAX-1:0]                   acc_off_load,
    input logic       [  LAYERS_MAX-1:0]                   slot_lane_load,
    input logic       [  LAYERS_MAX-1:0]                   slot_diag_load,
    input logic       [OFF_DIAG_MAX-1:0]                   slot_off_load,
    input logic       [  LAYERS_MAX-1:0]                   d_diag_load,
    input logic       [  LAYERS_MAX-1:0]                   s_diag_load,
    input logic       [  LAYERS_MAX-1:0]                   v_diag_load,
    input logic       [  LAYERS_MAX-1:0]                   gain_load,
    input logic       [             1:0][OFF_DIAG_MAX-1:0] d_off_load,
    input logic       [             1:0][OFF_DIAG_MAX-1:0] s_off_load,
    input logic       [             1:0][OFF_DIAG_MAX-1:0] v_off_load,
    input logic       [             1:0][  LAYERS_MAX-1:0] column_load,
    input logic       [  LAYERS_MAX-1:0]                   z_load,
    input logic       [  LAYERS_MAX-1:0]                   product_load,
    input logic       [  LAYERS_MAX-1:0]                   scaled_load,
    input logic       [  LAYERS_MAX-1:0]                   high_load,
    input logic       [  LAYERS_MAX-1:0]                   low_load,
    input logic       [  LAYERS_MAX-1:0]                   sum_load,
    input logic       [  LAYERS_MAX-1:0]                   white_load,
    input logic       [  LAYERS_MAX-1:0]                   eq_s3_load,
    input logic       [  LAYERS_MAX-1:0]                   eq_s4_load,
    input logic       [  LAYERS_MAX-1:0]                   eq_s5_load,
    input logic       [  LAYERS_MAX-1:0]                   eq_s6_load
);

  // loaded diagonal of the whitening covariance, 24 fraction bits
  localparam logic [RSQRT_IN_W-1:0] PIVOT_MIN = 1;
  localparam logic [RSQRT_IN_W-1:0] PIVOT_MAX = (1 << 25) - 1;

  logic solve_seen_q;
  logic sample_take;
  logic group_take;
  layer_count_t group_layers;
  layer_count_t solve_layers;
  layer_count_t sample_layers;

  assign sample_take = idft_white_valid && idft_white_ready && !idft_white_item.hdr.marker;
  assign group_take = mmse_white_valid && mmse_white_ready && !mmse_white_item.hdr.marker;
  assign group_layers = cfg_all_job[mmse_white_item.hdr.ctx].layers;
  assign solve_layers = cfg_all_job[solve_ctx].layers;
  assign sample_layers = cfg_all_job[idft_white_item.hdr.ctx].layers;

  // solver starts since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      solve_seen_q <= 1'b0;
    end else if (solve_start) begin
      solve_seen_q <= 1'b1;
    end
  end

  // handshakes
  a_group_gate :
  assert property (@(posedge clk) disable iff (!rst_n) mmse_white_ready |-> gate_open)
  else $error("aly_white: group input ready while the gate is closed");

  a_sample_gate :
  assert property (@(posedge clk) disable iff (!rst_n) idft_white_ready |-> gate_open)
  else $error("aly_white: sample input ready while the gate is closed");

  a_reset_closed :
  assert property (@(posedge clk) !rst_n |-> !mmse_white_ready && !idft_white_ready)
  else $error("aly_white: input ready during reset");

  a_group_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mmse_white_valid && !mmse_white_ready |=> mmse_white_valid && $stable(
      mmse_white_item
  ))
  else $error("aly_white: group item changed while held");

  a_sample_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_white_valid && !idft_white_ready |=> idft_white_valid && $stable(
      idft_white_item
  ))
  else $error("aly_white: sample item changed while held");

  // a symbol opens with its first group
  a_group_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_take && !mmse_white_item.hdr.symbol_first |-> acc_active)
  else $error("aly_white: group accepted outside a symbol without symbol_first");

  // The proof of mutant M32 assumes this.
  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) solve_done |-> solve_seen_q)
  else $error("aly_white: solver finished without a start since reset");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy |-> !white_qr_chan_valid && !white_qr_re_valid && !white_lin_valid)
  else $error("aly_white: output valid while not busy");

  // samples belong to the solved symbol at the head
  a_sample_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      sample_take |-> head_ready && head_ctx == idft_white_item.hdr.ctx
      && head_symbol == idft_white_item.hdr.symbol)
  else $error("aly_white: sample does not belong to the head slot");

  a_release_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      release_valid |-> release_index == oldest_index)
  else $error("aly_white: slot released out of order");

  // a job that ends normally leaves nothing to drop
  a_marker_no_partial :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_take && mmse_white_item.hdr.status != STATUS_ABORTED |-> !acc_active)
  else $error("aly_white: partial group sum at the marker of a job that was not aborted");

  a_drop_aborted :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_drop |-> head_drop_status == STATUS_ABORTED)
  else $error("aly_white: solved symbol dropped at the marker of a job that was not aborted");

  a_join_markers :
  assert property (@(posedge clk) disable iff (!rst_n)
      marker_join |-> idft_white_valid && idft_white_item.hdr.marker)
  else $error("aly_white: marker marker_join without a sample-side marker");

  // the factored matrix is positive definite after loading
  a_pivot_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      pivot_valid |-> pivot_value >= PIVOT_MIN && pivot_value <= PIVOT_MAX)
  else $error("aly_white: Cholesky pivot below the loading value or out of range");

  // a whitened sample holds the multipliers for two cycles
  a_split_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      split |-> !(idft_white_valid && idft_white_ready))
  else $error("aly_white: sample accepted while a whitened sample holds the multipliers");

  // FIFO room
  a_chan_marker_room :
  assert property (@(posedge clk) disable iff (!rst_n) marker_take |-> chan_in_ready)
  else $error("aly_white: channel marker taken without room in the channel FIFO");

  // A channel column waits in the solver until the FIFO has room.
  a_chan_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      chan_push && !chan_in_ready |=> chan_push && $stable(
      chan_in_item
  ))
  else $error("aly_white: channel column changed or dropped while the channel FIFO was full");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> re_in_ready && lin_in_ready)
  else $error("aly_white: sample FIFO overflow");

  // The layer count of each stage's job is read from the context table, and
  // the apply stages are timed from the sample input, so that the checks do
  // not reuse the lane gates of the RTL.
  for (genvar l = 0; l < LAYERS_MAX; l++) begin : g_layer
    a_absent_group_diag :
    assert property (@(posedge clk) disable iff (!rst_n)
        acc_diag_load[l] |-> group_take && l < int'(group_layers))
    else $error("aly_white: group diagonal sum of absent layer %0d loaded", l);

    a_absent_slot_lane :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_lane_load[l] |-> l < int'(solve_layers))
    else $error("aly_white: slot bias and gain of absent layer %0d loaded", l);

    a_absent_slot_diag :
    assert property (@(posedge clk) disable iff (!rst_n)
        slot_diag_load[l] |-> l < int'(solve_layers))
    else $error("aly_white: slot factor diagonal of absent layer %0d loaded", l);

    a_absent_d_diag :
    assert property (@(posedge clk) disable iff (!rst_n)
        d_diag_load[l] |-> solve_busy && l < int'(solve_layers))
    else $error("aly_white: solver D diagonal of absent layer %0d loaded", l);

    a_absent_s_diag :
    assert property (@(posedge clk) disable iff (!rst_n)
        s_diag_load[l] |-> solve_busy && l < int'(solve_layers))
    else $error("aly_white: solver S diagonal of absent layer %0d loaded", l);

    a_absent_v_diag :
    assert property (@(posedge clk) disable iff (!rst_n)
        v_diag_load[l] |-> solve_busy && l < int'(solve_layers))
    else $error("aly_white: solver V diagonal of absent layer %0d loaded", l);

    a_absent_gain :
    assert property (@(posedge clk) disable iff (!rst_n)
        gain_load[l] |-> solve_busy && l < int'(solve_layers))
    else $error("aly_white: solver bias and gain of absent layer %0d loaded", l);

    a_absent_column :
    assert property (@(posedge clk) disable iff (!rst_n)
        column_load[0][l] || column_load[1][l] |-> solve_busy && l < int'(solve_layers))
    else $error("aly_white: channel column row of absent layer %0d loaded", l);

    a_absent_z :
    assert property (@(posedge clk) disable iff (!rst_n)
        z_load[l] |-> sample_take && l < int'(sample_layers))
    else $error("aly_white: apply stage 0 sample of absent layer %0d loaded", l);

    a_absent_product :
    assert property (@(posedge clk) disable iff (!rst_n) product_load[l] |-> $past(
        sample_take, 1
    ) && l < int'($past(
        sample_layers, 1
    )))
    else $error("aly_white: apply stage 1 product of absent layer %0d loaded", l);

    a_absent_scaled :
    assert property (@(posedge clk) disable iff (!rst_n) scaled_load[l] |-> $past(
        sample_take, 2
    ) && l < int'($past(
        sample_layers, 2
    )))
    else $error("aly_white: apply stage 2 scaled sample of absent layer %0d loaded", l);

    a_absent_high :
    assert property (@(posedge clk) disable iff (!rst_n) high_load[l] |-> $past(
        sample_take, 3
    ) && l < int'($past(
        sample_layers, 3
    )))
    else $error("aly_white: apply high products of absent layer %0d loaded", l);

    a_absent_low :
    assert property (@(posedge clk) disable iff (!rst_n) low_load[l] |-> $past(
        sample_take, 4
    ) && l < int'($past(
        sample_layers, 4
    )))
    else $error("aly_white: apply low products of absent layer %0d loaded", l);

    a_absent_sum :
    assert property (@(posedge clk) disable iff (!rst_n) sum_load[l] |-> $past(
        sample_take, 5
    ) && l < int'($past(
        sample_layers, 5
    )))
    else $error("aly_white: apply row sum of absent layer %0d loaded", l);

    a_absent_white :
    assert property (@(posedge clk) disable iff (!rst_n) white_load[l] |-> $past(
        sample_take, 6
    ) && l < int'($past(
        sample_layers, 6
    )))
    else $error("aly_white: apply whitened sample of absent layer %0d loaded", l);

    a_absent_eq_s3 :
    assert property (@(posedge clk) disable iff (!rst_n) eq_s3_load[l] |-> $past(
        sample_take, 3
    ) && l < int'($past(
        sample_layers, 3
    )))
    else $error("aly_white: apply stage 3 estimate of absent layer %0d loaded", l);

    a_absent_eq_s4 :
    assert property (@(posedge clk) disable iff (!rst_n) eq_s4_load[l] |-> $past(
        sample_take, 4
    ) && l < int'($past(
        sample_layers, 4
    )))
    else $error("aly_white: apply stage 4 estimate of absent layer %0d loaded", l);

    a_absent_eq_s5 :
    assert property (@(posedge clk) disable iff (!rst_n) eq_s5_load[l] |-> $past(
        sample_take, 5
    ) && l < int'($past(
        sample_layers, 5
    )))
    else $error("aly_white: apply stage 5 estimate of absent layer %0d loaded", l);

    a_absent_eq_s6 :
    assert property (@(posedge clk) disable iff (!rst_n) eq_s6_load[l] |-> $past(
        sample_take, 6
    ) && l < int'($past(
        sample_layers, 6
    )))
    else $error("aly_white: apply stage 6 estimate of absent layer %0d loaded", l);
  end

  // off-diagonal entry (row, col) belongs to layer col
  for (genvar row = 0; row < LAYERS_MAX; row++) begin : g_row
    for (genvar col = row + 1; col < LAYERS_MAX; col++) begin : g_col
      localparam int unsigned E = off_index(row, col);

      a_absent_group_off :
      assert property (@(posedge clk) disable iff (!rst_n)
          acc_off_load[E] |-> group_take && col < int'(group_layers))
      else $error("aly_white: group sum of entry (%0d, %0d) of an absent layer loaded", row, col);

      a_absent_slot_off :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_off_load[E] |-> col < int'(solve_layers))
      else $error("aly_white: slot factor entry (%0d, %0d) of an absent layer loaded", row, col);

      a_absent_d_off :
      assert property (@(posedge clk) disable iff (!rst_n)
          d_off_load[0][E] || d_off_load[1][E] |-> solve_busy && col < int'(solve_layers))
      else $error("aly_white: solver D entry (%0d, %0d) of an absent layer loaded", row, col);

      a_absent_s_off :
      assert property (@(posedge clk) disable iff (!rst_n)
          s_off_load[0][E] || s_off_load[1][E] |-> solve_busy && col < int'(solve_layers))
      else $error("aly_white: solver S entry (%0d, %0d) of an absent layer loaded", row, col);

      a_absent_v_off :
      assert property (@(posedge clk) disable iff (!rst_n)
          v_off_load[0][E] || v_off_load[1][E] |-> solve_busy && col < int'(solve_layers))
      else $error("aly_white: solver V entry (%0d, %0d) of an absent layer loaded", row, col);
    end
  end

endmodule
