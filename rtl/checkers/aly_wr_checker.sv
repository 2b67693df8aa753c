// Write unit checker

module aly_wr_checker
  import aly_pkg::*;
  import aly_wr_pkg::*;
#(
    parameter  int unsigned NUM_LAYERS    = LAYERS_MAX,
    localparam int unsigned BEAT_PTR_W    = $clog2(BEAT_DEPTH),
    localparam int unsigned BEAT_LEVEL_W  = $clog2(BEAT_DEPTH + 1),
    localparam int unsigned OPEN_W        = $clog2(AXI_BURST_MAX + 1),
    localparam int unsigned BURST_PTR_W   = $clog2(BURST_FIFO_DEPTH),
    localparam int unsigned BURST_LEVEL_W = $clog2(BURST_FIFO_DEPTH + 1),
    localparam int unsigned JOB_PTR_W     = $clog2(JOB_FIFO_DEPTH),
    localparam int unsigned JOB_LEVEL_W   = $clog2(JOB_FIFO_DEPTH + 1),
    localparam int unsigned ORDER_PTR_W   = $clog2(WRITES_MAX),
    localparam int unsigned ORDER_LEVEL_W = $clog2(WRITES_MAX + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic gate_open,
    input logic busy,
    input job_t [NUM_CTX-1:0] cfg_all_job,
    input logic llr_wr_valid,
    input logic llr_wr_ready,
    input llr_item_t llr_wr_item,
    input logic [AXI_ID_W-1:0] m_axi_awid,
    input addr_t m_axi_awaddr,
    input logic [AXI_LEN_W-1:0] m_axi_awlen,
    input logic [2:0] m_axi_awsize,
    input logic [1:0] m_axi_awburst,
    input logic m_axi_awlock,
    input logic [3:0] m_axi_awcache,
    input logic [2:0] m_axi_awprot,
    input logic [3:0] m_axi_awqos,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic m_axi_wlast,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic wr_cfg_done_valid,
    input ctx_t done_ctx,
    input write_kind_e order_kind,
    input ctx_t order_ctx,
    input logic record_go,
    input ctx_t record_ctx,
    input logic [RING_IDX_W-1:0] record_slot,
    input logic order_push,
    input logic order_ready,
    input logic switch_step,
    input logic pack_live,
    input logic [1:0] pack_open,
    input logic [1:0] pack_unwritten,
    input logic step,
    input ctx_t pack_ctx,
    input logic job_end,
    input logic demap_valid,
    input logic demap_marker,
    input logic demap_symbol_last,
    input ctx_t demap_ctx,
    input logic [1:0][CW_COUNT_W-1:0] demap_count,
    input cw_state_t [NUM_CTX-1:0][1:0] table_state,
    input logic [NUM_CTX-1:0] table_open,
    input cw_state_t [1:0] pack_state,
    input logic [1:0][BEAT_OFFSET_W-1:0] pack_mark,
    input logic [1:0][OPEN_W-1:0] open_count,
    input beat_addr_t [1:0] open_addr,
    input logic [1:0] beat_write,
    input logic [1:0][BEAT_OFFSET_W-1:0] beat_first,
    input logic [1:0][BEAT_OFFSET_W-1:0] beat_last,
    input logic [1:0][BEAT_PTR_W-1:0] ring_write,
    input logic [1:0][BEAT_PTR_W-1:0] ring_read,
    input logic [1:0][BEAT_LEVEL_W-1:0] ring_level,
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [$bits(beat_t)-1:0] ring0[BEAT_DEPTH],
    input logic [$bits(beat_t)-1:0] ring1[BEAT_DEPTH],
    input beat_t [1:0] read_beat,
    input logic [$bits(job_end_t)-1:0] job_slots[JOB_FIFO_DEPTH],
    input logic [NUM_CTX-1:0][$bits(job_end_t)+WRITE_COUNT_W-1:0] slot_state,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [$bits(burst_t)-1:0] burst_slots0[BURST_FIFO_DEPTH],
    input logic [$bits(burst_t)-1:0] burst_slots1[BURST_FIFO_DEPTH],
    input logic [1:0][BURST_PTR_W-1:0] burst_read,
    input logic [1:0][BURST_PTR_W-1:0] burst_write,
    input logic [1:0][BURST_LEVEL_W-1:0] burst_level,
    input logic [JOB_PTR_W-1:0] job_read,
    input logic [JOB_PTR_W-1:0] job_write,
    input logic [JOB_LEVEL_W-1:0] job_level,
    input logic [WRITE_COUNT_W-1:0] issue_count,
    input logic [WRITE_COUNT_W-1:0] response_count,
    input logic [NUM_CTX-1:0] slot_full,
    input logic [NUM_CTX-1:0] slot_acked,
    input logic head_valid,
    input ctx_t head_ctx,
    input logic [$bits(write_tag_t)-1:0] tag_slots[WRITES_MAX],
    input logic [ORDER_PTR_W-1:0] tag_read,
    input logic [ORDER_PTR_W-1:0] tag_write,
    input logic [ORDER_LEVEL_W-1:0] tag_level,
    input logic [$bits(write_kind_e)+BURST_LEN_W-1:0] order_slots[WRITES_MAX],
    input logic [ORDER_PTR_W-1:0] order_read,
    input logic [ORDER_PTR_W-1:0] order_write,
    input logic [ORDER_LEVEL_W-1:0] order_level,
    input logic [BURST_LEN_W-1:0] fetch_beat,
    input logic stage_valid,
    input write_kind_e stage_kind,
    input logic stage_last
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned LEN_DEPTH = 32;
  localparam int unsigned LEN_PTR_W = $clog2(LEN_DEPTH);

  // Bound each stream by the largest one the interface allows (1,467,648
  // bytes). That is above 2^20, so a byte count of a legal job can have its
  // top bit set, but it is far enough below 2^21 that no count wraps.
  localparam int unsigned STREAM_BYTES_MAX = SYMBOLS_MAX * SUBCARRIERS_MAX * CW0_BYTES_MAX;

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

`ifndef ALY_FORMAL
  a_strobe_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid |->
      ((m_axi_wstrb >> strobe_first) & ((m_axi_wstrb >> strobe_first) + 1'b1)) == '0)
  else $error("aly_wr: strobes of a beat not contiguous");
`endif

  // Each LLR beat starts where its codeword stream left off, so every byte is
  // written once and in order, and none is written before it entered. These
  // and the state lemmas below are single expressions, because the proof
  // reads them through Yosys.
  a_stream_order :
  assert property (@(posedge clk) disable iff (!rst_n) !(w_fire && w_llr) || w_addr == w_expected)
  else $error("aly_wr: LLR bytes written out of stream order, twice or with a gap");

  a_stream_entered :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(w_fire && w_llr) ||
      out_bytes_q[w_ctx][w_cw] + byte_count_t'(strobe_count) <= in_bytes_q[w_ctx][w_cw])
  else $error("aly_wr: LLR byte written before it entered");

  // a job's done pulse finds every byte it received written
  a_stream_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      !wr_cfg_done_valid || out_bytes_q[done_ctx][0] == in_bytes_q[done_ctx][0] &&
      out_bytes_q[done_ctx][1] == in_bytes_q[done_ctx][1])
  else $error("aly_wr: done pulse with LLR bytes not written");

`ifndef ALY_FORMAL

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

  // BREADY has no gate term, so a response must come only while busy holds
  // the gate open.
  a_response_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> busy)
  else $error("aly_wr: write response while not busy");

  a_bready_open :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_bready)
  else $error("aly_wr: BREADY low out of reset");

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
`endif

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

`ifndef ALY_FORMAL
  a_switch_point :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && in_open_q |-> llr_wr_item.hdr.ctx == in_ctx_q)
  else $error("aly_wr: input changed job inside a symbol");
`endif

  // switch jobs only when clean
  a_switch_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(switch_step && pack_live) || pack_open == '0 && pack_unwritten == '0)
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

`ifndef ALY_FORMAL
  a_record_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_go |-> cfg_all_job[record_ctx].seq[RING_PTR_W-1:0] == record_count_q)
  else $error("aly_wr: record issued out of sequence order");

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_ready)
  else $error("aly_wr: write order FIFO overflow");
`endif

  // State lemmas of the write order proof
  /* verilator lint_off UNUSEDSIGNAL */

  typedef struct packed {
    job_end_t job;
    logic [WRITE_COUNT_W-1:0] target;
  } waiting_t;

  typedef struct packed {
    write_kind_e kind;
    logic [BURST_LEN_W-1:0] last_beat;
  } order_t;

  function automatic logic [CW_COUNT_W-1:0] job_bytes(job_t job, logic cw);
    layer_count_t all;
    layer_count_t first;
    all   = (job.layers > layer_count_t'(NUM_LAYERS)) ? layer_count_t'(NUM_LAYERS) : job.layers;
    first = job.two_cw ? all / 2 : all;
    if (!cw) begin
      return CW_COUNT_W'(first) * CW_COUNT_W'(2 * (int'(job.mod0) + 1));
    end
    return job.two_cw ? CW_COUNT_W'(all - first) * CW_COUNT_W'(2 * (int'(job.mod1) + 1)) : '0;
  endfunction

  // follow every beat from the packer to the W channel
  ctx_t ring_ctx_q[2][BEAT_DEPTH];
  beat_addr_t ring_addr_q[2][BEAT_DEPTH];
  logic [BURST_LEN_W-1:0] ring_index_q[2][BEAT_DEPTH];
  byte_count_t packed_bytes_q[NUM_CTX][2];
  logic [NUM_CTX-1:0] started_q;
  logic [NUM_CTX-1:0] marker_seen_q;
  logic [NUM_CTX-1:0] ended_q;
  logic [NUM_CTX-1:0] recorded_q;
  logic [LEN_PTR_W-1:0] record_entry_q[NUM_CTX];
  logic [LEN_PTR_W-1:0] response_read_q;
  logic [COUNT_W-1:0] issued_q;

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (beat_write[c]) begin
        ring_ctx_q[c][ring_write[c]]   <= pack_ctx;
        ring_addr_q[c][ring_write[c]]  <= pack_state[c].addr;
        ring_index_q[c][ring_write[c]] <= BURST_LEN_W'(open_count[c]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int x = 0; x < NUM_CTX; x++) begin
        packed_bytes_q[x] <= '{default: '0};
        record_entry_q[x] <= '0;
      end
      started_q <= '0;
      marker_seen_q <= '0;
      ended_q <= '0;
      recorded_q <= '0;
      response_read_q <= '0;
      issued_q <= '0;
    end else begin
      for (int c = 0; c < 2; c++) begin
        if (beat_write[c]) begin
          packed_bytes_q[pack_ctx][c] <= packed_bytes_q[pack_ctx][c] +
              byte_count_t'(beat_last[c]) - byte_count_t'(beat_first[c]) + 1'b1;
        end
      end
      if (take) begin
        started_q[llr_wr_item.hdr.ctx] <= 1'b1;
      end
      if (take && llr_wr_item.hdr.marker) begin
        marker_seen_q[llr_wr_item.hdr.ctx] <= 1'b1;
      end
      if (job_end) begin
        ended_q[pack_ctx] <= 1'b1;
      end
      if (record_go) begin
        recorded_q[record_ctx] <= 1'b1;
        record_entry_q[record_ctx] <= order_write_q;
      end
      if (order_push) begin
        issued_q <= issued_q + 1'b1;
      end
      if (b_fire) begin
        response_read_q <= response_read_q + 1'b1;
      end
      if (wr_cfg_done_valid) begin
        packed_bytes_q[done_ctx] <= '{default: '0};
        started_q[done_ctx] <= 1'b0;
        marker_seen_q[done_ctx] <= 1'b0;
        ended_q[done_ctx] <= 1'b0;
        recorded_q[done_ctx] <= 1'b0;
      end
    end
  end

  // place the W beat, the staged beat and the next fetch in the burst order
  logic aw_pending;
  beat_addr_t entry_beat[LEN_DEPTH];
  logic [BURST_LEN_W-1:0] entry_last[LEN_DEPTH];
  logic [LEN_PTR_W-1:0] stage_entry;
  logic [BURST_LEN_W-1:0] stage_index;
  logic [LEN_PTR_W-1:0] fetch_entry;
  logic [BURST_LEN_W-1:0] fetch_index;

  assign aw_pending = len_write_q != order_write_q;

  always_comb begin
    for (int e = 0; e < LEN_DEPTH; e++) begin
      if (aw_pending && LEN_PTR_W'(e) == len_write_q) begin
        entry_beat[e] = m_axi_awaddr[AXI_ADDR_W-1:BEAT_OFFSET_W];
        entry_last[e] = BURST_LEN_W'(m_axi_awlen);
      end else begin
        entry_beat[e] = addr_q[e][AXI_ADDR_W-1:BEAT_OFFSET_W];
        entry_last[e] = BURST_LEN_W'(len_q[e]);
      end
    end
    stage_entry = len_read_q + LEN_PTR_W'(m_axi_wvalid && m_axi_wlast);
    stage_index = (m_axi_wvalid && m_axi_wlast) ? '0 :
        BURST_LEN_W'(beat_q) + BURST_LEN_W'(m_axi_wvalid);
    fetch_entry = stage_entry + LEN_PTR_W'(stage_valid && stage_last);
    fetch_index = (stage_valid && stage_last) ? '0 : stage_index + BURST_LEN_W'(stage_valid);
  end

  // input register and step control
  logic input_ok;

  always_comb begin
    input_ok = 1'b1;
    if (demap_valid) begin
      input_ok &= demap_ctx == in_ctx_q && in_open_q == (!demap_marker && !demap_symbol_last) &&
          started_q[demap_ctx] && !ended_q[demap_ctx] && !(demap_marker && demap_symbol_last);
      if (!demap_marker) begin
        input_ok &= demap_count[0] == job_bytes(cfg_all_job[demap_ctx], 1'b0) &&
            demap_count[1] == job_bytes(cfg_all_job[demap_ctx], 1'b1);
      end
    end
    if (step) begin
      input_ok &= demap_valid && (demap_marker || demap_symbol_last) && pack_live &&
          pack_ctx == demap_ctx;
    end
    if (in_open_q) begin
      input_ok &= started_q[in_ctx_q] && !marker_seen_q[in_ctx_q] &&
          (demap_valid || (pack_live && pack_ctx == in_ctx_q));
    end
  end

  // packer fill state
  logic [1:0] packer_ok;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      packer_ok[c] = 1'b1;
      if (!pack_live) begin
        packer_ok[c] &= pack_state[c].fill == '0 && pack_mark[c] == '0 && open_count[c] == '0 &&
            pack_state[c].count == '0;
      end else begin
        packer_ok[c] &= started_q[pack_ctx] && !ended_q[pack_ctx];
      end
      if (open_count[c] != '0) begin
        packer_ok[c] &= pack_mark[c] == '0 && open_count[c] < OPEN_W'(AXI_BURST_MAX) &&
            open_addr[c] + beat_addr_t'(open_count[c]) == pack_state[c].addr;
      end
      if (step && demap_marker) begin
        packer_ok[c] &= pack_state[c].fill == pack_mark[c] && open_count[c] == '0;
      end
      if (pack_live && (pack_state[c].fill != pack_mark[c] || open_count[c] != '0)) begin
        packer_ok[c] &= in_ctx_q == pack_ctx &&
            (in_open_q || (demap_valid && (demap_marker || demap_symbol_last)));
      end
    end
  end

  // byte counts of every job against the packer and the job table
  logic [NUM_CTX-1:0] job_ok;

  always_comb begin
    for (int x = 0; x < NUM_CTX; x++) begin
      logic here;
      logic held;
      byte_count_t pending;
      addr_t base;
      waiting_t waiting;
      here = pack_live && pack_ctx == ctx_t'(x);
      held = demap_valid && demap_ctx == ctx_t'(x);
      waiting = waiting_t'(slot_state[x]);
      pending = '0;
      base = '0;
      job_ok[x] = 1'b1;
      if (!started_q[x]) begin
        job_ok[x] &= !marker_seen_q[x] && !slot_full[x] && !table_open[x] && !here && !held;
      end
      if (marker_seen_q[x] && !ended_q[x]) begin
        job_ok[x] &= held && demap_marker;
      end
      if (ended_q[x]) begin
        job_ok[x] &= marker_seen_q[x] && !table_open[x] && !here && !held;
      end
      if (started_q[x] && !ended_q[x] && !here && !table_open[x]) begin
        job_ok[x] &= held;
      end
      if (slot_full[x]) begin
        job_ok[x] &= ended_q[x] && !recorded_q[x] && waiting.job.ctx == ctx_t'(x);
      end
      if (recorded_q[x]) begin
        job_ok[x] &= ended_q[x];
      end
      for (int c = 0; c < 2; c++) begin
        pending = (held && !demap_marker && !step) ? byte_count_t'(demap_count[c]) : '0;
        // Take the base down to its beat, as the packer loads it. LLR_BASE1
        // of a one-codeword job and the bases of an INVALID job can be
        // unaligned, but such a stream never carries a byte.
        base = (c == 1) ? cfg_all_job[x].llr_base1 : cfg_all_job[x].llr_base0;
        job_ok[x] &= in_bytes_q[x][c] == '0 || base[BEAT_OFFSET_W-1:0] == '0;
        base[BEAT_OFFSET_W-1:0] = '0;
        job_ok[x] &= out_bytes_q[x][c] <= packed_bytes_q[x][c] &&
            packed_bytes_q[x][c] <= in_bytes_q[x][c] &&
            in_bytes_q[x][c] <= byte_count_t'(STREAM_BYTES_MAX);
        if (here) begin
          job_ok[x] &= in_bytes_q[x][c] == pack_state[c].count + pending &&
              {pack_state[c].addr, pack_state[c].fill} == base + addr_t'(pack_state[c].count) &&
              {pack_state[c].addr, pack_mark[c]} == base + addr_t'(packed_bytes_q[x][c]);
        end else if (table_open[x]) begin
          job_ok[x] &= in_bytes_q[x][c] == table_state[x][c].count + pending &&
              {table_state[x][c].addr, table_state[x][c].fill} ==
              base + addr_t'(table_state[x][c].count) &&
              packed_bytes_q[x][c] == table_state[x][c].count;
        end else if (!ended_q[x]) begin
          job_ok[x] &= packed_bytes_q[x][c] == '0 && in_bytes_q[x][c] == pending;
        end
        if (ended_q[x]) begin
          job_ok[x] &= packed_bytes_q[x][c] == in_bytes_q[x][c];
        end
        if (recorded_q[x]) begin
          job_ok[x] &= out_bytes_q[x][c] == in_bytes_q[x][c];
        end
      end
    end
  end

  // beat buffers against the bursts that cover them
  logic [1:0] ring_ok;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      logic [BEAT_PTR_W-1:0] slot;
      logic [BEAT_PTR_W-1:0] other;
      logic [BEAT_LEVEL_W+3:0] total;
      logic [LEN_PTR_W-1:0] entry;
      logic [BURST_LEN_W-1:0] start;
      logic [BURST_LEN_W-1:0] last;
      beat_t beat;
      burst_t burst;
      start = '0;
      last = '0;
      burst = '0;
      beat = '0;
      other = '0;
      entry = '0;
      ring_ok[c] = ring_read[c] + BEAT_PTR_W'(ring_level[c]) == ring_write[c] &&
          ring_level[c] <= BEAT_LEVEL_W'(BEAT_DEPTH) &&
          burst_read[c] + BURST_PTR_W'(burst_level[c]) == burst_write[c] &&
          burst_level[c] <= BURST_LEVEL_W'(BURST_FIFO_DEPTH);

      // chain the beats of each burst
      for (int i = 0; i < BEAT_DEPTH; i++) begin
        slot  = ring_read[c] + BEAT_PTR_W'(i);
        other = slot - 1'b1;
        beat  = (c == 1) ? beat_t'(ring1[slot]) : beat_t'(ring0[slot]);
        if (i < int'(ring_level[c])) begin
          ring_ok[c] &= beat.first <= beat.last;
          if (i > 0 && ring_index_q[c][slot] != '0) begin
            ring_ok[c] &= ring_index_q[c][slot] == ring_index_q[c][other] + 1'b1 &&
                ring_addr_q[c][slot] == ring_addr_q[c][other] + 1'b1 &&
                ring_ctx_q[c][slot] == ring_ctx_q[c][other];
          end
        end
      end

      // issued bursts not yet fetched
      slot  = ring_read[c];
      total = '0;
      for (int j = 0; j < WRITES_MAX; j++) begin
        entry = fetch_entry + LEN_PTR_W'(j);
        if (j < int'(order_level) && kind_q[entry] == write_kind_e'(c)) begin
          start = (j == 0) ? fetch_index : '0;
          last  = entry_last[entry];
          ring_ok[c] &= start <= last && ring_index_q[c][slot] == start &&
              ring_addr_q[c][slot] == entry_beat[entry] + beat_addr_t'(start) &&
              ring_ctx_q[c][slot] == ctx_q[entry] &&
              ring_index_q[c][slot+BEAT_PTR_W'(last-start)] == last;
          slot  = slot + BEAT_PTR_W'(last - start) + 1'b1;
          total = total + (BEAT_LEVEL_W + 4)'(last - start) + 1'b1;
        end
      end

      // closed bursts waiting for issue
      for (int j = 0; j < BURST_FIFO_DEPTH; j++) begin
        burst = (c == 1) ? burst_t'(burst_slots1[burst_read[c]+BURST_PTR_W'(j)]) :
            burst_t'(burst_slots0[burst_read[c]+BURST_PTR_W'(j)]);
        if (j < int'(burst_level[c]) && !burst.job_end) begin
          ring_ok[c] &= ring_index_q[c][slot] == '0 && ring_addr_q[c][slot] == burst.addr &&
              ring_ctx_q[c][slot] == burst.ctx &&
              ring_index_q[c][slot+BEAT_PTR_W'(burst.last_beat)] == burst.last_beat;
          slot  = slot + BEAT_PTR_W'(burst.last_beat) + 1'b1;
          total = total + (BEAT_LEVEL_W + 4)'(burst.last_beat) + 1'b1;
        end
      end

      // the open burst
      if (open_count[c] != '0) begin
        ring_ok[c] &= pack_live && ring_index_q[c][slot] == '0 &&
            ring_addr_q[c][slot] == open_addr[c] && ring_ctx_q[c][slot] == pack_ctx &&
            ring_index_q[c][slot+BEAT_PTR_W'(open_count[c])-1'b1] ==
            BURST_LEN_W'(open_count[c] - 1'b1);
        total = total + (BEAT_LEVEL_W + 4)'(open_count[c]);
      end
      ring_ok[c] &= total == (BEAT_LEVEL_W + 4)'(ring_level[c]);
    end
  end

  // write order, staged beat and W register against the issued bursts
  logic order_ok;
  logic [LEN_PTR_W-1:0] w_span;

  assign w_span = order_write_q - len_read_q;

  always_comb begin
    logic [LEN_PTR_W-1:0] entry;
    logic [BEAT_OFFSET_W-1:0] offset;
    order_t order;
    offset = '0;
    order_ok = aw_pending == (m_axi_awvalid && !aw_held_q) &&
        (!aw_pending || len_write_q + 1'b1 == order_write_q) &&
        order_level == ORDER_LEVEL_W'(order_write_q - fetch_entry) &&
        LEN_PTR_W'(fetch_entry - len_read_q) <= w_span &&
        order_read + ORDER_PTR_W'(order_level) == order_write &&
        order_level <= ORDER_LEVEL_W'(WRITES_MAX) && fetch_beat == fetch_index &&
        beat_q < AXI_LEN_W'(AXI_BURST_MAX);
    for (int j = 0; j < LEN_DEPTH; j++) begin
      entry = len_read_q + LEN_PTR_W'(j);
      if (LEN_PTR_W'(j) < w_span && kind_q[entry] == WRITE_RECORD) begin
        order_ok &= entry_last[entry] == '0;
      end
      if (LEN_PTR_W'(j) < w_span && kind_q[entry] != WRITE_RECORD) begin
        offset = addr_q[entry][BEAT_OFFSET_W-1:0];
        if (aw_pending && entry == len_write_q) begin
          offset = m_axi_awaddr[BEAT_OFFSET_W-1:0];
        end
        order_ok &= kind_q[entry] != write_kind_e'(3) && offset == '0;
      end
    end
    for (int j = 0; j < WRITES_MAX; j++) begin
      entry = fetch_entry + LEN_PTR_W'(j);
      order = order_t'(order_slots[order_read+ORDER_PTR_W'(j)]);
      if (j < int'(order_level)) begin
        order_ok &= order.kind == kind_q[entry] && order.last_beat == entry_last[entry];
      end
    end
    if (order_level != '0) begin
      order_ok &= fetch_index <= entry_last[fetch_entry];
    end else begin
      order_ok &= fetch_index == '0;
    end
    if (stage_valid) begin
      order_ok &= stage_entry != order_write_q && !(aw_pending && stage_entry == len_write_q) &&
          stage_kind == kind_q[stage_entry] && stage_index <= entry_last[stage_entry] &&
          stage_last == (stage_index == entry_last[stage_entry]);
      if (stage_kind != WRITE_RECORD) begin
        order_ok &= read_beat[stage_kind==WRITE_CW1].first <= read_beat[stage_kind==WRITE_CW1].last;
      end
    end
    if (m_axi_wvalid) begin
      order_ok &= w_span != '0 && !(aw_pending && len_read_q == len_write_q) &&
          BURST_LEN_W'(beat_q) <= entry_last[len_read_q] &&
          m_axi_wlast == (BURST_LEN_W'(beat_q) == entry_last[len_read_q]);
      if (kind_q[len_read_q] != WRITE_RECORD) begin
        order_ok &= m_axi_wstrb != '0 &&
            ((m_axi_wstrb >> strobe_first) & ((m_axi_wstrb >> strobe_first) + 1'b1)) == '0;
      end
    end
  end

  // responses, waiting records and done pulses
  logic response_ok;
  logic [LEN_PTR_W-1:0] b_span;
  logic record_clear;

  assign b_span = order_write_q - response_read_q;

  always_comb begin
    logic [LEN_PTR_W-1:0] entry;
    write_tag_t tag;
    logic [COUNT_W-1:0] number;
    logic [LEN_PTR_W-1:0] distance;
    waiting_t waiting;
    response_ok = tag_level == ORDER_LEVEL_W'(b_span) &&
        tag_read + ORDER_PTR_W'(tag_level) == tag_write &&
        tag_level <= ORDER_LEVEL_W'(WRITES_MAX) &&
        LEN_PTR_W'(len_read_q - response_read_q) <= b_span && w_span <= b_span &&
        issue_count == issued_q && response_count == b_count_q &&
        issued_q - b_count_q == COUNT_W'(b_span);
    record_clear = 1'b1;
    for (int j = 0; j < WRITES_MAX; j++) begin
      entry = response_read_q + LEN_PTR_W'(j);
      tag = write_tag_t'(tag_slots[tag_read+ORDER_PTR_W'(j)]);
      distance = order_write_q - entry;
      number = issued_q - COUNT_W'(distance);
      waiting = waiting_t'(slot_state[ctx_q[entry]]);
      if (LEN_PTR_W'(j) < b_span) begin
        response_ok &= tag.record == (kind_q[entry] == WRITE_RECORD) && tag.ctx == ctx_q[entry];
        if (kind_q[entry] == WRITE_RECORD) begin
          response_ok &= recorded_q[ctx_q[entry]] && record_entry_q[ctx_q[entry]] == entry;
        end else begin
          response_ok &= started_q[ctx_q[entry]] && !recorded_q[ctx_q[entry]];
          if (slot_full[ctx_q[entry]]) begin
            response_ok &= !slot_acked[ctx_q[entry]] &&
                waiting.target - number - 1'b1 < COUNT_W'(WRITES_MAX);
          end
          if (ctx_q[entry] == record_ctx) begin
            record_clear = 1'b0;
          end
        end
      end
    end
    for (int x = 0; x < NUM_CTX; x++) begin
      waiting = waiting_t'(slot_state[x]);
      if (recorded_q[x] && !(wr_cfg_done_valid && done_ctx == ctx_t'(x))) begin
        response_ok &= LEN_PTR_W'(record_entry_q[x] - response_read_q) < b_span &&
            kind_q[record_entry_q[x]] == WRITE_RECORD && ctx_q[record_entry_q[x]] == ctx_t'(x);
      end
      if (slot_full[x] && !slot_acked[x]) begin
        response_ok &= issued_q - waiting.target <= COUNT_W'(WRITES_MAX);
      end
    end
    if (wr_cfg_done_valid) begin
      response_ok &= recorded_q[done_ctx] && response_read_q == record_entry_q[done_ctx] + 1'b1;
    end
    if (head_valid) begin
      response_ok &= slot_full[head_ctx];
    end
  end

  // job ends in the burst FIFOs and the job-end FIFO
  logic token_ok;

  always_comb begin
    logic [JOB_LEVEL_W-1:0] rank;
    logic [NUM_CTX-1:0] queued;
    burst_t burst;
    burst_t later;
    job_end_t job;
    burst = '0;
    later = '0;
    job = '0;
    token_ok = job_read + JOB_PTR_W'(job_level) == job_write &&
        job_level <= JOB_LEVEL_W'(JOB_FIFO_DEPTH);
    queued = '0;
    for (int j = 0; j < JOB_FIFO_DEPTH; j++) begin
      job = job_end_t'(job_slots[job_read+JOB_PTR_W'(j)]);
      if (j < int'(job_level)) begin
        token_ok &= ended_q[job.ctx] && !slot_full[job.ctx] && !recorded_q[job.ctx];
        queued[job.ctx] = 1'b1;
      end
    end
    for (int x = 0; x < NUM_CTX; x++) begin
      if (ended_q[x] && !slot_full[x] && !recorded_q[x]) begin
        token_ok &= queued[x];
      end
    end
    for (int c = 0; c < 2; c++) begin
      rank = '0;
      for (int j = 0; j < BURST_FIFO_DEPTH; j++) begin
        burst = (c == 1) ? burst_t'(burst_slots1[burst_read[c]+BURST_PTR_W'(j)]) :
            burst_t'(burst_slots0[burst_read[c]+BURST_PTR_W'(j)]);
        job = job_end_t'(job_slots[job_read+JOB_PTR_W'(rank)]);
        if (j < int'(burst_level[c])) begin
          token_ok &= started_q[burst.ctx] && !slot_full[burst.ctx] && !recorded_q[burst.ctx];
          if (burst.job_end) begin
            token_ok &= rank < job_level && job.ctx == burst.ctx;
            rank = rank + 1'b1;
            for (int k = j + 1; k < BURST_FIFO_DEPTH; k++) begin
              later = (c == 1) ? burst_t'(burst_slots1[burst_read[c]+BURST_PTR_W'(k)]) :
                  burst_t'(burst_slots0[burst_read[c]+BURST_PTR_W'(k)]);
              if (k < int'(burst_level[c])) begin
                token_ok &= later.ctx != burst.ctx;
              end
            end
          end
        end
      end
      token_ok &= rank == job_level;
    end
  end

  // every beat of a stream starts where the one before it ended
  logic [1:0] stream_ok;

  always_comb begin
    for (int c = 0; c < 2; c++) begin
      addr_t next[NUM_CTX];
      logic [BEAT_PTR_W-1:0] slot;
      beat_t beat;
      ctx_t x;
      slot = '0;
      beat = '0;
      x = '0;
      stream_ok[c] = 1'b1;
      for (int k = 0; k < NUM_CTX; k++) begin
        next[k] = ((c == 1) ? cfg_all_job[k].llr_base1 : cfg_all_job[k].llr_base0) +
            addr_t'(out_bytes_q[k][c]);
      end
      if (m_axi_wvalid && kind_q[len_read_q] == write_kind_e'(c)) begin
        x = ctx_q[len_read_q];
        stream_ok[c] &= {entry_beat[len_read_q] + beat_addr_t'(BURST_LEN_W'(beat_q)),
            BEAT_OFFSET_W'(strobe_first)} == next[x];
        next[x] = next[x] + addr_t'(strobe_count);
      end
      if (stage_valid && stage_kind == write_kind_e'(c)) begin
        x = ctx_q[stage_entry];
        stream_ok[c] &= {entry_beat[stage_entry] + beat_addr_t'(stage_index),
            read_beat[c].first} == next[x];
        next[x] = {entry_beat[stage_entry] + beat_addr_t'(stage_index), read_beat[c].last} + 1'b1;
      end
      for (int i = 0; i < BEAT_DEPTH; i++) begin
        slot = ring_read[c] + BEAT_PTR_W'(i);
        beat = (c == 1) ? beat_t'(ring1[slot]) : beat_t'(ring0[slot]);
        x = ring_ctx_q[c][slot];
        if (i < int'(ring_level[c])) begin
          stream_ok[c] &= {ring_addr_q[c][slot], beat.first} == next[x];
          next[x] = {ring_addr_q[c][slot], beat.last} + 1'b1;
        end
      end
      for (int k = 0; k < NUM_CTX; k++) begin
        stream_ok[c] &= next[k] == ((c == 1) ? cfg_all_job[k].llr_base1 :
            cfg_all_job[k].llr_base0) + addr_t'(packed_bytes_q[k][c]);
      end
    end
  end

  /* verilator lint_on UNUSEDSIGNAL */

  // state lemmas
  a_input_state :
  assert property (@(posedge clk) disable iff (!rst_n) input_ok)
  else $error("aly_wr: input register or step state inconsistent");

  a_packer_state :
  assert property (@(posedge clk) disable iff (!rst_n) &packer_ok)
  else $error("aly_wr: packer fill state inconsistent");

  a_job_state :
  assert property (@(posedge clk) disable iff (!rst_n) &job_ok)
  else $error("aly_wr: job byte counts disagree with the packer or the job table");

  a_ring_state :
  assert property (@(posedge clk) disable iff (!rst_n) &ring_ok)
  else $error("aly_wr: beat buffer disagrees with the bursts that cover it");

  a_order_state :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("aly_wr: write order or W register disagrees with the issued bursts");

  a_response_state :
  assert property (@(posedge clk) disable iff (!rst_n) response_ok)
  else $error("aly_wr: response tags or waiting records inconsistent");

  a_token_state :
  assert property (@(posedge clk) disable iff (!rst_n) token_ok)
  else $error("aly_wr: job ends in the burst FIFOs disagree with the job-end FIFO");

  a_stream_state :
  assert property (@(posedge clk) disable iff (!rst_n) &stream_ok)
  else $error("aly_wr: beats in flight do not continue their streams");

  // A record is issued only after the responses of all its job's LLR writes,
  // and no LLR write of the job follows it.
  a_record_after_b :
  assert property (@(posedge clk) disable iff (!rst_n) !record_go || record_clear)
  else $error("aly_wr: record issued with an LLR write of its job outstanding");

  a_record_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(order_push && order_kind != WRITE_RECORD) || !recorded_q[order_ctx])
  else $error("aly_wr: LLR write issued after its job's record");

endmodule
