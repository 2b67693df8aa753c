// Write address issue, responses and completion ordering

module aly_wr_issue
  import aly_pkg::*;
  import aly_wr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          gate_open,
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
  logic waiting_pop;
  waiting_t waiting_in;
  waiting_t waiting;
  logic [$clog2(NUM_CTX+1)-1:0] waiting_count;
  write_count_t waiting_lag;
  logic record_go;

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
  assign waiting_lag = b_count_q - waiting.target;
  assign record_go = aw_load && waiting_valid && !waiting_lag[WRITE_COUNT_W-1] &&
      issue_wdata_record_ready;
  assign waiting_pop = record_go;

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

  aly_fifo #(
      .WIDTH($bits(waiting_t)),
      .DEPTH(NUM_CTX)
  ) u_waiting_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (waiting_push),
      .in_ready (waiting_ready),
      .in_data  (waiting_in),
      .out_valid(waiting_valid),
      .out_ready(waiting_pop),
      .out_data (waiting),
      .count    (waiting_count)
  );

  // rank the record status, most severe first
  always_comb begin
    record.ctx = waiting.job.ctx;
    record.bytes0 = waiting.job.bytes0;
    record.bytes1 = waiting.job.bytes1;
    record.flags[0] = waiting.job.status == STATUS_READ_ERROR;
    record.flags[1] = write_error_q[waiting.job.ctx];
    record.flags[2] = waiting.job.status == STATUS_ABORTED;
    record.field = (waiting.job.status == STATUS_INVALID) ? waiting.job.field : FIELD_NONE;
    if (waiting.job.status == STATUS_ABORTED) begin
      record.status = STATUS_ABORTED;
    end else if (waiting.job.status == STATUS_INVALID) begin
      record.status = STATUS_INVALID;
    end else if (write_error_q[waiting.job.ctx]) begin
      record.status = STATUS_WRITE_ERROR;
    end else if (waiting.job.status == STATUS_READ_ERROR) begin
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

  // keep BREADY low in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // take write responses
  assign m_axi_bready = gate_open && live_q;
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

  assign busy = m_axi_awvalid || tag_count != '0 || waiting_count != '0 || wr_cfg_done_valid ||
      records_open_q != '0;

endmodule
