// Record after responses proof harness

module aly_wr_record_formal
  import aly_pkg::*;
  import aly_wr_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input job_t        [   NUM_CTX-1:0] cfg_all_job,
    input addr_t                        cfg_wr_comp_base,
    input logic        [RING_IDX_W-1:0] cfg_wr_comp_slot,
    input logic        [           1:0] burst_valid,
    input burst_t      [           1:0] burst_free,
    input logic                         job_valid,
    input job_end_t                     job_free,
    input logic                         record_ready,
    input logic                         m_axi_awready,
    input logic        [  AXI_ID_W-1:0] m_axi_bid,
    input logic        [           1:0] m_axi_bresp,
    input logic                         m_axi_bvalid
);

  localparam int unsigned DEPTH = WRITES_MAX;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = $clog2(DEPTH + 1);

  typedef struct packed {
    logic record;
    ctx_t ctx;
    status_e status;
  } tag_t;

  typedef struct packed {
    job_end_t job;
    logic [WRITE_COUNT_W-1:0] target;
  } waiting_t;

  burst_t [1:0] burst;
  job_end_t job;
  logic [1:0] burst_ready;
  logic job_ready;
  logic order_valid;
  write_kind_e order_kind;
  logic [BURST_LEN_W-1:0] order_last_beat;
  logic record_valid;
  record_t record;
  logic [AXI_ID_W-1:0] m_axi_awid;
  addr_t m_axi_awaddr;
  logic [AXI_LEN_W-1:0] m_axi_awlen;
  logic [2:0] m_axi_awsize;
  logic [1:0] m_axi_awburst;
  logic m_axi_awlock;
  logic [3:0] m_axi_awcache;
  logic [2:0] m_axi_awprot;
  logic [3:0] m_axi_awqos;
  logic m_axi_awvalid;
  logic m_axi_bready;
  logic done_valid;
  done_t done;
  logic busy;

  aly_wr_issue u_issue (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cfg_all_job                (cfg_all_job),
      .cfg_wr_comp_base           (cfg_wr_comp_base),
      .cfg_wr_comp_slot           (cfg_wr_comp_slot),
      .pack_issue_burst_valid     (burst_valid),
      .pack_issue_burst_ready     (burst_ready),
      .pack_issue_burst           (burst),
      .pack_issue_job_valid       (job_valid),
      .pack_issue_job_ready       (job_ready),
      .pack_issue_job             (job),
      .issue_wdata_order_valid    (order_valid),
      .issue_wdata_order_kind     (order_kind),
      .issue_wdata_order_last_beat(order_last_beat),
      .issue_wdata_record_valid   (record_valid),
      .issue_wdata_record_ready   (record_ready),
      .issue_wdata_record         (record),
      .m_axi_awid                 (m_axi_awid),
      .m_axi_awaddr               (m_axi_awaddr),
      .m_axi_awlen                (m_axi_awlen),
      .m_axi_awsize               (m_axi_awsize),
      .m_axi_awburst              (m_axi_awburst),
      .m_axi_awlock               (m_axi_awlock),
      .m_axi_awcache              (m_axi_awcache),
      .m_axi_awprot               (m_axi_awprot),
      .m_axi_awqos                (m_axi_awqos),
      .m_axi_awvalid              (m_axi_awvalid),
      .m_axi_awready              (m_axi_awready),
      .m_axi_bid                  (m_axi_bid),
      .m_axi_bresp                (m_axi_bresp),
      .m_axi_bvalid               (m_axi_bvalid),
      .m_axi_bready               (m_axi_bready),
      .wr_cfg_done_valid          (done_valid),
      .wr_cfg_done                (done),
      .busy                       (busy)
  );

  // Two contexts carry the jobs. Wiring the upper context bits to zero, rather
  // than assuming them, lets Yosys drop the slots of the other six.
  always_comb begin
    burst = burst_free;
    job = job_free;
    for (int c = 0; c < 2; c++) begin
      burst[c].ctx = ctx_t'(burst_free[c].ctx[0]);
    end
    job.ctx = ctx_t'(job_free.ctx[0]);
  end

  // start from one reset and keep the job table fixed
  logic first_q = 1'b1;
  job_t [NUM_CTX-1:0] job_table_q;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    job_table_q <= cfg_all_job;
  end

  // follow the writes in issue order, as the response channel returns them
  logic b_take;
  ctx_t write_ctx;
  tag_t [DEPTH-1:0] write_q;
  logic [PTR_W-1:0] write_head_q;
  logic [PTR_W-1:0] write_tail_q;
  logic [LEVEL_W-1:0] write_count_q;
  logic [NUM_CTX-1:0] recorded_q;

  assign b_take = m_axi_bvalid && m_axi_bready;
  assign write_ctx = (order_kind == WRITE_RECORD) ? record.ctx : burst[order_kind == WRITE_CW1].ctx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_head_q <= '0;
      write_tail_q <= '0;
      write_count_q <= '0;
      recorded_q <= '0;
    end else begin
      if (order_valid) begin
        write_tail_q <= write_tail_q + 1'b1;
      end
      if (b_take) begin
        write_head_q <= write_head_q + 1'b1;
      end
      write_count_q <= write_count_q + LEVEL_W'(order_valid) - LEVEL_W'(b_take);
      if (record_valid) begin
        recorded_q[record.ctx] <= 1'b1;
      end
      if (done_valid) begin
        recorded_q[done.ctx] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (order_valid) begin
      write_q[write_tail_q].record <= order_kind == WRITE_RECORD;
      write_q[write_tail_q].ctx <= write_ctx;
      write_q[write_tail_q].status <= record.status;
    end
  end

  // The burst FIFOs and the job-end FIFO behave as aly_wr fills them: a job
  // end heads a burst FIFO only together with its own job-end entry, and no
  // burst or job end of a job comes between its job end and its done pulse.
  logic [NUM_CTX-1:0] synced;

  assign synced = u_issue.slot_full_q | recorded_q;

  always_comb begin
    assume (first_q != rst_n);
    if (!first_q) begin
      assume (cfg_all_job == job_table_q);
    end
    for (int c = 0; c < 2; c++) begin
      if (burst_valid[c]) begin
        assume (!synced[burst[c].ctx]);
      end
      if (burst_valid[c] && burst[c].job_end) begin
        assume (job_valid && job.ctx == burst[c].ctx);
      end
    end
    if (job_valid) begin
      assume (!synced[job.ctx]);
    end
    if (m_axi_bvalid) begin
      assume (write_count_q != '0);
    end
  end

  // The writes followed here are those of the tag FIFO, and each waiting
  // record's response target lies after every LLR write of its job.
  logic model_ok;
  logic record_clear;

  always_comb begin
    tag_t tag;
    waiting_t waiting;
    logic [PTR_W-1:0] position;
    logic [WRITE_COUNT_W-1:0] number;
    logic [WRITE_COUNT_W-1:0] issued;
    logic [WRITE_COUNT_W-1:0] answered;
    logic [NUM_CTX-1:0] record_seen;
    tag = '0;
    waiting = '0;
    position = '0;
    number = '0;
    issued = u_issue.aw_count_q;
    answered = u_issue.b_count_q;
    model_ok = write_head_q == u_issue.u_tag_fifo.read_ptr_q &&
        write_tail_q == u_issue.u_tag_fifo.write_ptr_q &&
        write_count_q == u_issue.u_tag_fifo.count_q && write_count_q <= LEVEL_W'(DEPTH) &&
        write_head_q + PTR_W'(write_count_q) == write_tail_q &&
        issued - answered == WRITE_COUNT_W'(write_count_q);
    record_clear = 1'b1;
    record_seen = '0;
    for (int s = 0; s < DEPTH; s++) begin
      tag = write_q[s];
      position = PTR_W'(s) - write_head_q;
      number = issued - WRITE_COUNT_W'(write_count_q) + WRITE_COUNT_W'(position);
      waiting = u_issue.slot_q[tag.ctx];
      if (LEVEL_W'(position) < write_count_q) begin
        model_ok &= tag_t'(u_issue.u_tag_fifo.slot_data_q[s]) == tag;
        if (tag.record) begin
          model_ok &= recorded_q[tag.ctx] && !(done_valid && done.ctx == tag.ctx);
          model_ok &= !record_seen[tag.ctx];
          record_seen[tag.ctx] = 1'b1;
        end else begin
          model_ok &= !recorded_q[tag.ctx];
          if (u_issue.slot_full_q[tag.ctx]) begin
            model_ok &= !u_issue.slot_acked_q[tag.ctx] &&
                waiting.target - number - 1'b1 < WRITE_COUNT_W'(DEPTH);
          end
          if (tag.ctx == record.ctx) begin
            record_clear = 1'b0;
          end
        end
      end
    end
    for (int x = 0; x < NUM_CTX; x++) begin
      waiting = u_issue.slot_q[x];
      if (u_issue.slot_full_q[x]) begin
        model_ok &= waiting.job.ctx == ctx_t'(x) && !recorded_q[x];
        if (!u_issue.slot_acked_q[x]) begin
          model_ok &= waiting.target - answered <= WRITE_COUNT_W'(DEPTH) ||
              answered - waiting.target == 1;
        end
      end
      if (recorded_q[x]) begin
        model_ok &= record_seen[x] || (done_valid && done.ctx == ctx_t'(x));
      end
    end
    if (done_valid) begin
      model_ok &= recorded_q[done.ctx];
    end
    if (u_issue.head_valid_q) begin
      model_ok &= u_issue.slot_full_q[u_issue.head_ctx_q];
    end
  end

  // Check in the same step, so that the lemma holds in every step that
  // induction assumes.
  always_comb begin
    if (rst_n) begin
      a_model : assert (model_ok);

      // a record leaves only after the responses of all its job's LLR writes
      a_record_after_b : assert (!record_valid || record_clear);

      // and no LLR write of the job follows it
      a_record_last :
      assert (!(order_valid && order_kind != WRITE_RECORD) || !recorded_q[write_ctx]);
    end
  end

  c_record :
  cover property (@(posedge clk) rst_n && record_valid && u_issue.aw_count_q > 8'd2);

endmodule
