// Write address issue, responses and completion ordering

module aly_wr_issue
  import aly_pkg::*;
  import aly_wr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  job_t        [    NUM_CTX-1:0] cfg_all_job,
    input  addr_t                         cfg_wr_comp_base,
    input  logic        [ RING_IDX_W-1:0] cfg_wr_comp_slot,
    input  logic        [            1:0] pack_issue_burst_valid,
    output logic        [            1:0] pack_issue_burst_ready,
    input  burst_t      [            1:0] pack_issue_burst,
    input  logic                          pack_issue_job_valid,
    output logic                          pack_issue_job_ready,
    input  job_end_t                      pack_issue_job,
    output logic                          issue_wdata_order_valid,
    output write_kind_e                   issue_wdata_order_kind,
    output logic        [BURST_LEN_W-1:0] issue_wdata_order_last_beat,
    output logic                          issue_wdata_record_valid,
    input  logic                          issue_wdata_record_ready,
    output record_t                       issue_wdata_record,
    output logic        [   AXI_ID_W-1:0] m_axi_awid,
    output addr_t                         m_axi_awaddr,
    output logic        [  AXI_LEN_W-1:0] m_axi_awlen,
    output logic        [            2:0] m_axi_awsize,
    output logic        [            1:0] m_axi_awburst,
    output logic                          m_axi_awlock,
    output logic        [            3:0] m_axi_awcache,
    output logic        [            2:0] m_axi_awprot,
    output logic        [            3:0] m_axi_awqos,
    output logic                          m_axi_awvalid,
    input  logic                          m_axi_awready,
    input  logic        [   AXI_ID_W-1:0] m_axi_bid,
    input  logic        [            1:0] m_axi_bresp,
    input  logic                          m_axi_bvalid,
    output logic                          m_axi_bready,
    output logic                          wr_cfg_done_valid,
    output done_t                         wr_cfg_done,
    output logic                          busy
);

  localparam int unsigned TAG_DEPTH = WRITES_MAX;
  localparam int unsigned RECORD_COUNT_W = $clog2(NUM_CTX + 1);
  localparam int unsigned ORDER_W = RING_PTR_W;

  typedef logic [WRITE_COUNT_W-1:0] write_count_t;

  typedef struct packed {
    job_end_t job;
    write_count_t target;
  } waiting_t;

  logic aw_load;
  logic room;
  write_count_t aw_count_q;
  write_count_t b_count_q;
  logic rr_q;

  logic waiting_push;
  logic waiting_ready;
  logic waiting_valid;
  waiting_t waiting_in;
  job_end_t waiting;
  logic record_go;
  waiting_t [NUM_CTX-1:0] slot_q;
  logic [NUM_CTX-1:0] slot_full_q;
  logic [NUM_CTX-1:0] slot_acked_q;
  write_count_t [NUM_CTX-1:0] slot_lag;
  logic [NUM_CTX-1:0] slot_next;
  logic [ORDER_W-1:0] record_seq_q;
  logic head_valid_q;
  ctx_t head_ctx_q;
  ctx_t head_ctx;

  logic [1:0] burst_ready_to_go;
  logic burst_go;
  logic burst_pick;
  logic job_sync;

  logic tag_push;
  logic tag_ready;
  logic tag_valid;
  write_tag_t tag_in;
  write_tag_t tag;
  logic [$clog2(TAG_DEPTH+1)-1:0] tag_count;
  logic live_q;
  logic b_take;
  logic [NUM_CTX-1:0] write_error_q;
  logic [RECORD_COUNT_W-1:0] records_open_q;
  record_t record;
  logic [RING_IDX_W-1:0] record_slot;

  assign room = tag_ready;
  assign aw_load = (!m_axi_awvalid || m_axi_awready) && room;

  // hold records until every earlier write has its response
  assign record_go = aw_load && waiting_valid && slot_acked_q[head_ctx_q] &&
      issue_wdata_record_ready;

  // pick a codeword burst, alternating when both are ready
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      burst_ready_to_go[c] = pack_issue_burst_valid[c] && !pack_issue_burst[c].job_end;
    end
    burst_pick = burst_ready_to_go[1] && (!burst_ready_to_go[0] || rr_q);
  end

  assign burst_go = aw_load && !record_go && |burst_ready_to_go;

  // pass a job end once both streams have reached it
  assign job_sync = pack_issue_burst_valid[0] && pack_issue_burst[0].job_end &&
      pack_issue_burst_valid[1] && pack_issue_burst[1].job_end && pack_issue_job_valid &&
      waiting_ready;
  assign waiting_push = job_sync;
  assign pack_issue_job_ready = job_sync;

  always_comb begin
    pack_issue_burst_ready = '0;
    if (job_sync) begin
      pack_issue_burst_ready = 2'b11;
    end else if (burst_go) begin
      pack_issue_burst_ready[burst_pick] = 1'b1;
    end
  end

  always_comb begin
    waiting_in.job = pack_issue_job;
    waiting_in.target = aw_count_q + write_count_t'(record_go);
  end

  // One slot per context holds a finished job until its record is due.
  // Records leave in sequence order, so a job that finished before an
  // older one waits here for it.
  assign waiting_ready = !slot_full_q[pack_issue_job.ctx];

  always_comb begin
    slot_next = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      slot_next[c] = slot_full_q[c] && cfg_all_job[c].seq[ORDER_W-1:0] == record_seq_q;
    end
    head_ctx = '0;
    for (int c = NUM_CTX - 1; c >= 0; c--) begin
      if (slot_next[c]) begin
        head_ctx = ctx_t'(c);
      end
    end
  end

  // A slot can wait behind older jobs for far more responses than the count
  // width spans, so note the responses as complete while the lag is small.
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      slot_lag[c] = b_count_q - slot_q[c].target;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_acked_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (waiting_push && pack_issue_job.ctx == ctx_t'(c)) begin
          slot_acked_q[c] <= 1'b0;
        end else if (slot_full_q[c] && !slot_lag[c][WRITE_COUNT_W-1]) begin
          slot_acked_q[c] <= 1'b1;
        end
      end
    end
  end

  // register the choice of the next record, which is stale for one cycle
  // after each record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_full_q  <= '0;
      record_seq_q <= '0;
      head_valid_q <= 1'b0;
      head_ctx_q   <= '0;
    end else begin
      if (waiting_push) begin
        slot_full_q[pack_issue_job.ctx] <= 1'b1;
      end
      if (record_go) begin
        slot_full_q[head_ctx_q] <= 1'b0;
        record_seq_q <= record_seq_q + 1'b1;
      end
      head_valid_q <= |slot_next && !record_go;
      head_ctx_q   <= head_ctx;
    end
  end

  always_ff @(posedge clk) begin
    if (waiting_push) begin
      slot_q[pack_issue_job.ctx] <= waiting_in;
    end
  end

  assign waiting_valid = head_valid_q;
  assign waiting = slot_q[head_ctx_q].job;

  // rank the record status, most severe first
  always_comb begin
    record.ctx = waiting.ctx;
    record.bytes0 = waiting.bytes0;
    record.bytes1 = waiting.bytes1;
    record.flags[0] = waiting.status == STATUS_READ_ERROR;
    record.flags[1] = write_error_q[waiting.ctx];
    record.flags[2] = waiting.status == STATUS_ABORTED;
    record.field = (waiting.status == STATUS_INVALID) ? waiting.field : FIELD_NONE;
    if (waiting.status == STATUS_ABORTED) begin
      record.status = STATUS_ABORTED;
    end else if (waiting.status == STATUS_INVALID) begin
      record.status = STATUS_INVALID;
    end else if (write_error_q[waiting.ctx]) begin
      record.status = STATUS_WRITE_ERROR;
    end else if (waiting.status == STATUS_READ_ERROR) begin
      record.status = STATUS_READ_ERROR;
    end else begin
      record.status = STATUS_OK;
    end
  end

  assign issue_wdata_record_valid = record_go;
  assign issue_wdata_record = record;
  assign record_slot = cfg_wr_comp_slot + RING_IDX_W'(records_open_q);

  // drive the address channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      aw_count_q <= '0;
      rr_q <= 1'b0;
    end else begin
      if (record_go || burst_go) begin
        m_axi_awvalid <= 1'b1;
        aw_count_q <= aw_count_q + 1'b1;
      end else if (m_axi_awready) begin
        m_axi_awvalid <= 1'b0;
      end
      if (burst_go && (&burst_ready_to_go)) begin
        rr_q <= !burst_pick;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (record_go) begin
      m_axi_awaddr <= cfg_wr_comp_base + addr_t'({record_slot, BEAT_OFFSET_W'(0)});
      m_axi_awlen  <= '0;
    end else if (burst_go) begin
      m_axi_awaddr <= {pack_issue_burst[burst_pick].addr, BEAT_OFFSET_W'(0)};
      m_axi_awlen  <= AXI_LEN_W'(pack_issue_burst[burst_pick].last_beat);
    end
  end

  assign m_axi_awid = AXI_WR_ID;
  assign m_axi_awsize = AXI_SIZE_32B;
  assign m_axi_awburst = AXI_BURST_INCR;
  assign m_axi_awlock = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot = '0;
  assign m_axi_awqos = '0;

  // Pass burst order when the address is loaded, so the data channel never
  // waits for AWREADY; AXI lets a slave hold AWREADY until it sees WVALID.
  assign issue_wdata_order_valid = record_go || burst_go;
  assign issue_wdata_order_kind = record_go ? WRITE_RECORD : (burst_pick ? WRITE_CW1 : WRITE_CW0);
  assign issue_wdata_order_last_beat = record_go ? '0 :
      BURST_LEN_W'(pack_issue_burst[burst_pick].last_beat);

  // track outstanding writes in issue order
  assign tag_push = record_go || burst_go;

  always_comb begin
    tag_in.record = record_go;
    tag_in.ctx = record_go ? record.ctx : pack_issue_burst[burst_pick].ctx;
    tag_in.status = record.status;
  end

  aly_fifo #(
      .WIDTH($bits(write_tag_t)),
      .DEPTH(TAG_DEPTH)
  ) u_tag_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tag_push),
      .in_ready (tag_ready),
      .in_data  (tag_in),
      .out_valid(tag_valid),
      .out_ready(b_take),
      .out_data (tag),
      .count    (tag_count)
  );

  // Keep BREADY low in reset and a flop after it. A response comes only for
  // an outstanding write, which holds busy and so the gate open, so BREADY
  // takes no gate term.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // take write responses
  assign m_axi_bready = live_q;
  assign b_take = m_axi_bvalid && m_axi_bready && tag_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_count_q <= '0;
      write_error_q <= '0;
      wr_cfg_done_valid <= 1'b0;
      records_open_q <= '0;
    end else begin
      wr_cfg_done_valid <= b_take && tag.record;
      if (b_take) begin
        b_count_q <= b_count_q + 1'b1;
      end
      if (b_take && !tag.record && m_axi_bresp[1]) begin
        write_error_q[tag.ctx] <= 1'b1;
      end
      if (b_take && tag.record) begin
        write_error_q[tag.ctx] <= 1'b0;
      end
      if (record_go != wr_cfg_done_valid) begin
        records_open_q <= record_go ? records_open_q + 1'b1 : records_open_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_take && tag.record) begin
      wr_cfg_done.ctx <= tag.ctx;
      wr_cfg_done.status <= tag.status;
    end
  end

  assign busy = m_axi_awvalid || tag_count != '0 || slot_full_q != '0 || wr_cfg_done_valid ||
      records_open_q != '0;

endmodule
