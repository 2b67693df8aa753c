// Aylsham-LSD top level

module aly_top
  import aly_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = 4,
    parameter int unsigned NUM_ANTENNAS = 8,
    parameter int unsigned NUM_ENGINES = 2,
    parameter int unsigned KBEST_MAX = 16,
    parameter int unsigned PRB_LIMIT = 273,
    parameter bit DFTS_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic test_en,

    output logic irq_done,
    output logic irq_error,

    // register port
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    // memory port, write channels
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,

    // memory port, read channels
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready
);

  logic rst_n_sync;

  // reset release
  aly_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // context table and control
  job_t [NUM_CTX-1:0] cfg_all_job;
  logic [NUM_CTX-1:0] cfg_all_ctx_busy;
  logic cfg_rd_start_valid;
  logic rd_cfg_start_ready;
  ctx_t cfg_rd_start_ctx;
  logic [CREDIT_W-1:0] cfg_rd_credit;
  logic rd_cfg_credit_take_valid;
  logic [5:0] rd_cfg_credit_take_count;
  logic cfg_rd_abort;
  logic rd_cfg_abort_done;
  logic [MANT_W-1:0] cfg_all_noise_floor_mant;
  logic [EXP_W-1:0] cfg_all_noise_floor_exp;
  logic [LLR_W-2:0] cfg_llr_clip;
  logic wr_cfg_done_valid;
  done_t wr_cfg_done;
  addr_t cfg_wr_comp_base;
  logic [RING_IDX_W-1:0] cfg_wr_comp_slot;
  logic [1:0] cfg_pm_engine_mode;
  logic cfg_pm_gate_en;
  logic [15:0] cfg_pm_idle;
  logic [15:0] cfg_pm_thresh_low;
  logic [15:0] cfg_pm_thresh_high;
  logic [NUM_GATED-1:0] pm_cfg_gate_open;
  logic [1:0] pm_cfg_engines_active;
  logic pm_cfg_quiesce;
  logic pm_cfg_load_high;
  logic pm_all_dfts_enable;

  // streams
  logic rd_chan_valid;
  logic rd_chan_ready;
  chan_item_t rd_chan_item;
  logic rd_re_valid;
  logic rd_re_ready;
  re_item_t rd_re_item;
  logic rd_qr_chan_valid;
  logic rd_qr_chan_ready;
  chan_item_t rd_qr_chan_item;
  logic rd_mmse_chan_valid;
  logic rd_mmse_chan_ready;
  chan_item_t rd_mmse_chan_item;
  logic rd_qr_re_valid;
  logic rd_qr_re_ready;
  re_item_t rd_qr_re_item;
  logic rd_mmse_re_valid;
  logic rd_mmse_re_ready;
  re_item_t rd_mmse_re_item;
  logic qr_disp_valid;
  logic qr_disp_ready;
  rot_item_t qr_disp_item;
  logic mmse_lin_valid;
  logic mmse_lin_ready;
  eq_item_t mmse_lin_item;
  logic mmse_idft_valid;
  logic mmse_idft_ready;
  eq_item_t mmse_idft_item;
  logic mmse_white_valid;
  logic mmse_white_ready;
  ginv_item_t mmse_white_item;
  logic merge_qr_chan_valid;
  logic merge_qr_chan_ready;
  chan_item_t merge_qr_chan_item;
  logic merge_qr_re_valid;
  logic merge_qr_re_ready;
  re_item_t merge_qr_re_item;
  logic merge_lin_valid;
  logic merge_lin_ready;
  eq_item_t merge_lin_item;
  logic lin_disp_valid;
  logic lin_disp_ready;
  lin_item_t lin_disp_item;
  logic array_llr_valid;
  logic array_llr_ready;
  list_item_t array_llr_item;
  logic llr_wr_valid;
  logic llr_wr_ready;
  llr_item_t llr_wr_item;

  // clock gating
  logic [NUM_GATED-1:0] unit_clk;
  logic [NUM_GATED-1:0] unit_gate_open;
  logic [NUM_GATED-1:0] unit_wake;
  logic [NUM_GATED-1:0] unit_busy;
  logic [ENGINES_MAX-1:0] pm_array_engine_enable;

  // DFT-spread jobs by context
  logic [NUM_CTX-1:0] ctx_dfts;

  // registers, ring and job contexts
  aly_cfg #(
      .NUM_LAYERS  (NUM_LAYERS),
      .NUM_ANTENNAS(NUM_ANTENNAS),
      .NUM_ENGINES (NUM_ENGINES),
      .KBEST_MAX   (KBEST_MAX),
      .PRB_LIMIT   (PRB_LIMIT),
      .DFTS_EN     (DFTS_EN)
  ) u_cfg (
      .clk                     (clk),
      .rst_n                   (rst_n_sync),
      .s_axil_awaddr           (s_axil_awaddr),
      .s_axil_awprot           (s_axil_awprot),
      .s_axil_awvalid          (s_axil_awvalid),
      .s_axil_awready          (s_axil_awready),
      .s_axil_wdata            (s_axil_wdata),
      .s_axil_wstrb            (s_axil_wstrb),
      .s_axil_wvalid           (s_axil_wvalid),
      .s_axil_wready           (s_axil_wready),
      .s_axil_bresp            (s_axil_bresp),
      .s_axil_bvalid           (s_axil_bvalid),
      .s_axil_bready           (s_axil_bready),
      .s_axil_araddr           (s_axil_araddr),
      .s_axil_arprot           (s_axil_arprot),
      .s_axil_arvalid          (s_axil_arvalid),
      .s_axil_arready          (s_axil_arready),
      .s_axil_rdata            (s_axil_rdata),
      .s_axil_rresp            (s_axil_rresp),
      .s_axil_rvalid           (s_axil_rvalid),
      .s_axil_rready           (s_axil_rready),
      .irq_done                (irq_done),
      .irq_error               (irq_error),
      .cfg_all_job             (cfg_all_job),
      .cfg_all_ctx_busy        (cfg_all_ctx_busy),
      .cfg_rd_start_valid      (cfg_rd_start_valid),
      .cfg_rd_start_ready      (rd_cfg_start_ready),
      .cfg_rd_start_ctx        (cfg_rd_start_ctx),
      .cfg_rd_credit           (cfg_rd_credit),
      .rd_cfg_credit_take_valid(rd_cfg_credit_take_valid),
      .rd_cfg_credit_take_count(rd_cfg_credit_take_count),
      .cfg_rd_abort            (cfg_rd_abort),
      .rd_cfg_abort_done       (rd_cfg_abort_done),
      .cfg_all_noise_floor_mant(cfg_all_noise_floor_mant),
      .cfg_all_noise_floor_exp (cfg_all_noise_floor_exp),
      .cfg_llr_clip            (cfg_llr_clip),
      .wr_cfg_done_valid       (wr_cfg_done_valid),
      .wr_cfg_done             (wr_cfg_done),
      .cfg_wr_comp_base        (cfg_wr_comp_base),
      .cfg_wr_comp_slot        (cfg_wr_comp_slot),
      .cfg_pm_engine_mode      (cfg_pm_engine_mode),
      .cfg_pm_gate_en          (cfg_pm_gate_en),
      .cfg_pm_idle             (cfg_pm_idle),
      .cfg_pm_thresh_low       (cfg_pm_thresh_low),
      .cfg_pm_thresh_high      (cfg_pm_thresh_high),
      .pm_cfg_gate_open        (pm_cfg_gate_open),
      .pm_cfg_engines_active   (pm_cfg_engines_active),
      .pm_cfg_quiesce          (pm_cfg_quiesce),
      .pm_all_dfts_enable      (pm_all_dfts_enable),
      .pm_cfg_load_high        (pm_cfg_load_high)
  );

  // clock gates, engine count and quiesce
  aly_pm #(
      .NUM_ENGINES(NUM_ENGINES),
      .DFTS_EN    (DFTS_EN)
  ) u_pm (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .test_en               (test_en),
      .cfg_pm_engine_mode    (cfg_pm_engine_mode),
      .cfg_pm_gate_en        (cfg_pm_gate_en),
      .cfg_pm_idle           (cfg_pm_idle),
      .cfg_pm_thresh_low     (cfg_pm_thresh_low),
      .cfg_pm_thresh_high    (cfg_pm_thresh_high),
      .cfg_all_job           (cfg_all_job),
      .cfg_all_ctx_busy      (cfg_all_ctx_busy),
      .cfg_rd_credit         (cfg_rd_credit),
      .qr_disp_valid         (qr_disp_valid),
      .qr_disp_ready         (qr_disp_ready),
      .qr_disp_ctx           (qr_disp_item.hdr.ctx),
      .qr_disp_marker        (qr_disp_item.hdr.marker),
      .unit_wake             (unit_wake),
      .unit_busy             (unit_busy),
      .unit_clk              (unit_clk),
      .unit_gate_open        (unit_gate_open),
      .pm_array_engine_enable(pm_array_engine_enable),
      .pm_all_dfts_enable    (pm_all_dfts_enable),
      .pm_cfg_gate_open      (pm_cfg_gate_open),
      .pm_cfg_engines_active (pm_cfg_engines_active),
      .pm_cfg_quiesce        (pm_cfg_quiesce),
      .pm_cfg_load_high      (pm_cfg_load_high)
  );

  // wake on input valid; abort needs aly_rd awake to flush
  assign unit_wake[UNIT_RD]   = cfg_rd_start_valid || cfg_rd_abort;
  assign unit_wake[UNIT_MMSE] = rd_mmse_chan_valid || rd_mmse_re_valid;
  assign unit_wake[UNIT_QR]   = merge_qr_chan_valid || merge_qr_re_valid;
  assign unit_wake[UNIT_LIN]  = merge_lin_valid;
  assign unit_wake[UNIT_LLR]  = array_llr_valid;
  assign unit_wake[UNIT_WR]   = llr_wr_valid;

  // jobs on the DFT-spread path
  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx_dfts
    assign ctx_dfts[ctx] = DFTS_EN && takes_dfts_path(cfg_all_job[ctx]);
  end

  // input reader
  aly_rd #(
      .NUM_LAYERS  (NUM_LAYERS),
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_rd (
      .clk                     (unit_clk[UNIT_RD]),
      .rst_n                   (rst_n_sync),
      .gate_open               (unit_gate_open[UNIT_RD]),
      .busy                    (unit_busy[UNIT_RD]),
      .cfg_all_job             (cfg_all_job),
      .cfg_rd_start_valid      (cfg_rd_start_valid),
      .cfg_rd_start_ready      (rd_cfg_start_ready),
      .cfg_rd_start_ctx        (cfg_rd_start_ctx),
      .cfg_rd_credit           (cfg_rd_credit),
      .rd_cfg_credit_take_valid(rd_cfg_credit_take_valid),
      .rd_cfg_credit_take_count(rd_cfg_credit_take_count),
      .cfg_rd_abort            (cfg_rd_abort),
      .rd_cfg_abort_done       (rd_cfg_abort_done),
      .cfg_all_noise_floor_mant(cfg_all_noise_floor_mant),
      .cfg_all_noise_floor_exp (cfg_all_noise_floor_exp),
      .m_axi_arid              (m_axi_arid),
      .m_axi_araddr            (m_axi_araddr),
      .m_axi_arlen             (m_axi_arlen),
      .m_axi_arsize            (m_axi_arsize),
      .m_axi_arburst           (m_axi_arburst),
      .m_axi_arlock            (m_axi_arlock),
      .m_axi_arcache           (m_axi_arcache),
      .m_axi_arprot            (m_axi_arprot),
      .m_axi_arqos             (m_axi_arqos),
      .m_axi_arvalid           (m_axi_arvalid),
      .m_axi_arready           (m_axi_arready),
      .m_axi_rid               (m_axi_rid),
      .m_axi_rdata             (m_axi_rdata),
      .m_axi_rresp             (m_axi_rresp),
      .m_axi_rlast             (m_axi_rlast),
      .m_axi_rvalid            (m_axi_rvalid),
      .m_axi_rready            (m_axi_rready),
      .rd_chan_valid           (rd_chan_valid),
      .rd_chan_ready           (rd_chan_ready),
      .rd_chan_item            (rd_chan_item),
      .rd_re_valid             (rd_re_valid),
      .rd_re_ready             (rd_re_ready),
      .rd_re_item              (rd_re_item)
  );

  // channel and RE streams to both branches, DFT-spread jobs to aly_mmse only
  aly_stream_fork #(
      .WIDTH($bits(chan_item_t))
  ) u_chan_fork (
      .clk        (clk),
      .rst_n      (rst_n_sync),
      .in_valid   (rd_chan_valid),
      .in_ready   (rd_chan_ready),
      .in_data    (rd_chan_item),
      .in_b_only  (ctx_dfts[rd_chan_item.hdr.ctx]),
      .out_a_valid(rd_qr_chan_valid),
      .out_a_ready(rd_qr_chan_ready),
      .out_a_data (rd_qr_chan_item),
      .out_b_valid(rd_mmse_chan_valid),
      .out_b_ready(rd_mmse_chan_ready),
      .out_b_data (rd_mmse_chan_item)
  );

  aly_stream_fork #(
      .WIDTH($bits(re_item_t))
  ) u_re_fork (
      .clk        (clk),
      .rst_n      (rst_n_sync),
      .in_valid   (rd_re_valid),
      .in_ready   (rd_re_ready),
      .in_data    (rd_re_item),
      .in_b_only  (ctx_dfts[rd_re_item.hdr.ctx]),
      .out_a_valid(rd_qr_re_valid),
      .out_a_ready(rd_qr_re_ready),
      .out_a_data (rd_qr_re_item),
      .out_b_valid(rd_mmse_re_valid),
      .out_b_ready(rd_mmse_re_ready),
      .out_b_data (rd_mmse_re_item)
  );

  // sorted QR and rotation
  aly_qr #(
      .NUM_LAYERS  (NUM_LAYERS),
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_qr (
      .clk             (unit_clk[UNIT_QR]),
      .rst_n           (rst_n_sync),
      .gate_open       (unit_gate_open[UNIT_QR]),
      .busy            (unit_busy[UNIT_QR]),
      .cfg_all_job     (cfg_all_job),
      .rd_qr_chan_valid(merge_qr_chan_valid),
      .rd_qr_chan_ready(merge_qr_chan_ready),
      .rd_qr_chan_item (merge_qr_chan_item),
      .rd_qr_re_valid  (merge_qr_re_valid),
      .rd_qr_re_ready  (merge_qr_re_ready),
      .rd_qr_re_item   (merge_qr_re_item),
      .qr_disp_valid   (qr_disp_valid),
      .qr_disp_ready   (qr_disp_ready),
      .qr_disp_item    (qr_disp_item)
  );

  // linear MMSE equalizer
  aly_mmse #(
      .NUM_LAYERS  (NUM_LAYERS),
      .NUM_ANTENNAS(NUM_ANTENNAS),
      .DFTS_EN     (DFTS_EN)
  ) u_mmse (
      .clk               (unit_clk[UNIT_MMSE]),
      .rst_n             (rst_n_sync),
      .gate_open         (unit_gate_open[UNIT_MMSE]),
      .busy              (unit_busy[UNIT_MMSE]),
      .cfg_all_job       (cfg_all_job),
      .rd_mmse_chan_valid(rd_mmse_chan_valid),
      .rd_mmse_chan_ready(rd_mmse_chan_ready),
      .rd_mmse_chan_item (rd_mmse_chan_item),
      .rd_mmse_re_valid  (rd_mmse_re_valid),
      .rd_mmse_re_ready  (rd_mmse_re_ready),
      .rd_mmse_re_item   (rd_mmse_re_item),
      .mmse_lin_valid    (mmse_lin_valid),
      .mmse_lin_ready    (mmse_lin_ready),
      .mmse_lin_item     (mmse_lin_item),
      .mmse_idft_valid   (mmse_idft_valid),
      .mmse_idft_ready   (mmse_idft_ready),
      .mmse_idft_item    (mmse_idft_item),
      .mmse_white_valid  (mmse_white_valid),
      .mmse_white_ready  (mmse_white_ready),
      .mmse_white_item   (mmse_white_item)
  );

  // DFT-spread path and the merges behind it
  if (DFTS_EN) begin : g_dfts
    logic dfts_idft_valid;
    logic dfts_idft_ready;
    logic dfts_white_valid;
    logic dfts_white_ready;
    logic idft_white_valid;
    logic idft_white_ready;
    idft_item_t idft_white_item;
    logic white_qr_chan_valid;
    logic white_qr_chan_ready;
    chan_item_t white_qr_chan_item;
    logic white_qr_re_valid;
    logic white_qr_re_ready;
    re_item_t white_qr_re_item;
    logic white_lin_valid;
    logic white_lin_ready;
    eq_item_t white_lin_item;
    logic rd_job_take;
    logic rd_job_dfts;
    logic mmse_release;
    logic [NUM_CTX-1:0] ctx_whiten;
    symbol_t [NUM_CTX-1:0] ctx_last_symbol;
    logic mix_entry_valid;
    logic mix_entry_ready;
    mix_entry_t mix_entry;
    logic chan_entry_ready;
    logic lin_entry_ready;
    logic chan_follow_idle;
    logic lin_follow_idle;

    // DFT-spread items wait in aly_mmse until aly_pm feeds the pair. The wake
    // is taken after this hold, so a quiesce in progress can finish.
    assign dfts_idft_valid = mmse_idft_valid && pm_all_dfts_enable;
    assign mmse_idft_ready = dfts_idft_ready && pm_all_dfts_enable;
    assign dfts_white_valid = mmse_white_valid && pm_all_dfts_enable;
    assign mmse_white_ready = dfts_white_ready && pm_all_dfts_enable;

    assign unit_wake[UNIT_IDFT] = dfts_idft_valid;
    assign unit_wake[UNIT_WHITE] = dfts_white_valid || idft_white_valid;

    // job starts and DFT-spread markers leaving aly_mmse, for the merge order
    assign rd_job_take = cfg_rd_start_valid && rd_cfg_start_ready;
    assign rd_job_dfts = ctx_dfts[cfg_rd_start_ctx];
    assign mmse_release = mmse_idft_valid && mmse_idft_ready && mmse_idft_item.hdr.marker;

    // DFT-spread jobs that aly_white sends channel groups for
    for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx_whiten
      assign ctx_whiten[ctx] = ctx_dfts[ctx] && !cfg_all_job[ctx].det_linear &&
          cfg_all_job[ctx].layers > layer_count_t'(1);
    end

    // last symbol of each job, for the marker that follows it
    for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx_last_symbol
      assign ctx_last_symbol[ctx] = cfg_all_job[ctx].num_symbols - 1'b1;
    end

    // inverse DFT
    aly_idft #(
        .NUM_LAYERS(NUM_LAYERS)
    ) u_idft (
        .clk             (unit_clk[UNIT_IDFT]),
        .rst_n           (rst_n_sync),
        .gate_open       (unit_gate_open[UNIT_IDFT]),
        .busy            (unit_busy[UNIT_IDFT]),
        .cfg_all_job     (cfg_all_job),
        .mmse_idft_valid (dfts_idft_valid),
        .mmse_idft_ready (dfts_idft_ready),
        .mmse_idft_item  (mmse_idft_item),
        .idft_white_valid(idft_white_valid),
        .idft_white_ready(idft_white_ready),
        .idft_white_item (idft_white_item)
    );

    // whitening
    aly_white #(
        .NUM_LAYERS(NUM_LAYERS)
    ) u_white (
        .clk                (unit_clk[UNIT_WHITE]),
        .rst_n              (rst_n_sync),
        .gate_open          (unit_gate_open[UNIT_WHITE]),
        .busy               (unit_busy[UNIT_WHITE]),
        .cfg_all_job        (cfg_all_job),
        .mmse_white_valid   (dfts_white_valid),
        .mmse_white_ready   (dfts_white_ready),
        .mmse_white_item    (mmse_white_item),
        .idft_white_valid   (idft_white_valid),
        .idft_white_ready   (idft_white_ready),
        .idft_white_item    (idft_white_item),
        .white_qr_chan_valid(white_qr_chan_valid),
        .white_qr_chan_ready(white_qr_chan_ready),
        .white_qr_chan_item (white_qr_chan_item),
        .white_qr_re_valid  (white_qr_re_valid),
        .white_qr_re_ready  (white_qr_re_ready),
        .white_qr_re_item   (white_qr_re_item),
        .white_lin_valid    (white_lin_valid),
        .white_lin_ready    (white_lin_ready),
        .white_lin_item     (white_lin_item)
    );

    // aly_qr RE input, which decides the order of all three merges
    aly_mix_lead #(
        .WIDTH($bits(re_item_t))
    ) u_qr_re_merge (
        .clk            (clk),
        .rst_n          (rst_n_sync),
        .job_valid      (rd_job_take),
        .job_ctx        (cfg_rd_start_ctx),
        .job_b          (rd_job_dfts),
        .job_last_symbol(ctx_last_symbol),
        .release_valid  (mmse_release),
        .release_ctx    (mmse_idft_item.hdr.ctx),
        .in_a_valid     (rd_qr_re_valid),
        .in_a_ready     (rd_qr_re_ready),
        .in_a_data      (rd_qr_re_item),
        .in_a_hdr       (rd_qr_re_item.hdr),
        .in_b_valid     (white_qr_re_valid),
        .in_b_ready     (white_qr_re_ready),
        .in_b_data      (white_qr_re_item),
        .in_b_hdr       (white_qr_re_item.hdr),
        .out_valid      (merge_qr_re_valid),
        .out_ready      (merge_qr_re_ready),
        .out_data       (merge_qr_re_item),
        .entry_valid    (mix_entry_valid),
        .entry_ready    (mix_entry_ready),
        .entry          (mix_entry),
        .follow_idle    (chan_follow_idle)
    );

    assign mix_entry_ready = chan_entry_ready && lin_entry_ready;

    // aly_qr channel input
    aly_mix_follow #(
        .WIDTH       ($bits(chan_item_t)),
        .EARLY_MARKER(1'b1)
    ) u_qr_chan_merge (
        .clk        (clk),
        .rst_n      (rst_n_sync),
        .entry_valid(mix_entry_valid && mix_entry_ready),
        .entry_ready(chan_entry_ready),
        .entry      (mix_entry),
        .b_silent   (~ctx_whiten),
        .idle       (chan_follow_idle),
        .in_a_valid (rd_qr_chan_valid),
        .in_a_ready (rd_qr_chan_ready),
        .in_a_data  (rd_qr_chan_item),
        .in_a_hdr   (rd_qr_chan_item.hdr),
        .in_b_valid (white_qr_chan_valid),
        .in_b_ready (white_qr_chan_ready),
        .in_b_data  (white_qr_chan_item),
        .in_b_hdr   (white_qr_chan_item.hdr),
        .out_valid  (merge_qr_chan_valid),
        .out_ready  (merge_qr_chan_ready),
        .out_data   (merge_qr_chan_item)
    );

    // aly_lin input
    aly_mix_follow #(
        .WIDTH       ($bits(eq_item_t)),
        .EARLY_MARKER(1'b0)
    ) u_lin_merge (
        .clk        (clk),
        .rst_n      (rst_n_sync),
        .entry_valid(mix_entry_valid && mix_entry_ready),
        .entry_ready(lin_entry_ready),
        .entry      (mix_entry),
        .b_silent   ('0),
        .idle       (lin_follow_idle),
        .in_a_valid (mmse_lin_valid),
        .in_a_ready (mmse_lin_ready),
        .in_a_data  (mmse_lin_item),
        .in_a_hdr   (mmse_lin_item.hdr),
        .in_b_valid (white_lin_valid),
        .in_b_ready (white_lin_ready),
        .in_b_data  (white_lin_item),
        .in_b_hdr   (white_lin_item.hdr),
        .out_valid  (merge_lin_valid),
        .out_ready  (merge_lin_ready),
        .out_data   (merge_lin_item)
    );
  end else begin : g_cp_ofdm
    assign merge_qr_chan_valid = rd_qr_chan_valid;
    assign rd_qr_chan_ready = merge_qr_chan_ready;
    assign merge_qr_chan_item = rd_qr_chan_item;
    assign merge_qr_re_valid = rd_qr_re_valid;
    assign rd_qr_re_ready = merge_qr_re_ready;
    assign merge_qr_re_item = rd_qr_re_item;
    assign merge_lin_valid = mmse_lin_valid;
    assign mmse_lin_ready = merge_lin_ready;
    assign merge_lin_item = mmse_lin_item;
    assign mmse_idft_ready = 1'b0;
    assign mmse_white_ready = 1'b0;
    assign unit_wake[UNIT_IDFT] = 1'b0;
    assign unit_wake[UNIT_WHITE] = 1'b0;
    assign unit_busy[UNIT_IDFT] = 1'b0;
    assign unit_busy[UNIT_WHITE] = 1'b0;
  end

  // seed and linear demapper
  aly_lin #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_lin (
      .clk           (unit_clk[UNIT_LIN]),
      .rst_n         (rst_n_sync),
      .gate_open     (unit_gate_open[UNIT_LIN]),
      .busy          (unit_busy[UNIT_LIN]),
      .cfg_all_job   (cfg_all_job),
      .mmse_lin_valid(merge_lin_valid),
      .mmse_lin_ready(merge_lin_ready),
      .mmse_lin_item (merge_lin_item),
      .lin_disp_valid(lin_disp_valid),
      .lin_disp_ready(lin_disp_ready),
      .lin_disp_item (lin_disp_item)
  );

  // K-best engines with dispatcher and collector
  logic [NUM_ENGINES-1:0] engine_clk;
  logic [NUM_ENGINES-1:0] engine_gate_open;
  logic [NUM_ENGINES-1:0] engine_busy;

  for (genvar engine = 0; engine < ENGINES_MAX; engine++) begin : g_engine_gate
    if (engine < NUM_ENGINES) begin : g_present
      assign engine_clk[engine] = unit_clk[UNIT_KB0+engine];
      assign engine_gate_open[engine] = unit_gate_open[UNIT_KB0+engine];
      assign unit_busy[UNIT_KB0+engine] = engine_busy[engine];
      assign unit_wake[UNIT_KB0+engine] = engine_busy[engine];
    end else begin : g_absent
      assign unit_busy[UNIT_KB0+engine] = 1'b0;
      assign unit_wake[UNIT_KB0+engine] = 1'b0;
    end
  end

  aly_kb_array #(
      .NUM_LAYERS (NUM_LAYERS),
      .NUM_ENGINES(NUM_ENGINES),
      .KBEST_MAX  (KBEST_MAX)
  ) u_kb_array (
      .clk                   (clk),
      .rst_n                 (rst_n_sync),
      .cfg_all_job           (cfg_all_job),
      .qr_disp_valid         (qr_disp_valid),
      .qr_disp_ready         (qr_disp_ready),
      .qr_disp_item          (qr_disp_item),
      .lin_disp_valid        (lin_disp_valid),
      .lin_disp_ready        (lin_disp_ready),
      .lin_disp_item         (lin_disp_item),
      .array_llr_valid       (array_llr_valid),
      .array_llr_ready       (array_llr_ready),
      .array_llr_item        (array_llr_item),
      .pm_array_engine_enable(pm_array_engine_enable[NUM_ENGINES-1:0]),
      .engine_clk            (engine_clk),
      .engine_gate_open      (engine_gate_open),
      .engine_busy           (engine_busy)
  );

  // max-log LLRs
  aly_llr #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_llr (
      .clk            (unit_clk[UNIT_LLR]),
      .rst_n          (rst_n_sync),
      .gate_open      (unit_gate_open[UNIT_LLR]),
      .busy           (unit_busy[UNIT_LLR]),
      .cfg_all_job    (cfg_all_job),
      .cfg_llr_clip   (cfg_llr_clip),
      .array_llr_valid(array_llr_valid),
      .array_llr_ready(array_llr_ready),
      .array_llr_item (array_llr_item),
      .llr_wr_valid   (llr_wr_valid),
      .llr_wr_ready   (llr_wr_ready),
      .llr_wr_item    (llr_wr_item)
  );

  // LLR and completion writer
  aly_wr #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_wr (
      .clk              (unit_clk[UNIT_WR]),
      .rst_n            (rst_n_sync),
      .gate_open        (unit_gate_open[UNIT_WR]),
      .busy             (unit_busy[UNIT_WR]),
      .cfg_all_job      (cfg_all_job),
      .cfg_wr_comp_base (cfg_wr_comp_base),
      .cfg_wr_comp_slot (cfg_wr_comp_slot),
      .llr_wr_valid     (llr_wr_valid),
      .llr_wr_ready     (llr_wr_ready),
      .llr_wr_item      (llr_wr_item),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bid        (m_axi_bid),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .wr_cfg_done_valid(wr_cfg_done_valid),
      .wr_cfg_done      (wr_cfg_done)
  );

endmodule
