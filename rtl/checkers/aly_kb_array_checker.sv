// K-best array checker

module aly_kb_array_checker
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = ENGINES_MAX
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         qr_disp_valid,
    input logic                         qr_disp_ready,
    input rot_item_t                    qr_disp_item,
    input logic                         lin_disp_valid,
    input logic                         lin_disp_ready,
    input lin_item_t                    lin_disp_item,
    input lin_item_t                    lin_head,
    input logic                         array_llr_valid,
    input logic                         array_llr_ready,
    input list_item_t                   array_llr_item,
    input logic       [NUM_ENGINES-1:0] engine_gate_open,
    input logic       [NUM_ENGINES-1:0] disp_kb_valid,
    input logic       [NUM_ENGINES-1:0] disp_kb_ready,
    input kb_vector_t [NUM_ENGINES-1:0] disp_kb_vector,
    input logic                         take,
    input kb_order_t                    order,
    input kb_list_t                     list,
    input logic                         order_head_room
);

  a_qr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      qr_disp_valid && !qr_disp_ready |=> qr_disp_valid && $stable(
      qr_disp_item
  ))
  else $error("aly_kb_array: rot item changed while held");

  a_lin_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      lin_disp_valid && !lin_disp_ready |=> lin_disp_valid && $stable(
      lin_disp_item
  ))
  else $error("aly_kb_array: lin item changed while held");

  // both branches carry one item per RE and the marker
  a_join_pairs :
  assert property (@(posedge clk) disable iff (!rst_n)
      qr_disp_valid && qr_disp_ready |-> lin_head.hdr == qr_disp_item.hdr
      && lin_head.subcarrier == qr_disp_item.subcarrier)
  else $error("aly_kb_array: rot and lin items out of step");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      array_llr_valid && !array_llr_ready |=> array_llr_valid && $stable(
      array_llr_item
  ))
  else $error("aly_kb_array: list item changed while stalled");

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    a_ready_needs_gate :
    assert property (@(posedge clk) disable iff (!rst_n)
        disp_kb_ready[engine] |-> engine_gate_open[engine])
    else $error("aly_kb_array: engine ready while its gate is closed");

    a_offer_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        disp_kb_valid[engine] && !disp_kb_ready[engine]
        |=> disp_kb_valid[engine] && $stable(
        disp_kb_vector[engine]
    ))
    else $error("aly_kb_array: vector offer withdrawn");
  end

  a_order_head_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_head_room)
  else $error("aly_kb_array: dispatch-order read ahead overran its head FIFO");

  a_list_matches_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && order.route == ROUTE_ENGINE |-> list.ctx == order.hdr.ctx)
  else $error("aly_kb_array: engine list does not belong to the item in dispatch order");

endmodule
