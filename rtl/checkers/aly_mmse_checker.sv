// aly_mmse checker

module aly_mmse_checker
  import aly_pkg::*;
#(
    parameter int unsigned RESULT_DEPTH = 11,
    parameter int unsigned GROUP_INTERVAL = 6,
    parameter bit DFTS_EN = 1'b1,
    localparam int unsigned RESERVE_W = $clog2(RESULT_DEPTH + 1)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         gate_open,
    input logic                         busy,
    input logic                         rd_mmse_chan_valid,
    input logic                         rd_mmse_chan_ready,
    input chan_item_t                   rd_mmse_chan_item,
    input logic                         rd_mmse_re_valid,
    input logic                         rd_mmse_re_ready,
    input re_item_t                     rd_mmse_re_item,
    input logic                         mmse_lin_valid,
    input logic                         mmse_idft_valid,
    input logic                         mmse_white_valid,
    input logic                         mmse_white_ready,
    input ginv_item_t                   mmse_white_item,
    input logic                         out_valid,
    input logic                         group_start,
    input logic                         columns_push,
    input logic                         columns_ready,
    input logic                         columns_read,
    input logic                         columns_valid,
    input logic                         finish_push,
    input logic                         marker_push,
    input logic                         result_push,
    input logic                         result_ready,
    input logic                         result_valid,
    input logic                         result_head_marker,
    input ctx_t                         result_head_ctx,
    input logic         [RESERVE_W-1:0] reserved,
    input logic         [RESERVE_W-1:0] result_count,
    input logic                         re_active,
    input logic                         re_first,
    input logic                         re_drop,
    input logic                         apply_valid,
    input logic                         out_ready,
    input logic                         final_issue,
    input logic                         inverse_start,
    input layer_count_t                 inverse_layers,
    input layer_count_t                 columns_layers,
    input logic                         re_dfts,
    input logic                         result_pop,
    input logic                         mode_ready,
    input logic                         mode_valid,
    input logic                         tag_push,
    input logic                         tag_ready,
    input logic                         tag_valid,
    input logic                         ginv_done,
    input logic                         ginv_ready,
    input logic                         ginv_valid,
    input logic                         ginv_pop
);

  logic [3:0] since_start_q;

  // cycles since the last group entered the Cholesky steps
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_start_q <= 4'd15;
    end else if (group_start) begin
      since_start_q <= 4'd1;
    end else if (since_start_q != 4'd15) begin
      since_start_q <= since_start_q + 1'b1;
    end
  end

  // handshakes
  a_chan_gate :
  assert property (@(posedge clk) disable iff (!rst_n) rd_mmse_chan_ready |-> gate_open)
  else $error("aly_mmse: channel ready while the gate is closed");

  a_re_gate :
  assert property (@(posedge clk) disable iff (!rst_n) rd_mmse_re_ready |-> gate_open)
  else $error("aly_mmse: RE ready while the gate is closed");

  a_reset_closed :
  assert property (@(posedge clk) !rst_n |-> !rd_mmse_chan_ready && !rd_mmse_re_ready)
  else $error("aly_mmse: input ready during reset");

  a_chan_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_mmse_chan_valid && !rd_mmse_chan_ready |=> rd_mmse_chan_valid && $stable(
      rd_mmse_chan_item
  ))
  else $error("aly_mmse: channel item changed while held");

  a_re_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_mmse_re_valid && !rd_mmse_re_ready |=> rd_mmse_re_valid && $stable(
      rd_mmse_re_item
  ))
  else $error("aly_mmse: RE item changed while held");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
      !busy |-> !mmse_lin_valid && !mmse_idft_valid && !mmse_white_valid)
  else $error("aly_mmse: output valid while not busy");

  a_white_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mmse_white_valid && !mmse_white_ready |=> mmse_white_valid && $stable(
      mmse_white_item
  ))
  else $error("aly_mmse: ginv item changed while held");

  // eq routing
  a_route_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid == (mmse_lin_valid || mmse_idft_valid) && !(mmse_lin_valid && mmse_idft_valid))
  else $error("aly_mmse: eq item offered on both outputs or on none");

  // static group schedule
  a_group_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      group_start |-> since_start_q >= 4'(GROUP_INTERVAL))
  else $error("aly_mmse: groups closer than the step interval");

  a_push_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(finish_push && marker_push))
  else $error("aly_mmse: group and marker reached the result FIFO together");

  a_columns_head :
  assert property (@(posedge clk) disable iff (!rst_n) columns_read |-> columns_valid)
  else $error("aly_mmse: weight stage found no channel columns");

  // the weight stage reads the layer count of its group at the start
  a_columns_start :
  assert property (@(posedge clk) disable iff (!rst_n) inverse_start |-> columns_valid)
  else $error("aly_mmse: group left the steps without its channel columns");

  // the steps carry the layer count of the group at the column FIFO head
  a_step_layers :
  assert property (@(posedge clk) disable iff (!rst_n)
      inverse_start |-> inverse_layers == columns_layers)
  else
    $error("aly_mmse: steps carried %0d layers, columns have %0d", inverse_layers, columns_layers);

  // FIFO reservations
  a_columns_room :
  assert property (@(posedge clk) disable iff (!rst_n) columns_push |-> columns_ready)
  else $error("aly_mmse: channel column FIFO overflow");

  a_result_room :
  assert property (@(posedge clk) disable iff (!rst_n) result_push |-> result_ready)
  else $error("aly_mmse: result FIFO overflow");

  a_reserve_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (reserved <= RESERVE_W'(RESULT_DEPTH)) && (reserved >= result_count))
  else $error("aly_mmse: reservations disagree with the result FIFO");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) apply_valid |-> out_ready)
  else $error("aly_mmse: output FIFO overflow");

  // Record the status of each job's channel marker, so that a dropped RE
  // can be checked against it.
  logic [NUM_CTX-1:0] chan_aborted_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_aborted_q <= '0;
    end else begin
      if (rd_mmse_chan_valid && rd_mmse_chan_ready && rd_mmse_chan_item.hdr.marker) begin
        chan_aborted_q[rd_mmse_chan_item.hdr.ctx] <= rd_mmse_chan_item.hdr.status == STATUS_ABORTED;
      end
      if (rd_mmse_re_valid && rd_mmse_re_ready && rd_mmse_re_item.hdr.marker) begin
        chan_aborted_q[rd_mmse_re_item.hdr.ctx] <= 1'b0;
      end
    end
  end

  // stream pairing
  a_group_for_re :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_mmse_re_valid && rd_mmse_re_ready && !re_drop && re_active
      && !rd_mmse_re_item.hdr.marker && re_first |-> result_valid && !result_head_marker)
  else $error("aly_mmse: RE taken without a group result");

  // only the first RE of a group cut short by an abort is dropped
  a_drop_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
      re_drop |-> rd_mmse_re_valid && rd_mmse_re_ready && !rd_mmse_re_item.hdr.marker
      && chan_aborted_q[rd_mmse_re_item.hdr.ctx] && (!re_active
      || (re_first && result_valid && result_head_marker
      && result_head_ctx == rd_mmse_re_item.hdr.ctx)))
  else $error("aly_mmse: RE dropped although its group was not cut by an abort");

  a_marker_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_mmse_re_valid && rd_mmse_re_ready && re_active && rd_mmse_re_item.hdr.marker
      |-> result_head_ctx == rd_mmse_re_item.hdr.ctx)
  else $error("aly_mmse: RE marker popped another job's channel marker");

  // group inverses of DFT-spread groups
  a_mode_room :
  assert property (@(posedge clk) disable iff (!rst_n) final_issue |-> mode_ready)
  else $error("aly_mmse: group mode FIFO overflow");

  if (DFTS_EN) begin : g_dfts
    a_mode_head :
    assert property (@(posedge clk) disable iff (!rst_n) inverse_start |-> mode_valid)
    else $error("aly_mmse: group reached the inverse without its mode");
  end

  a_tag_room :
  assert property (@(posedge clk) disable iff (!rst_n) tag_push |-> tag_ready)
  else $error("aly_mmse: group header FIFO overflow");

  a_tag_head :
  assert property (@(posedge clk) disable iff (!rst_n) ginv_done |-> tag_valid)
  else $error("aly_mmse: group inverse finished without its header");

  a_ginv_with_group :
  assert property (@(posedge clk) disable iff (!rst_n) ginv_done |-> finish_push)
  else $error("aly_mmse: group inverse finished apart from its group result");

  a_ginv_room :
  assert property (@(posedge clk) disable iff (!rst_n) ginv_done |-> ginv_ready)
  else $error("aly_mmse: ginv FIFO overflow");

  a_ginv_head :
  assert property (@(posedge clk) disable iff (!rst_n) ginv_pop |-> ginv_valid)
  else $error("aly_mmse: DFT-spread group result without its inverse");

  a_ginv_pop :
  assert property (@(posedge clk) disable iff (!rst_n)
      ginv_pop == (result_pop && re_dfts && !result_head_marker))
  else $error("aly_mmse: ginv FIFO popped apart from its group result");

endmodule
