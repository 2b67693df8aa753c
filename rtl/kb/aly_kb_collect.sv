// K-best collector

module aly_kb_collect
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = ENGINES_MAX
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic                                     disp_coll_order_valid,
    output logic                                     disp_coll_order_ready,
    input  kb_order_t                                disp_coll_order,
    input  logic                                     disp_coll_bypass_valid,
    output logic                                     disp_coll_bypass_ready,
    input  llr_t       [ LAYERS_MAX-1:0][QM_MAX-1:0] disp_coll_bypass_llr,
    input  logic       [NUM_ENGINES-1:0]             kb_coll_valid,
    output logic       [NUM_ENGINES-1:0]             kb_coll_ready,
    input  kb_list_t   [NUM_ENGINES-1:0]             kb_coll_list,
    output logic                                     array_llr_valid,
    input  logic                                     array_llr_ready,
    output list_item_t                               array_llr_item
);

  logic [ENGINES_MAX-1:0] engine_valid;
  kb_list_t [ENGINES_MAX-1:0] engine_list;
  kb_list_t list;
  logic skid_coll_valid;
  logic skid_coll_ready;
  kb_order_t skid_coll_order;
  logic out_room;
  logic source_valid;
  logic take;
  list_item_t item;

  // Take the order head through a skid buffer, so the order ready is a flop.
  aly_skid #(
      .WIDTH($bits(kb_order_t))
  ) u_order_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_open  (1'b1),
      .in_valid (disp_coll_order_valid),
      .in_ready (disp_coll_order_ready),
      .in_data  (disp_coll_order),
      .out_valid(skid_coll_valid),
      .out_ready(skid_coll_ready),
      .out_data (skid_coll_order)
  );

  assign engine_valid = ENGINES_MAX'(kb_coll_valid);

  always_comb begin
    engine_list = '0;
    for (int unsigned engine = 0; engine < NUM_ENGINES; engine++) begin
      engine_list[engine] = kb_coll_list[engine];
    end
  end

  assign list = engine_list[skid_coll_order.engine];

  // wait only for the source the head names
  always_comb begin
    case (skid_coll_order.route)
      ROUTE_ENGINE: source_valid = engine_valid[skid_coll_order.engine];
      ROUTE_BYPASS: source_valid = disp_coll_bypass_valid;
      default: source_valid = 1'b1;
    endcase
  end

  // The source readies come from the order head and the output room alone,
  // so no valid passes back to a ready.
  assign take = skid_coll_valid && source_valid && out_room;
  assign skid_coll_ready = take;
  assign disp_coll_bypass_ready = skid_coll_valid && out_room &&
      skid_coll_order.route == ROUTE_BYPASS;

  always_comb begin
    kb_coll_ready = '0;
    if (skid_coll_valid && out_room && skid_coll_order.route == ROUTE_ENGINE) begin
      kb_coll_ready[skid_coll_order.engine] = 1'b1;
    end
  end

  // assemble the item
  always_comb begin
    item = '0;
    item.hdr = skid_coll_order.hdr;
    item.subcarrier = skid_coll_order.subcarrier;
    item.layers = skid_coll_order.layers;
    item.perm = skid_coll_order.perm;
    item.mod_sorted = skid_coll_order.mod_sorted;
    if (skid_coll_order.route == ROUTE_ENGINE) begin
      item.entry = list.entry;
    end
    if (skid_coll_order.route == ROUTE_BYPASS) begin
      item.bypass = 1'b1;
      item.llr = disp_coll_bypass_llr;
    end
  end

  // Register the output in a skid buffer, so the ready of aly_llr stops here.
  aly_skid #(
      .WIDTH($bits(list_item_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_open  (1'b1),
      .in_valid (take),
      .in_ready (out_room),
      .in_data  (item),
      .out_valid(array_llr_valid),
      .out_ready(array_llr_ready),
      .out_data (array_llr_item)
  );

endmodule
