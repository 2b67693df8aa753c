// Write unit checker

module aly_wr_checker
  import aly_pkg::*;
  import aly_wr_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         gate_open,
    input job_t        [   NUM_CTX-1:0] cfg_all_job,
    input logic                         llr_wr_valid,
    input logic                         llr_wr_ready,
    input llr_item_t                    llr_wr_item,
    input logic        [  AXI_ID_W-1:0] m_axi_awid,
    input addr_t                        m_axi_awaddr,
    input logic        [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic        [           2:0] m_axi_awsize,
    input logic        [           1:0] m_axi_awburst,
    input logic                         m_axi_awlock,
    input logic        [           3:0] m_axi_awcache,
    input logic        [           2:0] m_axi_awprot,
    input logic        [           3:0] m_axi_awqos,
    input logic                         m_axi_awvalid,
    input logic                         m_axi_awready,
    input logic        [AXI_DATA_W-1:0] m_axi_wdata,
    input logic        [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                         m_axi_wlast,
    input logic                         m_axi_wvalid,
    input logic                         m_axi_wready,
    input logic                         m_axi_bvalid,
    input logic                         m_axi_bready,
    input logic                         wr_cfg_done_valid,
    input ctx_t                         done_ctx,
    input write_kind_e                  order_kind,
    input ctx_t                         order_ctx,
    input logic                         record_go,
    input ctx_t                         record_ctx,
    input logic        [RING_IDX_W-1:0] record_slot,
    input logic                         order_push,
    input logic                         order_ready,
    input logic                         switch_step,
    input logic                         pack_live,
    input logic        [           1:0] pack_open,
    input logic        [           1:0] pack_unwritten
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned LEN_DEPTH = 32;
  localparam int unsigned LEN_PTR_W = $clog2(LEN_DEPTH);
  logic w_fire;
  logic b_fire;
  logic [COUNT_W-1:0] aw_count_q;
  logic [COUNT_W-1:0] w_burst_count_q;
  logic [COUNT_W-1:0] b_count_q;
  logic [AXI_LEN_W-1:0] len_q[LEN_DEPTH];
  addr_t addr_q[LEN_DEPTH];
  write_kind_e kind_q[LEN_DEPTH];
  ctx_t ctx_q[LEN_DEPTH];
  logic [LEN_PTR_W-1:0] order_write_q;
  logic [LEN_PTR_W-1:0] len_write_q;
  logic [LEN_PTR_W-1:0] len_read_q;
  logic [AXI_LEN_W-1:0] beat_q;

  // a burst counts as presented from the first cycle of its AWVALID
  logic aw_held_q;
  logic aw_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_held_q <= 1'b0;
    end else begin
      aw_held_q <= m_axi_awvalid && !m_axi_awready;
    end
  end

  assign aw_new = m_axi_awvalid && !aw_held_q;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign b_fire = m_axi_bvalid && m_axi_bready;

  // count bursts and beats
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_count_q <= '0;
      w_burst_count_q <= '0;
      b_count_q <= '0;
      len_write_q <= '0;
      len_read_q <= '0;
      order_write_q <= '0;
      beat_q <= '0;
    end else begin
      if (order_push) begin
        kind_q[order_write_q] <= order_kind;
        ctx_q[order_write_q] <= order_ctx;
        order_write_q <= order_write_q + 1'b1;
      end
      if (aw_new) begin
        aw_count_q <= aw_count_q + 1'b1;
        len_q[len_write_q] <= m_axi_awlen;
        addr_q[len_write_q] <= m_axi_awaddr;
        len_write_q <= len_write_q + 1'b1;
      end
      if (w_fire) begin
        beat_q <= m_axi_wlast ? '0 : beat_q + 1'b1;
      end
      if (w_fire && m_axi_wlast) begin
        w_burst_count_q <= w_burst_count_q + 1'b1;
        len_read_q <= len_read_q + 1'b1;
      end
      if (b_fire) begin
        b_count_q <= b_count_q + 1'b1;
      end
    end
  end

  // bytes of each codeword stream of a context, as they enter and as written
  logic take;
  layer_count_t layers;
  layer_count_t layers0;
  logic [CW_COUNT_W-1:0] re_bytes[2];
  byte_count_t in_bytes_q[NUM_CTX][2];
  byte_count_t out_bytes_q[NUM_CTX][2];
  logic [BEAT_OFFSET_W:0] strobe_first;
  logic [BEAT_OFFSET_W:0] strobe_count;
  logic w_llr;
  logic w_cw;
  ctx_t w_ctx;
  addr_t w_addr;
  addr_t w_expected;

  assign take = llr_wr_valid && llr_wr_ready;

  // count the bytes of each codeword in one RE
  always_comb begin
    layers = cfg_all_job[llr_wr_item.hdr.ctx].layers;
    if (layers > layer_count_t'(NUM_LAYERS)) begin
      layers = layer_count_t'(NUM_LAYERS);
    end
    layers0 = cfg_all_job[llr_wr_item.hdr.ctx].two_cw ? layers / 2 : layers;
    re_bytes[0] = CW_COUNT_W'(layers0) *
        CW_COUNT_W'(2 * (int'(cfg_all_job[llr_wr_item.hdr.ctx].mod0) + 1));
    re_bytes[1] = '0;
    if (cfg_all_job[llr_wr_item.hdr.ctx].two_cw) begin
      re_bytes[1] = CW_COUNT_W'(layers - layers0) *
          CW_COUNT_W'(2 * (int'(cfg_all_job[llr_wr_item.hdr.ctx].mod1) + 1));
    end
  end

  // find the strobed bytes of a beat, which a_strobe_run keeps contiguous
  always_comb begin
    strobe_first = '0;
    strobe_count = '0;
    for (int k = AXI_STRB_W - 1; k >= 0; k--) begin
      if (m_axi_wstrb[k]) begin
        strobe_first = (BEAT_OFFSET_W + 1)'(k);
        strobe_count = strobe_count + 1'b1;
      end
    end
  end

  assign w_llr = kind_q[len_read_q] != WRITE_RECORD;
  assign w_cw = kind_q[len_read_q] == WRITE_CW1;
  assign w_ctx = ctx_q[len_read_q];
  assign w_addr = addr_q[len_read_q] + addr_t'({beat_q, BEAT_OFFSET_W'(0)}) + addr_t'(strobe_first);
  assign w_expected = (w_cw ? cfg_all_job[w_ctx].llr_base1 : cfg_all_job[w_ctx].llr_base0) +
      addr_t'(out_bytes_q[w_ctx][w_cw]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int x = 0; x < NUM_CTX; x++) begin
        in_bytes_q[x]  <= '{default: '0};
        out_bytes_q[x] <= '{default: '0};
      end
    end else begin
      if (take && !llr_wr_item.hdr.marker) begin
        for (int c = 0; c < 2; c++) begin
          in_bytes_q[llr_wr_item.hdr.ctx][c] <=
              in_bytes_q[llr_wr_item.hdr.ctx][c] + byte_count_t'(re_bytes[c]);
        end
      end
      if (w_fire && w_llr) begin
        out_bytes_q[w_ctx][w_cw] <= out_bytes_q[w_ctx][w_cw] + byte_count_t'(strobe_count);
      end
      if (wr_cfg_done_valid) begin
        in_bytes_q[done_ctx]  <= '{default: '0};
        out_bytes_q[done_ctx] <= '{default: '0};
      end
    end
  end

  a_strobe_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |->
      ((m_axi_wstrb >> strobe_first) & ((m_axi_wstrb >> strobe_first) + 1'b1)) == '0)
  else $error("aly_wr: strobes of a beat not contiguous");

  // Each LLR beat starts where its codeword stream left off, so every byte is
  // written once and in order, and none is written before it entered.
  a_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && w_llr |-> w_addr == w_expected)
  else $error("aly_wr: LLR bytes written out of stream order, twice or with a gap");

  a_stream_entered :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire && w_llr |->
      out_bytes_q[w_ctx][w_cw] + byte_count_t'(strobe_count) <= in_bytes_q[w_ctx][w_cw])
  else $error("aly_wr: LLR byte written before it entered");

  // a job's done pulse finds every byte it received written
  a_stream_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cfg_done_valid |-> out_bytes_q[done_ctx][0] == in_bytes_q[done_ctx][0] &&
      out_bytes_q[done_ctx][1] == in_bytes_q[done_ctx][1])
  else $error("aly_wr: done pulse with LLR bytes not written");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $error("aly_wr: AW changed while waiting");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wlast
  ))
  else $error("aly_wr: W changed while waiting");

  a_aw_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awid == AXI_WR_ID && m_axi_awsize == AXI_SIZE_32B &&
      m_axi_awburst == AXI_BURST_INCR && !m_axi_awlock && m_axi_awcache == 4'b0011 &&
      m_axi_awprot == '0 && m_axi_awqos == '0)
  else $error("aly_wr: AW attributes");

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> m_axi_awaddr[4:0] == '0 && m_axi_awlen < AXI_LEN_W'(AXI_BURST_MAX) &&
      {1'b0, m_axi_awaddr[11:5]} + m_axi_awlen[7:0] <= 8'd127)
  else $error("aly_wr: burst too long or across 4 KB");

  a_w_after_aw :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |-> aw_count_q != w_burst_count_q)
  else $error("aly_wr: W beat before its AW is presented");

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_fire |-> m_axi_wlast == (beat_q == len_q[len_read_q]))
  else $error("aly_wr: WLAST does not match AWLEN");

  a_strobe :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> m_axi_wstrb != '0)
  else $error("aly_wr: beat without strobes");

  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_count_q - b_count_q <= COUNT_W'(AXI_BURST_MAX))
  else $error("aly_wr: more than 16 writes outstanding");

  a_bready :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bready |-> gate_open)
  else $error("aly_wr: BREADY while the gate is closed");

  a_bready_open :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && gate_open |-> m_axi_bready)
  else $error("aly_wr: BREADY low with the gate open");

  a_ready_gated :
  assert property (@(posedge clk) disable iff (!rst_n) llr_wr_ready |-> gate_open)
  else $error("aly_wr: ready while the gate is closed");

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      llr_wr_valid && !llr_wr_ready |=> llr_wr_valid && $stable(
      llr_wr_item
  ))
  else $error("aly_wr: LLR item changed while held");

  a_done_after_b :
  assert property (@(posedge clk) disable iff (!rst_n) wr_cfg_done_valid |-> $past(b_fire))
  else $error("aly_wr: done without a write response");

  a_record_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_go |-> record_slot == cfg_all_job[record_ctx].seq[RING_IDX_W-1:0])
  else $error("aly_wr: record slot disagrees with the sequence number");

  // the input moves to another job only after a symbol end or a marker
  logic in_open_q;
  ctx_t in_ctx_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_open_q <= 1'b0;
      in_ctx_q  <= '0;
    end else if (take) begin
      in_open_q <= !llr_wr_item.hdr.marker && !llr_wr_item.hdr.symbol_last;
      in_ctx_q  <= llr_wr_item.hdr.ctx;
    end
  end

  a_switch_point :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && in_open_q |-> llr_wr_item.hdr.ctx == in_ctx_q)
  else $error("aly_wr: input changed job inside a symbol");

  a_switch_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      switch_step && pack_live |-> pack_open == '0 && pack_unwritten == '0)
  else $error("aly_wr: job switch with bytes or a burst of the old job pending");

  // records leave in sequence order
  logic [RING_PTR_W-1:0] record_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_count_q <= '0;
    end else if (record_go) begin
      record_count_q <= record_count_q + 1'b1;
    end
  end

  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_go |-> cfg_all_job[record_ctx].seq[RING_PTR_W-1:0] == record_count_q)
  else $error("aly_wr: record issued out of sequence order");

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_ready)
  else $error("aly_wr: write order FIFO overflow");

endmodule
