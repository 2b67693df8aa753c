// Running load count and engine count rule

module aly_pm_load
  import aly_pkg::*;
#(
    localparam int unsigned PM_THRESH_W = 16,
    localparam int unsigned THRESH_SHIFT = 8,
    localparam int unsigned LOAD_W = PM_THRESH_W + THRESH_SHIFT,
    localparam int unsigned PRODUCT_W = PRB_W + SYMBOL_W,
    localparam int unsigned WORK_W = 19
) (
    input logic clk,
    input logic rst_n,

    input logic [PM_THRESH_W-1:0] cfg_pm_thresh_low,
    input logic [PM_THRESH_W-1:0] cfg_pm_thresh_high,

    input job_t [ NUM_CTX-1:0] cfg_all_job,
    input logic [ NUM_CTX-1:0] cfg_all_ctx_busy,
    input logic [CREDIT_W-1:0] cfg_rd_credit,
    input logic                qr_disp_valid,
    input logic                qr_disp_ready,
    input ctx_t                qr_disp_ctx,
    input logic                qr_disp_marker,

    output logic pm_cfg_load_high
);

  localparam int unsigned CREDIT_SHIFT = 2;

  // Count valid unpaced K-best jobs. Paced work counts through the credit
  // instead.
  function automatic logic counted(logic invalid, logic det_linear, logic paced,
                                   layer_count_t layers);
    return !invalid && !det_linear && !paced && (layers > layer_count_t'(1));
  endfunction

  // K/2 engine cycles per vector
  function automatic logic [WORK_W-1:0] vector_work(kbest_e kbest);
    return WORK_W'(1) << (32'(kbest) + 1);
  endfunction

  logic [NUM_CTX-1:0] busy_seen_q;
  logic [NUM_CTX-1:0] ctx_rise;
  logic [NUM_CTX-1:0] ctx_fall;
  logic rise_found;
  ctx_t rise_ctx;
  logic fall_found;
  ctx_t fall_ctx;

  // context start and release
  assign ctx_rise = cfg_all_ctx_busy & ~busy_seen_q;
  assign ctx_fall = ~cfg_all_ctx_busy & busy_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_seen_q <= '0;
    end else if (busy_seen_q != cfg_all_ctx_busy) begin
      busy_seen_q <= cfg_all_ctx_busy;
    end
  end

  // Jobs start at least 8 cycles apart and records are written one at a
  // time, so at most one context rises and one falls per cycle.
  always_comb begin
    rise_found = 1'b0;
    rise_ctx   = '0;
    fall_found = 1'b0;
    fall_ctx   = '0;
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (ctx_rise[ctx]) begin
        rise_found = 1'b1;
        rise_ctx   = ctx_t'(ctx);
      end
      if (ctx_fall[ctx]) begin
        fall_found = 1'b1;
        fall_ctx   = ctx_t'(ctx);
      end
    end
  end

  // size the started job
  logic start_valid_s1;
  ctx_t start_ctx_s1;
  logic start_valid_s2;
  ctx_t start_ctx_s2;
  logic [PRODUCT_W-1:0] start_product_s2;
  kbest_e start_kbest_s2;
  logic start_valid_s3;
  ctx_t start_ctx_s3;
  logic [WORK_W-1:0] start_work_s3;
  job_t start_job;
  logic [WORK_W-1:0] start_triple;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid_s1 <= 1'b0;
      start_valid_s2 <= 1'b0;
      start_valid_s3 <= 1'b0;
    end else begin
      if (start_valid_s1 != rise_found) begin
        start_valid_s1 <= rise_found;
      end
      if (start_valid_s2 != start_valid_s1) begin
        start_valid_s2 <= start_valid_s1;
      end
      if (start_valid_s3 != start_valid_s2) begin
        start_valid_s3 <= start_valid_s2;
      end
    end
  end

  assign start_job = cfg_all_job[start_ctx_s1];
  assign start_triple = (WORK_W'(start_product_s2) << 1) + WORK_W'(start_product_s2);

  always_ff @(posedge clk) begin
    if (rise_found) begin
      start_ctx_s1 <= rise_ctx;
    end
    if (start_valid_s1) begin
      start_ctx_s2 <= start_ctx_s1;
      start_product_s2 <= counted(
          start_job.invalid, start_job.det_linear, start_job.paced, start_job.layers
      ) ? start_job.num_prb * start_job.num_symbols : '0;
      start_kbest_s2 <= start_job.kbest;
    end
    if (start_valid_s2) begin
      start_ctx_s3  <= start_ctx_s2;
      start_work_s3 <= start_triple << (32'(start_kbest_s2) + 3);
    end
  end

  // vectors passed to the dispatcher
  logic disp_take;
  job_t disp_job;
  logic disp_valid_s1;
  ctx_t disp_ctx_s1;
  logic [WORK_W-1:0] disp_work_s1;

  assign disp_job = cfg_all_job[qr_disp_ctx];
  assign disp_take = qr_disp_valid && qr_disp_ready && !qr_disp_marker && counted(
      disp_job.invalid, disp_job.det_linear, disp_job.paced, disp_job.layers
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disp_valid_s1 <= 1'b0;
    end else if (disp_valid_s1 != disp_take) begin
      disp_valid_s1 <= disp_take;
    end
  end

  always_ff @(posedge clk) begin
    if (disp_take) begin
      disp_ctx_s1  <= qr_disp_ctx;
      disp_work_s1 <= vector_work(disp_job.kbest);
    end
  end

  // released contexts
  logic fall_valid_s1;
  ctx_t fall_ctx_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fall_valid_s1 <= 1'b0;
    end else if (fall_valid_s1 != fall_found) begin
      fall_valid_s1 <= fall_found;
    end
  end

  always_ff @(posedge clk) begin
    if (fall_found) begin
      fall_ctx_s1 <= fall_ctx;
    end
  end

  // per-context remaining work
  logic [NUM_CTX-1:0][WORK_W-1:0] ctx_work_q;
  logic [WORK_W-1:0] fall_work;
  logic [WORK_W:0] removed_work;

  assign fall_work = fall_valid_s1 ? ctx_work_q[fall_ctx_s1] : '0;
  assign removed_work = (disp_valid_s1 ? {1'b0, disp_work_s1} : '0) + {1'b0, fall_work};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_work_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (start_valid_s3 && start_ctx_s3 == ctx_t'(ctx)) begin
          ctx_work_q[ctx] <= start_work_s3;
        end else if (fall_valid_s1 && fall_ctx_s1 == ctx_t'(ctx)) begin
          ctx_work_q[ctx] <= '0;
        end else if (disp_valid_s1 && disp_ctx_s1 == ctx_t'(ctx)) begin
          ctx_work_q[ctx] <= ctx_work_q[ctx] - disp_work_s1;
        end
      end
    end
  end

  // Keep work added and work removed in two wrapping totals, so each stage
  // has one add. Their difference is exact because the load fits in LOAD_W.
  logic [LOAD_W-1:0] added_q;
  logic [LOAD_W-1:0] removed_q;
  logic [  WORK_W:0] removed_pending_q;
  logic [LOAD_W-1:0] queued_q;
  logic [LOAD_W-1:0] load_q;
  logic [LOAD_W-1:0] queued_next;
  logic [LOAD_W-1:0] load_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      added_q <= '0;
      removed_pending_q <= '0;
      removed_q <= '0;
    end else begin
      if (start_valid_s3) begin
        added_q <= added_q + LOAD_W'(start_work_s3);
      end
      if (removed_pending_q != removed_work) begin
        removed_pending_q <= removed_work;
      end
      if (removed_pending_q != '0) begin
        removed_q <= removed_q + LOAD_W'(removed_pending_q);
      end
    end
  end

  // add every credited RE at the K = 8 cost
  assign queued_next = added_q - removed_q;
  assign load_next   = queued_q + (LOAD_W'(cfg_rd_credit) << CREDIT_SHIFT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
      load_q   <= '0;
    end else begin
      if (queued_q != queued_next) begin
        queued_q <= queued_next;
      end
      if (load_q != load_next) begin
        load_q <= load_next;
      end
    end
  end

  // engine count rule with hysteresis
  logic load_high_q;
  logic load_high_next;
  logic above_high;
  logic below_low;

  assign above_high = load_q > {cfg_pm_thresh_high, THRESH_SHIFT'(0)};
  assign below_low = load_q < {cfg_pm_thresh_low, THRESH_SHIFT'(0)};
  assign load_high_next = above_high || (load_high_q && !below_low);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_high_q <= 1'b0;
    end else if (load_high_q != load_high_next) begin
      load_high_q <= load_high_next;
    end
  end

  assign pm_cfg_load_high = load_high_q;

endmodule
