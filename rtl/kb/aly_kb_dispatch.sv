// K-best dispatcher

module aly_kb_dispatch
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter int unsigned NUM_ENGINES = ENGINES_MAX,
    parameter int unsigned LIN_DEPTH = 8,
    parameter int unsigned ORDER_DEPTH = 256,
    parameter int unsigned BYPASS_DEPTH = 4,
    parameter int unsigned ENGINE_DEPTH = 1
) (
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  job_t       [    NUM_CTX-1:0]             cfg_all_job,
    input  logic                                     qr_disp_valid,
    output logic                                     qr_disp_ready,
    input  rot_item_t                                qr_disp_item,
    input  logic                                     lin_disp_valid,
    output logic                                     lin_disp_ready,
    input  lin_item_t                                lin_disp_item,
    input  logic       [NUM_ENGINES-1:0]             pm_array_engine_enable,
    output logic       [NUM_ENGINES-1:0]             disp_kb_valid,
    input  logic       [NUM_ENGINES-1:0]             disp_kb_ready,
    output kb_vector_t [NUM_ENGINES-1:0]             disp_kb_vector,
    output logic                                     disp_coll_order_valid,
    input  logic                                     disp_coll_order_ready,
    output kb_order_t                                disp_coll_order,
    output logic                                     disp_coll_bypass_valid,
    input  logic                                     disp_coll_bypass_ready,
    output llr_t       [ LAYERS_MAX-1:0][QM_MAX-1:0] disp_coll_bypass_llr
);

  typedef llr_t [LAYERS_MAX-1:0][QM_MAX-1:0] llr_block_t;

  // hold off inputs until the first edge out of reset
  logic live_q;
  logic lin_fifo_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  assign lin_disp_ready = live_q && lin_fifo_ready;

  // buffer the lin branch
  logic lin_valid;
  logic lin_ready;
  lin_item_t lin_item;

  aly_fifo #(
      .WIDTH($bits(lin_item_t)),
      .DEPTH(LIN_DEPTH)
  ) u_lin_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lin_disp_valid && live_q),
      .in_ready (lin_fifo_ready),
      .in_data  (lin_disp_item),
      .out_valid(lin_valid),
      .out_ready(lin_ready),
      .out_data (lin_item),
      .count    ()
  );

  // Take the rotated item through a skid buffer, so the ready to aly_qr is a
  // flop and not decoded from the item.
  logic skid_pair_valid;
  logic skid_pair_ready;
  rot_item_t skid_pair_item;

  aly_skid #(
      .WIDTH($bits(rot_item_t))
  ) u_qr_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_open  (1'b1),
      .in_valid (qr_disp_valid),
      .in_ready (qr_disp_ready),
      .in_data  (qr_disp_item),
      .out_valid(skid_pair_valid),
      .out_ready(skid_pair_ready),
      .out_data (skid_pair_item)
  );

  // decode the joined pair
  job_t job;
  kb_order_t order;
  kb_vector_t vector;

  always_comb begin
    job = cfg_all_job[skid_pair_item.hdr.ctx];
    order = '0;
    order.hdr = skid_pair_item.hdr;
    order.subcarrier = skid_pair_item.subcarrier;
    order.layers = job.layers;
    order.perm = skid_pair_item.perm;
    for (int unsigned position = 0; position < LAYERS_MAX; position++) begin
      order.mod_sorted[position] = layer_mod(job, skid_pair_item.perm[position]);
    end
    if (skid_pair_item.hdr.marker) begin
      order.route = ROUTE_MARKER;
    end else if (job.det_linear || job.layers == layer_count_t'(1)) begin
      order.route = ROUTE_BYPASS;
    end else begin
      order.route = ROUTE_ENGINE;
    end

    vector = '0;
    vector.ctx = skid_pair_item.hdr.ctx;
    vector.kbest = job.kbest;
    vector.layers = job.layers;
    vector.mod_sorted = order.mod_sorted;
    vector.y_rot = skid_pair_item.y_rot;
    vector.r_diag = skid_pair_item.r_diag;
    vector.r_diag_inv = skid_pair_item.r_diag_inv;
    vector.r_off = skid_pair_item.r_off;
    vector.seed_valid = job.seed_en;
    for (int unsigned level = 0; level < LEVELS_MAX; level++) begin
      layer_t position;
      layer_t layer;
      position = layer_t'(32'(job.layers) - 1 - level / 2);
      layer = skid_pair_item.perm[position];
      if (job.seed_en && level < 2 * 32'(job.layers)) begin
        vector.seed[level] = (level % 2 == 0) ? lin_item.seed_re[layer] : lin_item.seed_im[layer];
      end
    end
  end

  // engine choice and destinations
  logic [ENGINES_MAX-1:0] queue_free;
  logic turn_q;
  logic [ENGINES_MAX-1:0] enable;
  logic chosen;
  logic dest_ready;
  logic order_ready;
  logic bypass_ready;
  logic take_pair;
  kb_order_t order_record;

  assign enable = ENGINES_MAX'(pm_array_engine_enable);


  // Bind the engine when the item is taken, so an offer is never withdrawn.
  assign chosen = (NUM_ENGINES > 1) && (enable[turn_q] ? turn_q : !turn_q);

  always_comb begin
    case (order.route)
      ROUTE_ENGINE: dest_ready = |enable && queue_free[chosen];
      ROUTE_BYPASS: dest_ready = bypass_ready;
      default: dest_ready = 1'b1;
    endcase
  end

  assign take_pair = skid_pair_valid && lin_valid && order_ready && dest_ready;
  assign skid_pair_ready = lin_valid && order_ready && dest_ready;
  assign lin_ready = skid_pair_valid && order_ready && dest_ready;

  always_comb begin
    order_record = order;
    order_record.engine = chosen;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= 1'b0;
    end else if (take_pair && order.route == ROUTE_ENGINE && NUM_ENGINES > 1) begin
      turn_q <= !chosen;
    end
  end

  // queue vectors per engine
  if (NUM_ENGINES < ENGINES_MAX) begin : g_absent
    assign queue_free[ENGINES_MAX-1:NUM_ENGINES] = '0;
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_queue
    logic queue_ready;

    aly_fifo #(
        .WIDTH($bits(kb_vector_t)),
        .DEPTH(ENGINE_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (take_pair && order.route == ROUTE_ENGINE && chosen == engine[0]),
        .in_ready (queue_ready),
        .in_data  (vector),
        .out_valid(disp_kb_valid[engine]),
        .out_ready(disp_kb_ready[engine]),
        .out_data (disp_kb_vector[engine]),
        .count    ()
    );

    assign queue_free[engine] = queue_ready;
  end

  aly_kb_order_fifo #(
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take_pair),
      .in_ready (order_ready),
      .in_data  (order_record),
      .out_valid(disp_coll_order_valid),
      .out_ready(disp_coll_order_ready),
      .out_data (disp_coll_order)
  );

  aly_fifo #(
      .WIDTH($bits(llr_block_t)),
      .DEPTH(BYPASS_DEPTH)
  ) u_bypass (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (take_pair && order.route == ROUTE_BYPASS),
      .in_ready (bypass_ready),
      .in_data  (lin_item.llr),
      .out_valid(disp_coll_bypass_valid),
      .out_ready(disp_coll_bypass_ready),
      .out_data (disp_coll_bypass_llr),
      .count    ()
  );

endmodule
