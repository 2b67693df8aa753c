// K-best engine array

module aly_kb_array
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter int unsigned NUM_LAYERS  = LAYERS_MAX,
    parameter int unsigned NUM_ENGINES = ENGINES_MAX,
    parameter int unsigned KBEST_MAX   = K_MAX
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  job_t       [    NUM_CTX-1:0] cfg_all_job,
    input  logic                         qr_disp_valid,
    output logic                         qr_disp_ready,
    input  rot_item_t                    qr_disp_item,
    input  logic                         lin_disp_valid,
    output logic                         lin_disp_ready,
    input  lin_item_t                    lin_disp_item,
    output logic                         array_llr_valid,
    input  logic                         array_llr_ready,
    output list_item_t                   array_llr_item,
    input  logic       [NUM_ENGINES-1:0] pm_array_engine_enable,
    input  logic       [NUM_ENGINES-1:0] engine_clk,
    input  logic       [NUM_ENGINES-1:0] engine_gate_open,
    output logic       [NUM_ENGINES-1:0] engine_busy
);

  logic [NUM_ENGINES-1:0] disp_kb_valid;
  logic [NUM_ENGINES-1:0] disp_kb_ready;
  kb_vector_t [NUM_ENGINES-1:0] disp_kb_vector;
  logic [NUM_ENGINES-1:0] kb_coll_valid;
  logic [NUM_ENGINES-1:0] kb_coll_ready;
  kb_list_t [NUM_ENGINES-1:0] kb_coll_list;
  logic [NUM_ENGINES-1:0] kb_busy;
  logic disp_coll_order_valid;
  logic disp_coll_order_ready;
  kb_order_t disp_coll_order;
  logic disp_coll_bypass_valid;
  logic disp_coll_bypass_ready;
  llr_t [LAYERS_MAX-1:0][QM_MAX-1:0] disp_coll_bypass_llr;

  aly_kb_dispatch #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_dispatch (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .cfg_all_job           (cfg_all_job),
      .qr_disp_valid         (qr_disp_valid),
      .qr_disp_ready         (qr_disp_ready),
      .qr_disp_item          (qr_disp_item),
      .lin_disp_valid        (lin_disp_valid),
      .lin_disp_ready        (lin_disp_ready),
      .lin_disp_item         (lin_disp_item),
      .pm_array_engine_enable(pm_array_engine_enable),
      .disp_kb_valid         (disp_kb_valid),
      .disp_kb_ready         (disp_kb_ready),
      .disp_kb_vector        (disp_kb_vector),
      .disp_coll_order_valid (disp_coll_order_valid),
      .disp_coll_order_ready (disp_coll_order_ready),
      .disp_coll_order       (disp_coll_order),
      .disp_coll_bypass_valid(disp_coll_bypass_valid),
      .disp_coll_bypass_ready(disp_coll_bypass_ready),
      .disp_coll_bypass_llr  (disp_coll_bypass_llr)
  );

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    aly_kb #(
        .NUM_LAYERS(NUM_LAYERS),
        .KBEST_MAX (KBEST_MAX),
        .ENGINE    (engine)
    ) u_kb (
        .clk           (engine_clk[engine]),
        .rst_n         (rst_n),
        .gate_open     (engine_gate_open[engine]),
        .busy          (kb_busy[engine]),
        .disp_kb_valid (disp_kb_valid[engine]),
        .disp_kb_ready (disp_kb_ready[engine]),
        .disp_kb_vector(disp_kb_vector[engine]),
        .kb_coll_valid (kb_coll_valid[engine]),
        .kb_coll_ready (kb_coll_ready[engine]),
        .kb_coll_list  (kb_coll_list[engine])
    );

    // An offered vector keeps the gate open, so it also serves as the wake.
    assign engine_busy[engine] = kb_busy[engine] || disp_kb_valid[engine];
  end

  aly_kb_collect #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_collect (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .disp_coll_order_valid (disp_coll_order_valid),
      .disp_coll_order_ready (disp_coll_order_ready),
      .disp_coll_order       (disp_coll_order),
      .disp_coll_bypass_valid(disp_coll_bypass_valid),
      .disp_coll_bypass_ready(disp_coll_bypass_ready),
      .disp_coll_bypass_llr  (disp_coll_bypass_llr),
      .kb_coll_valid         (kb_coll_valid),
      .kb_coll_ready         (kb_coll_ready),
      .kb_coll_list          (kb_coll_list),
      .array_llr_valid       (array_llr_valid),
      .array_llr_ready       (array_llr_ready),
      .array_llr_item        (array_llr_item)
  );

endmodule
