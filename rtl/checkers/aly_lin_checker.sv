// aly_lin checker

module aly_lin_checker
  import aly_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned MC_W = BIAS_W + 16,
    parameter int unsigned GC_W = GAIN_W + 16
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  gate_open,
    input logic                                  busy,
    input logic                                  mmse_lin_valid,
    input logic                                  mmse_lin_ready,
    input eq_item_t                              mmse_lin_item,
    input logic                                  lin_disp_valid,
    input logic                                  lin_disp_marker,
    input pam_t     [LAYERS_MAX-1:0]             lin_disp_seed_re,
    input pam_t     [LAYERS_MAX-1:0]             lin_disp_seed_im,
    input llr_t     [LAYERS_MAX-1:0][QM_MAX-1:0] lin_disp_llr,
    input logic                                  push,
    input logic                                  out_ready,
    input logic                                  accept,
    input logic                                  accept_split,
    input job_t     [   NUM_CTX-1:0]             cfg_all_job,
    input logic                                  stage0_valid,
    input ctx_t                                  stage0_ctx,
    input eq_cplx_t [LAYERS_MAX-1:0]             x_s0_q,
    input bias_t    [LAYERS_MAX-1:0]             bias_s0_q,
    input gain_t    [LAYERS_MAX-1:0]             gain_s0_q,
    input eq_cplx_t [LAYERS_MAX-1:0]             x_s1_q,
    input logic     [LAYERS_MAX-1:0][  MC_W-1:0] mc_s1_q,
    input logic     [LAYERS_MAX-1:0][  GC_W-1:0] gc_s1_q
);

  function automatic logic item_in_range(pam_t [LAYERS_MAX-1:0] seed_re,
                                         pam_t [LAYERS_MAX-1:0] seed_im,
                                         llr_t [LAYERS_MAX-1:0][QM_MAX-1:0] llr);
    for (int l = 0; l < LAYERS_MAX; l++) begin
      if (seed_re[l] < -pam_t'(15) || seed_im[l] < -pam_t'(15)) begin
        return 1'b0;
      end
      if ((seed_re[l] != '0 && !seed_re[l][0]) || (seed_im[l] != '0 && !seed_im[l][0])) begin
        return 1'b0;
      end
      if (l >= NUM_LAYERS && (seed_re[l] != '0 || seed_im[l] != '0 || llr[l] != '0)) begin
        return 1'b0;
      end
      for (int b = 0; b < QM_MAX; b++) begin
        if (llr[l][b] == llr_t'(-128)) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  a_in_gate :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && mmse_lin_ready |-> $past(
      gate_open
  ))
  else $error("aly_lin: input ready while the gate is closed");

  a_reset_closed :
  assert property (@(posedge clk) !rst_n |-> !mmse_lin_ready)
  else $error("aly_lin: input ready during reset");

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mmse_lin_valid && !mmse_lin_ready |=> mmse_lin_valid && $stable(
      mmse_lin_item
  ))
  else $error("aly_lin: input item changed while held");

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> !lin_disp_valid)
  else $error("aly_lin: output valid while not busy");

  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> out_ready)
  else $error("aly_lin: output FIFO overflow");

  a_out_range :
  assert property (@(posedge clk) disable iff (!rst_n) lin_disp_valid |-> item_in_range(
      lin_disp_seed_re, lin_disp_seed_im, lin_disp_llr
  ))
  else $error("aly_lin: seed or LLR out of range");

  a_marker_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      lin_disp_valid && lin_disp_marker |-> (lin_disp_llr == '0)
      && (lin_disp_seed_re == '0) && (lin_disp_seed_im == '0))
  else $error("aly_lin: marker with a payload");

  a_lanes_free :
  assert property (@(posedge clk) disable iff (!rst_n) accept && accept_split |=> !accept)
  else $error("aly_lin: item accepted while the LLR lanes finish a multi-layer item");

  // operand registers of absent layers never load
  layer_count_t in_layers;
  layer_count_t stage0_layers;

  assign in_layers = cfg_all_job[mmse_lin_item.hdr.ctx].layers;
  assign stage0_layers = cfg_all_job[stage0_ctx].layers;

  for (genvar l = 0; l < NUM_LAYERS; l++) begin : g_layer
    a_absent_s0 :
    assert property (@(posedge clk) disable iff (!rst_n)
        mmse_lin_valid && mmse_lin_ready && l >= int'(in_layers) |=> $stable(
        x_s0_q[l]
    ) && $stable(
        bias_s0_q[l]
    ) && $stable(
        gain_s0_q[l]
    ))
    else $error("aly_lin: stage 0 operands of absent layer %0d loaded", l);

    a_absent_s1 :
    assert property (@(posedge clk) disable iff (!rst_n)
        stage0_valid && l >= int'(stage0_layers) |=> $stable(
        x_s1_q[l]
    ) && $stable(
        mc_s1_q[l]
    ) && $stable(
        gc_s1_q[l]
    ))
    else $error("aly_lin: stage 1 operands of absent layer %0d loaded", l);
  end

endmodule
