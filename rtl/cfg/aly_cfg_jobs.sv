// Job start, contexts and abort

module aly_cfg_jobs
  import aly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  regs_jobs_enable,
    input logic [RING_PTR_W-1:0] regs_jobs_tail,
    input logic [COMP_PTR_W-1:0] regs_jobs_comp_rd,
    input logic                  regs_jobs_abort_request,

    output logic    [RING_PTR_W-1:0] jobs_regs_head,
    output logic    [     SEQ_W-1:0] jobs_regs_job_seq,
    output logic    [COMP_PTR_W-1:0] jobs_regs_comp_wr,
    output logic                     jobs_regs_aborting,
    output logic                     jobs_regs_abort_done,
    output logic                     jobs_regs_done,
    output logic                     jobs_regs_error,
    output status_e                  jobs_regs_error_status,
    output field_e                   jobs_regs_error_field,
    output logic    [RING_IDX_W-1:0] jobs_regs_error_slot,

    output logic                  jobs_ring_fetch_start,
    output logic [RING_IDX_W-1:0] jobs_ring_fetch_slot,
    output ctx_t                  jobs_ring_fetch_ctx,
    output logic                  jobs_ring_cancel,
    input  logic                  ring_jobs_fetch_ready,
    input  logic                  check_jobs_valid,
    input  ctx_t                  check_jobs_ctx,
    input  job_t                  check_jobs_job,

    output job_t  [NUM_CTX-1:0] cfg_all_job,
    output logic  [NUM_CTX-1:0] cfg_all_ctx_busy,
    output logic                cfg_rd_start_valid,
    input  logic                cfg_rd_start_ready,
    output ctx_t                cfg_rd_start_ctx,
    output logic                cfg_rd_abort,
    input  logic                rd_cfg_abort_done,
    input  logic                wr_cfg_done_valid,
    input  done_t               wr_cfg_done
);

  // two copies can be between the start decision and the commit
  localparam int unsigned PENDING_W = 2;
  localparam int unsigned COUNT_W = COMP_PTR_W + 1;
  localparam int unsigned FIFO_COUNT_W = $clog2(NUM_CTX + 1);

  logic [RING_PTR_W-1:0] head_q;
  logic [SEQ_W-1:0] job_seq_q;
  logic [COMP_PTR_W-1:0] comp_wr_q;
  logic [PENDING_W-1:0] pending_q;
  logic [NUM_CTX-1:0] claim_q;
  logic [NUM_CTX-1:0] ctx_busy_q;
  job_t [NUM_CTX-1:0] ctx_job_q;
  logic aborting_q;
  logic rd_abort_q;
  logic flushed_q;

  logic abort_take;
  logic abort_finish;
  logic [RING_PTR_W-1:0] queued;
  logic [COMP_PTR_W-1:0] records_taken;
  logic [COUNT_W-1:0] outstanding;
  logic [NUM_CTX-1:0] taken;
  logic free_found;
  ctx_t free_ctx;
  logic start_go;
  logic commit;
  job_t commit_job;
  logic start_in_ready;
  logic [FIFO_COUNT_W-1:0] start_count;

  // abort sequencing
  assign abort_take = regs_jobs_abort_request && !aborting_q;
  assign abort_finish = aborting_q && flushed_q && (ctx_busy_q == '0);

  // start conditions, counting copies not yet committed
  assign queued = regs_jobs_tail - head_q;
  assign records_taken = job_seq_q[COMP_PTR_W-1:0] - regs_jobs_comp_rd;
  assign outstanding = COUNT_W'(records_taken) + COUNT_W'(pending_q);
  assign taken = ctx_busy_q | claim_q;

  // lowest free context
  always_comb begin
    free_found = 1'b0;
    free_ctx   = '0;
    for (int ctx = NUM_CTX - 1; ctx >= 0; ctx--) begin
      if (!taken[ctx]) begin
        free_found = 1'b1;
        free_ctx   = ctx_t'(ctx);
      end
    end
  end

  assign start_go = regs_jobs_enable && !aborting_q && !regs_jobs_abort_request &&
      ring_jobs_fetch_ready && (queued > RING_PTR_W'(pending_q)) &&
      (outstanding < COUNT_W'(COMP_ENTRIES)) && free_found;

  assign jobs_ring_fetch_start = start_go;
  assign jobs_ring_fetch_slot = head_q[RING_IDX_W-1:0] + RING_IDX_W'(pending_q);
  assign jobs_ring_fetch_ctx = free_ctx;
  assign jobs_ring_cancel = abort_take;

  // An abort taken in the commit cycle drops the job with the rest of the
  // queue, because its entry is still between head and tail.
  assign commit = check_jobs_valid && !abort_take;

  always_comb begin
    commit_job = check_jobs_job;
    commit_job.seq = job_seq_q;
  end

  // copy bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      claim_q   <= '0;
    end else if (abort_take) begin
      pending_q <= '0;
      claim_q   <= '0;
    end else begin
      if (start_go != commit) begin
        pending_q <= start_go ? pending_q + 1'b1 : pending_q - 1'b1;
      end
      if (start_go) begin
        claim_q[free_ctx] <= 1'b1;
      end
      if (commit) begin
        claim_q[check_jobs_ctx] <= 1'b0;
      end
    end
  end

  // ring head, sequence number and completion index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= '0;
      job_seq_q <= '0;
      comp_wr_q <= '0;
    end else begin
      if (abort_take) begin
        head_q <= regs_jobs_tail;
      end else if (commit) begin
        head_q <= head_q + 1'b1;
      end
      if (commit) begin
        job_seq_q <= job_seq_q + 1'b1;
      end
      if (wr_cfg_done_valid) begin
        comp_wr_q <= comp_wr_q + 1'b1;
      end
    end
  end

  // context ownership
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_busy_q <= '0;
    end else begin
      if (wr_cfg_done_valid) begin
        ctx_busy_q[wr_cfg_done.ctx] <= 1'b0;
      end
      if (commit) begin
        ctx_busy_q[check_jobs_ctx] <= 1'b1;
      end
    end
  end

  // context table, written once per job
  always_ff @(posedge clk) begin
    for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
      if (commit && (check_jobs_ctx == ctx_t'(ctx))) begin
        ctx_job_q[ctx] <= commit_job;
      end
    end
  end

  // start queue to aly_rd, one entry per context
  aly_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(NUM_CTX)
  ) u_start_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (commit),
      .in_ready (start_in_ready),
      .in_data  (check_jobs_ctx),
      .out_valid(cfg_rd_start_valid),
      .out_ready(cfg_rd_start_ready),
      .out_data (cfg_rd_start_ctx),
      .count    (start_count)
  );

  // abort state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aborting_q <= 1'b0;
      rd_abort_q <= 1'b0;
      flushed_q  <= 1'b0;
    end else begin
      if (abort_take) begin
        aborting_q <= 1'b1;
      end else if (abort_finish) begin
        aborting_q <= 1'b0;
      end

      if (abort_take) begin
        rd_abort_q <= 1'b1;
      end else if (rd_cfg_abort_done) begin
        rd_abort_q <= 1'b0;
      end

      if (rd_abort_q && rd_cfg_abort_done) begin
        flushed_q <= 1'b1;
      end else if (abort_finish) begin
        flushed_q <= 1'b0;
      end
    end
  end

  // completion events
  assign jobs_regs_done = wr_cfg_done_valid;
  assign jobs_regs_error = wr_cfg_done_valid && (wr_cfg_done.status != STATUS_OK);
  assign jobs_regs_error_status = wr_cfg_done.status;
  assign jobs_regs_error_field = ctx_job_q[wr_cfg_done.ctx].field;
  assign jobs_regs_error_slot = ctx_job_q[wr_cfg_done.ctx].slot;

  assign jobs_regs_head = head_q;
  assign jobs_regs_job_seq = job_seq_q;
  assign jobs_regs_comp_wr = comp_wr_q;
  assign jobs_regs_aborting = aborting_q;
  assign jobs_regs_abort_done = abort_finish;
  assign cfg_all_job = ctx_job_q;
  assign cfg_all_ctx_busy = ctx_busy_q;
  assign cfg_rd_abort = rd_abort_q;

endmodule
