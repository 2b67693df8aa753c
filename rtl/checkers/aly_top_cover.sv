// Top-level cover points

module aly_top_cover
  import aly_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_n_sync,

    // register port
    input logic                   s_axil_arvalid,
    input logic                   s_axil_bvalid,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_rvalid,
    input logic [            1:0] s_axil_rresp,
    input logic                   irq_done,
    input logic                   irq_error,
    input logic                   port_write_valid,
    input logic [AXIL_ADDR_W-1:0] port_write_offset,
    input logic                   port_read_write_same,
    input logic                   port_write_held,
    input logic [            1:0] port_ring_enable,
    input logic                   port_ring_write,
    input logic [            4:0] irq_set,
    input logic [            4:0] irq_clear,
    input logic [      LLR_W-2:0] llr_clip,

    // memory port
    input logic m_axi_arvalid,
    input logic m_axi_rvalid,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bvalid,

    // jobs
    input logic                     jobs_enable,
    input logic    [RING_PTR_W-1:0] jobs_queued,
    input logic    [           1:0] jobs_pending,
    input logic    [  COMP_PTR_W:0] jobs_outstanding,
    input logic                     jobs_abort_done,
    input job_t    [   NUM_CTX-1:0] cfg_all_job,
    input logic    [   NUM_CTX-1:0] cfg_all_ctx_busy,
    input logic                     cfg_rd_start_valid,
    input logic                     cfg_rd_start_ready,
    input ctx_t                     cfg_rd_start_ctx,
    input logic    [  CREDIT_W-1:0] cfg_rd_credit,
    input logic                     cfg_rd_abort,
    input logic                     wr_cfg_done_valid,
    input status_e                  wr_cfg_done_status,

    // power management
    input logic [          1:0] cfg_pm_engine_mode,
    input logic [         15:0] cfg_pm_idle,
    input logic [NUM_GATED-1:0] pm_cfg_gate_open,
    input logic                 pm_cfg_quiesce,
    input logic                 pm_cfg_load_high,
    input logic                 pm_all_dfts_enable
);

  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [LLR_W-2:0] LLR_CLIP_RESET = 7'h7F;
  localparam logic [1:0] ENGINE_MODE_RESET = 2'd2;
  localparam logic [15:0] PM_IDLE_RESET = 16'd16;
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_RING_ERROR = 3;
  localparam int unsigned IRQ_COMP_ERROR = 4;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam scale_t SCALE_FOUR = 8'h40;

  job_t start_job;
  logic start;
  logic [NUM_CTX-1:0] ctx_live;
  logic [NUM_CTX-1:0] ctx_dfts;
  logic [NUM_CTX-1:0] ctx_paced;
  logic memory_busy;
  logic config_written;
  logic register_busy;
  logic live;
  logic ring_full;
  logic comp_full;
  logic jobs_waiting;

  // The testbench clocks random state before the first reset, so the reset
  // flag starts at zero and every cover point waits for it. The flags below
  // it sample the cycle before a reset.
  logic reset_seen_q = 1'b0;
  logic memory_busy_q;
  logic register_busy_q;
  logic config_written_q;
  logic quiesce_q;
  logic dfts_on_q;
  logic [1:0] engine_mode_q;
  logic rd_gate_open_q;
  logic start_seen_q;
  kbest_e start_kbest_q;
  mod_e start_mod_q;

  // count nothing before the first reset
  assign live = reset_seen_q && rst_n_sync;

  // job started by the reader, INVALID jobs left out
  assign start_job = cfg_all_job[cfg_rd_start_ctx];
  assign start = cfg_rd_start_valid && cfg_rd_start_ready && !start_job.invalid;

  // ring and completion space
  assign ring_full = jobs_queued == RING_PTR_W'(RING_ENTRIES);
  assign comp_full = jobs_outstanding >= (COMP_PTR_W + 1)'(COMP_ENTRIES);
  assign jobs_waiting = jobs_queued > RING_PTR_W'(jobs_pending);

  // busy contexts by kind, INVALID jobs left out
  always_comb begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      ctx_live[ctx]  = cfg_all_ctx_busy[ctx] && !cfg_all_job[ctx].invalid;
      ctx_dfts[ctx]  = ctx_live[ctx] && cfg_all_job[ctx].mode_dfts;
      ctx_paced[ctx] = ctx_live[ctx] && cfg_all_job[ctx].paced;
    end
  end

  assign config_written = llr_clip != LLR_CLIP_RESET || cfg_pm_engine_mode != ENGINE_MODE_RESET ||
      cfg_pm_idle != PM_IDLE_RESET;
  assign memory_busy = m_axi_arvalid || m_axi_rvalid || m_axi_awvalid || m_axi_wvalid ||
      m_axi_bvalid;
  assign register_busy = s_axil_arvalid || s_axil_bvalid || s_axil_rvalid || port_write_held;

  // sample the cycle before
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
    memory_busy_q <= reset_seen_q && rst_n && memory_busy;
    register_busy_q <= reset_seen_q && rst_n && register_busy;
    config_written_q <= reset_seen_q && rst_n && config_written;
    quiesce_q <= reset_seen_q && rst_n && pm_cfg_quiesce;
    dfts_on_q <= reset_seen_q && rst_n && pm_all_dfts_enable;
    engine_mode_q <= cfg_pm_engine_mode;
    rd_gate_open_q <= !rst_n_sync || pm_cfg_gate_open[UNIT_RD];
  end

  // last job started
  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      start_seen_q  <= 1'b0;
      start_kbest_q <= KBEST_4;
      start_mod_q   <= MOD_QPSK;
    end else if (start) begin
      start_seen_q  <= 1'b1;
      start_kbest_q <= start_job.kbest;
      start_mod_q   <= start_job.mod0;
    end
  end

  // register port
  c_reg_id_write :
  cover property (@(posedge clk) disable iff (!live)
      port_write_valid && port_write_offset == REG_ID);

  c_reg_reset_after_write :
  cover property (@(posedge clk) !rst_n && config_written_q);

  c_reg_credit_saturated :
  cover property (@(posedge clk) disable iff (!live) cfg_rd_credit == '1);

  c_reg_read_slverr :
  cover property (@(posedge clk) disable iff (!live) s_axil_rvalid && s_axil_rresp == RESP_SLVERR);

  c_reg_write_slverr :
  cover property (@(posedge clk) disable iff (!live) s_axil_bvalid && s_axil_bresp == RESP_SLVERR);

  c_ring_window_write :
  cover property (@(posedge clk) disable iff (!live) |port_ring_enable && port_ring_write);

  c_ring_window_read :
  cover property (@(posedge clk) disable iff (!live) |port_ring_enable && !port_ring_write);

  c_ring_full :
  cover property (@(posedge clk) disable iff (!live) ring_full);

  c_ring_error :
  cover property (@(posedge clk) disable iff (!live) irq_set[IRQ_RING_ERROR]);

  c_comp_error :
  cover property (@(posedge clk) disable iff (!live) irq_set[IRQ_COMP_ERROR]);

  c_irq_done :
  cover property (@(posedge clk) disable iff (!live) irq_done);

  c_irq_error :
  cover property (@(posedge clk) disable iff (!live) irq_error);

  c_reg_reset_mid_access :
  cover property (@(posedge clk) !rst_n && register_busy_q);

  c_reg_read_before_write :
  cover property (@(posedge clk) disable iff (!live) port_read_write_same);

  // jobs
  c_job_invalid :
  cover property (@(posedge clk) disable iff (!live)
      wr_cfg_done_valid && wr_cfg_done_status == STATUS_INVALID);

  c_job_comp_full :
  cover property (@(posedge clk) disable iff (!live) jobs_enable && comp_full && jobs_waiting);

  c_job_done_w1c_race :
  cover property (@(posedge clk) disable iff (!live) irq_set[IRQ_DONE] && irq_clear[IRQ_DONE]);

  c_job_kbest_seed :
  cover property (@(posedge clk) disable iff (!live)
      start && !start_job.det_linear && start_job.seed_en);

  c_job_linear :
  cover property (@(posedge clk) disable iff (!live) start && start_job.det_linear);

  c_job_two_codewords :
  cover property (@(posedge clk) disable iff (!live)
      start && start_job.two_cw && start_job.mod0 != start_job.mod1);

  c_job_back_to_back :
  cover property (@(posedge clk) disable iff (!live) $countones(ctx_live) >= 4);

  c_job_dfts :
  cover property (@(posedge clk) disable iff (!live) start && start_job.mode_dfts);

  c_job_read_error :
  cover property (@(posedge clk) disable iff (!live)
      wr_cfg_done_valid && wr_cfg_done_status == STATUS_READ_ERROR);

  c_job_write_error :
  cover property (@(posedge clk) disable iff (!live)
      wr_cfg_done_valid && wr_cfg_done_status == STATUS_WRITE_ERROR);

  c_job_aborted :
  cover property (@(posedge clk) disable iff (!live)
      wr_cfg_done_valid && wr_cfg_done_status == STATUS_ABORTED);

  c_job_abort_done :
  cover property (@(posedge clk) disable iff (!live) jobs_abort_done);

  c_job_abort_dfts :
  cover property (@(posedge clk) disable iff (!live) cfg_rd_abort && |ctx_dfts);

  c_job_reset_traffic :
  cover property (@(posedge clk) !rst_n && memory_busy_q);

  c_job_paced_wait :
  cover property (@(posedge clk) disable iff (!live) |ctx_paced && cfg_rd_credit == '0);

  c_job_gate_reopen :
  cover property (@(posedge clk) disable iff (!live) !rd_gate_open_q && pm_cfg_gate_open[UNIT_RD]);

  c_job_linear_fine :
  cover property (@(posedge clk) disable iff (!live)
      start && start_job.det_linear && start_job.llr_scale >= SCALE_FOUR);

  c_job_one_layer :
  cover property (@(posedge clk) disable iff (!live)
      start && start_job.layers == layer_count_t'(1));

  c_job_mod_k_change :
  cover property (@(posedge clk) disable iff (!live)
      start && start_seen_q && start_job.kbest != start_kbest_q && start_job.mod0 != start_mod_q);

  c_job_mode_change_busy :
  cover property (@(posedge clk) disable iff (!live)
      cfg_pm_engine_mode != engine_mode_q && |ctx_live);

  c_job_abort_quiesce :
  cover property (@(posedge clk) disable iff (!live) cfg_rd_abort && pm_cfg_quiesce);

  c_job_reset_quiesce :
  cover property (@(posedge clk) !rst_n && quiesce_q);

  // power management
  c_pm_all_gates_closed :
  cover property (@(posedge clk) disable iff (!live) pm_cfg_gate_open == '0);

  c_pm_load_high :
  cover property (@(posedge clk) disable iff (!live) pm_cfg_load_high);

  c_pm_quiesce_busy :
  cover property (@(posedge clk) disable iff (!live) pm_cfg_quiesce && |ctx_live);

  // DFT-spread traffic
  c_dfts_beside_cp_ofdm :
  cover property (@(posedge clk) disable iff (!live) |ctx_dfts && |(ctx_live & ~ctx_dfts));

  c_dfts_reset_quiesce :
  cover property (@(posedge clk) !rst_n && dfts_on_q);

endmodule
