// Write data sequencing

module aly_wr_wdata
  import aly_pkg::*;
  import aly_wr_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  job_t        [    NUM_CTX-1:0] cfg_all_job,
    input  logic                          issue_wdata_order_valid,
    input  write_kind_e                   issue_wdata_order_kind,
    input  logic        [BURST_LEN_W-1:0] issue_wdata_order_last_beat,
    input  logic                          issue_wdata_record_valid,
    output logic                          issue_wdata_record_ready,
    input  record_t                       issue_wdata_record,
    output logic        [            1:0] wdata_pack_read,
    input  beat_t       [            1:0] pack_wdata_beat,
    output logic        [ AXI_DATA_W-1:0] m_axi_wdata,
    output logic        [ AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                          m_axi_wlast,
    output logic                          m_axi_wvalid,
    input  logic                          m_axi_wready,
    output logic                          busy
);

  localparam int unsigned ORDER_DEPTH = WRITES_MAX;

  typedef struct packed {
    write_kind_e kind;
    logic [BURST_LEN_W-1:0] last_beat;
  } order_t;

  function automatic logic [AXI_STRB_W-1:0] strobes(logic [BEAT_OFFSET_W-1:0] first,
                                                    logic [BEAT_OFFSET_W-1:0] last);
    logic [AXI_STRB_W-1:0] mask;
    for (int k = 0; k < AXI_STRB_W; k++) begin
      mask[k] = k >= int'(first) && k <= int'(last);
    end
    return mask;
  endfunction

  order_t order_in;
  order_t order;
  logic order_ready;
  logic order_valid;
  logic order_pop;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;
  logic record_valid;
  logic record_pop;
  record_t record_head;
  logic [$clog2(NUM_CTX+1)-1:0] record_count;

  logic [BURST_LEN_W-1:0] beat_q;
  logic fetch;
  logic fetch_last;
  logic stage_valid_q;
  write_kind_e stage_kind_q;
  logic stage_last_q;
  record_t stage_record_q;
  logic w_load;
  logic stage_free;
  logic [AXI_DATA_W-1:0] record_data;

  // queue burst order from the address handshakes
  assign order_in.kind = issue_wdata_order_kind;
  assign order_in.last_beat = issue_wdata_order_last_beat;

  aly_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_wdata_order_valid),
      .in_ready (order_ready),
      .in_data  (order_in),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order),
      .count    (order_count)
  );

  aly_fifo #(
      .WIDTH($bits(record_t)),
      .DEPTH(NUM_CTX)
  ) u_record_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_wdata_record_valid),
      .in_ready (issue_wdata_record_ready),
      .in_data  (issue_wdata_record),
      .out_valid(record_valid),
      .out_ready(record_pop),
      .out_data (record_head),
      .count    (record_count)
  );

  // fetch one beat per cycle while the output can move
  assign w_load = stage_valid_q && (!m_axi_wvalid || m_axi_wready);
  assign stage_free = !stage_valid_q || w_load;
  assign fetch = order_valid && stage_free && (order.kind != WRITE_RECORD || record_valid);
  assign fetch_last = order.kind == WRITE_RECORD || beat_q == order.last_beat;
  assign order_pop = fetch && fetch_last;
  assign record_pop = fetch && order.kind == WRITE_RECORD;

  always_comb begin
    wdata_pack_read = '0;
    if (fetch && order.kind == WRITE_CW0) begin
      wdata_pack_read[0] = 1'b1;
    end
    if (fetch && order.kind == WRITE_CW1) begin
      wdata_pack_read[1] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      stage_valid_q <= 1'b0;
    end else begin
      if (fetch) begin
        beat_q <= fetch_last ? '0 : beat_q + 1'b1;
      end
      if (fetch) begin
        stage_valid_q <= 1'b1;
      end else if (w_load) begin
        stage_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (fetch) begin
      stage_kind_q <= order.kind;
      stage_last_q <= fetch_last;
    end
    if (record_pop) begin
      stage_record_q <= record_head;
    end
  end

  // build the completion record beat
  always_comb begin
    record_data = '0;
    record_data[0+:TAG_W] = cfg_all_job[stage_record_q.ctx].job_tag;
    record_data[16+:3] = stage_record_q.status;
    record_data[24+:8] = stage_record_q.field;
    record_data[32+:SEQ_W] = cfg_all_job[stage_record_q.ctx].seq;
    record_data[64+:BYTE_COUNT_W] = stage_record_q.bytes0;
    record_data[96+:BYTE_COUNT_W] = stage_record_q.bytes1;
    record_data[128+:RING_IDX_W] = cfg_all_job[stage_record_q.ctx].slot;
    record_data[136+:3] = stage_record_q.flags;
  end

  // drive the data channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_wvalid <= 1'b0;
    end else if (w_load) begin
      m_axi_wvalid <= 1'b1;
    end else if (m_axi_wready) begin
      m_axi_wvalid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (w_load) begin
      m_axi_wlast <= stage_last_q;
      case (stage_kind_q)
        WRITE_CW0: begin
          m_axi_wdata <= pack_wdata_beat[0].data;
          m_axi_wstrb <= strobes(pack_wdata_beat[0].first, pack_wdata_beat[0].last);
        end
        WRITE_CW1: begin
          m_axi_wdata <= pack_wdata_beat[1].data;
          m_axi_wstrb <= strobes(pack_wdata_beat[1].first, pack_wdata_beat[1].last);
        end
        default: begin
          m_axi_wdata <= record_data;
          m_axi_wstrb <= '1;
        end
      endcase
    end
  end

  assign busy = order_count != '0 || record_count != '0 || stage_valid_q || m_axi_wvalid;

endmodule
