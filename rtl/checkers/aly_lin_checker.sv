// aly_lin checker

module aly_lin_checker
  import aly_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX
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
    input logic                                  accept_split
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
  assert property (@(posedge clk) disable iff (!rst_n) mmse_lin_ready |-> gate_open)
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

endmodule
