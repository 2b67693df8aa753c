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
  logic source_valid;
  logic take;

  assign engine_valid = ENGINES_MAX'(kb_coll_valid);

  always_comb begin
    engine_list = '0;
    for (int unsigned engine = 0; engine < NUM_ENGINES; engine++) begin
      engine_list[engine] = kb_coll_list[engine];
    end
  end

  assign list = engine_list[disp_coll_order.engine];

  // wait only for the source the head names
  always_comb begin
    case (disp_coll_order.route)
      ROUTE_ENGINE: source_valid = engine_valid[disp_coll_order.engine];
      ROUTE_BYPASS: source_valid = disp_coll_bypass_valid;
      default: source_valid = 1'b1;
    endcase
  end

  assign take = disp_coll_order_valid && source_valid && (!array_llr_valid || array_llr_ready);
  assign disp_coll_order_ready = take;
  assign disp_coll_bypass_ready = take && disp_coll_order.route == ROUTE_BYPASS;

  always_comb begin
    kb_coll_ready = '0;
    if (take && disp_coll_order.route == ROUTE_ENGINE) begin
      kb_coll_ready[disp_coll_order.engine] = 1'b1;
    end
  end

  // register the item
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      array_llr_valid <= 1'b0;
    end else if (take) begin
      array_llr_valid <= 1'b1;
    end else if (array_llr_ready) begin
      array_llr_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      array_llr_item <= '0;
      array_llr_item.hdr <= disp_coll_order.hdr;
      array_llr_item.subcarrier <= disp_coll_order.subcarrier;
      array_llr_item.layers <= disp_coll_order.layers;
      array_llr_item.perm <= disp_coll_order.perm;
      array_llr_item.mod_sorted <= disp_coll_order.mod_sorted;
      if (disp_coll_order.route == ROUTE_ENGINE) begin
        array_llr_item.entry <= list.entry;
      end
      if (disp_coll_order.route == ROUTE_BYPASS) begin
        array_llr_item.bypass <= 1'b1;
        array_llr_item.llr <= disp_coll_bypass_llr;
      end
    end
  end

endmodule
