// LLR write order proof harness

module aly_wr_order_formal
  import aly_pkg::*;
  import aly_wr_pkg::*;
#(
    parameter  int unsigned NUM_LAYERS     = 2,
    parameter  bit          CHECK_WRITES   = 1'b1,
    parameter  bit          CHECK_COMPLETE = 1'b1,
    localparam int unsigned STREAM_W       = 12,
    localparam int unsigned MODEL_W        = 5
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       gate_open,
    input job_t      [   NUM_CTX-1:0] cfg_all_job,
    input addr_t                      cfg_wr_comp_base,
    input logic      [RING_IDX_W-1:0] cfg_wr_comp_slot,
    input logic                       llr_wr_valid,
    input llr_item_t                  llr_wr_item,
    input logic                       m_axi_awready,
    input logic                       m_axi_wready,
    input logic      [  AXI_ID_W-1:0] m_axi_bid,
    input logic      [           1:0] m_axi_bresp,
    input logic                       m_axi_bvalid,
    input ctx_t                       track_ctx,
    input logic                       track_cw,
    input logic      [  STREAM_W-1:0] track_byte
);

  localparam int unsigned MODEL_DEPTH = 2 ** MODEL_W;

  logic busy;
  logic llr_wr_ready;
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
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_bready;
  logic wr_cfg_done_valid;
  done_t wr_cfg_done;

  aly_wr #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .gate_open        (gate_open),
      .busy             (busy),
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

  // start from one reset and keep the tracked byte and the tables fixed
  logic first_q = 1'b1;
  job_t [NUM_CTX-1:0] job_q;
  addr_t comp_base_q;
  ctx_t track_ctx_q;
  logic track_cw_q;
  logic [STREAM_W-1:0] track_byte_q;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    job_q <= cfg_all_job;
    comp_base_q <= cfg_wr_comp_base;
    track_ctx_q <= track_ctx;
    track_cw_q <= track_cw;
    track_byte_q <= track_byte;
  end

  always_comb begin
    assume (first_q != rst_n);
    if (!first_q) begin
      assume (cfg_all_job == job_q);
      assume (cfg_wr_comp_base == comp_base_q);
      assume (track_ctx == track_ctx_q && track_cw == track_cw_q && track_byte == track_byte_q);
    end
    assume (track_byte != '1);
  end

  // Keep the tracked job's streams apart from every other write. The guard
  // on bits 29 to 13 stops a stream or the record ring carrying into them
  // within the proof depth.
  always_comb begin
    for (int unsigned k = 0; k < NUM_CTX; k++) begin
      assume (cfg_all_job[k].llr_base0[BEAT_OFFSET_W-1:0] == '0);
      assume (cfg_all_job[k].llr_base1[BEAT_OFFSET_W-1:0] == '0);
      assume (cfg_all_job[k].llr_base0[29:13] != '1 && cfg_all_job[k].llr_base1[29:13] != '1);
      if (ctx_t'(k) == track_ctx) begin
        assume (cfg_all_job[k].llr_base0[31:30] == 2'b10);
        assume (cfg_all_job[k].llr_base1[31:30] == 2'b11);
        assume (cfg_all_job[k].layers >= 1 && cfg_all_job[k].layers <= NUM_LAYERS);
        assume (!cfg_all_job[k].two_cw || cfg_all_job[k].layers >= 2);
      end else begin
        assume (!cfg_all_job[k].llr_base0[31] && !cfg_all_job[k].llr_base1[31]);
      end
    end
    assume (!cfg_wr_comp_base[31] && cfg_wr_comp_base[29:13] != '1);
  end

  // follow the input jobs
  logic take;
  logic in_hold_q;
  llr_item_t in_item_q;
  logic job_open_q;
  ctx_t job_ctx_q;
  logic track_ended_q;

  assign take = llr_wr_valid && llr_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_hold_q <= 1'b0;
      job_open_q <= 1'b0;
      track_ended_q <= 1'b0;
    end else begin
      in_hold_q <= llr_wr_valid && !llr_wr_ready;
      if (take) begin
        job_open_q <= !llr_wr_item.hdr.marker && !llr_wr_item.hdr.symbol_last;
      end
      if (take && llr_wr_item.hdr.marker && llr_wr_item.hdr.ctx == track_ctx) begin
        track_ended_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    in_item_q <= llr_wr_item;
    if (take) begin
      job_ctx_q <= llr_wr_item.hdr.ctx;
    end
  end

  // Offer a held item unchanged, change the context only after a symbol end
  // or a marker and use the tracked context for one job only.
  always_comb begin
    if (in_hold_q) begin
      assume (llr_wr_valid && llr_wr_item == in_item_q);
    end
    if (llr_wr_valid && job_open_q) begin
      assume (llr_wr_item.hdr.ctx == job_ctx_q);
    end
    if (llr_wr_valid && track_ended_q) begin
      assume (llr_wr_item.hdr.ctx != track_ctx);
    end
  end

  // demap the tracked codeword
  job_t track_job;
  logic [LAYER_COUNT_W-1:0] layers_first;
  logic [LAYER_COUNT_W-1:0] layer_base;
  logic [LAYER_COUNT_W-1:0] layer_count;
  logic [3:0] qm;
  logic [4:0] re_bytes;
  logic [STREAM_W-1:0] stream_q;
  logic track_in;
  logic next_in;
  logic [4:0] track_offset;
  logic [4:0] bit_index;
  logic [LAYER_COUNT_W-1:0] layer_index;
  logic track_entered_q;
  logic next_entered_q;
  llr_t track_value_q;

  assign track_job = cfg_all_job[track_ctx];
  assign layers_first = track_job.two_cw ? track_job.layers / 2 : track_job.layers;
  assign layer_base = track_cw ? layers_first : '0;
  assign layer_count = track_cw ? (track_job.two_cw ? track_job.layers - layers_first : '0) :
      layers_first;
  assign qm = 4'd2 * (4'(track_cw ? track_job.mod1 : track_job.mod0) + 4'd1);
  assign re_bytes = 5'(layer_count) * 5'(qm);

  assign track_in = take && !llr_wr_item.hdr.marker && llr_wr_item.hdr.ctx == track_ctx &&
      track_byte >= stream_q && track_byte < stream_q + STREAM_W'(re_bytes);
  assign next_in = take && !llr_wr_item.hdr.marker && llr_wr_item.hdr.ctx == track_ctx &&
      track_byte + 1'b1 >= stream_q && track_byte + 1'b1 < stream_q + STREAM_W'(re_bytes);
  assign track_offset = 5'(track_byte - stream_q);
  assign layer_index = layer_base + LAYER_COUNT_W'(track_offset >= 5'(qm));
  assign bit_index = (track_offset >= 5'(qm)) ? track_offset - 5'(qm) : track_offset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stream_q <= '0;
      track_entered_q <= 1'b0;
      next_entered_q <= 1'b0;
    end else begin
      if (take && !llr_wr_item.hdr.marker && llr_wr_item.hdr.ctx == track_ctx) begin
        stream_q <= stream_q + STREAM_W'(re_bytes);
      end
      if (track_in) begin
        track_entered_q <= 1'b1;
      end
      if (next_in) begin
        next_entered_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (track_in) begin
      track_value_q <= llr_wr_item.llr[layer_index[LAYER_W-1:0]][bit_index[2:0]];
    end
  end

  // addresses of the tracked byte and the byte after it
  addr_t track_addr;
  addr_t next_addr;

  assign track_addr = (track_cw ? track_job.llr_base1 : track_job.llr_base0) + addr_t'(track_byte);
  assign next_addr  = track_addr + 1'b1;

  // Note for each burst, as its address is first presented, where the two
  // bytes fall in it.
  typedef struct packed {
    logic track_hit;
    logic [BURST_LEN_W-1:0] track_beat;
    logic next_hit;
    logic [BURST_LEN_W-1:0] next_beat;
    logic [BURST_LEN_W-1:0] last_beat;
  } burst_note_t;

  logic aw_free_q;
  logic aw_new;
  beat_addr_t aw_beat;
  beat_addr_t track_distance;
  beat_addr_t next_distance;
  burst_note_t note_in;
  burst_note_t [MODEL_DEPTH-1:0] note_q;
  logic [MODEL_W-1:0] note_head_q;
  logic [MODEL_W-1:0] note_tail_q;
  logic [MODEL_W:0] note_count_q;
  burst_note_t note;

  assign aw_new = m_axi_awvalid && aw_free_q;
  assign aw_beat = m_axi_awaddr[AXI_ADDR_W-1:BEAT_OFFSET_W];
  assign track_distance = track_addr[AXI_ADDR_W-1:BEAT_OFFSET_W] - aw_beat;
  assign next_distance = next_addr[AXI_ADDR_W-1:BEAT_OFFSET_W] - aw_beat;

  always_comb begin
    note_in.track_hit  = track_distance <= beat_addr_t'(m_axi_awlen);
    note_in.track_beat = BURST_LEN_W'(track_distance);
    note_in.next_hit   = next_distance <= beat_addr_t'(m_axi_awlen);
    note_in.next_beat  = BURST_LEN_W'(next_distance);
    note_in.last_beat  = BURST_LEN_W'(m_axi_awlen);
  end

  assign note = note_q[note_head_q];

  // follow the data beats of the oldest burst
  logic w_fire;
  logic [BURST_LEN_W-1:0] w_beat_q;
  logic track_write;
  logic next_write;
  logic [1:0] track_writes_q;

  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign track_write = w_fire && note.track_hit && w_beat_q == note.track_beat &&
      m_axi_wstrb[track_addr[BEAT_OFFSET_W-1:0]];
  assign next_write = w_fire && note.next_hit && w_beat_q == note.next_beat &&
      m_axi_wstrb[next_addr[BEAT_OFFSET_W-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_free_q <= 1'b1;
      note_head_q <= '0;
      note_tail_q <= '0;
      note_count_q <= '0;
      w_beat_q <= '0;
      track_writes_q <= '0;
    end else begin
      aw_free_q <= !m_axi_awvalid || m_axi_awready;
      if (aw_new) begin
        note_tail_q <= note_tail_q + 1'b1;
      end
      if (w_fire && m_axi_wlast) begin
        note_head_q <= note_head_q + 1'b1;
      end
      note_count_q <= note_count_q + (MODEL_W + 1)'(aw_new) - (MODEL_W + 1)'(w_fire && m_axi_wlast);
      if (w_fire) begin
        w_beat_q <= m_axi_wlast ? '0 : w_beat_q + 1'b1;
      end
      if (track_write && track_writes_q != '1) begin
        track_writes_q <= track_writes_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (aw_new) begin
      note_q[note_tail_q] <= note_in;
    end
  end

  // answer only writes whose address and last beat were taken, and hold a
  // response until it is taken
  logic [7:0] aw_taken_q;
  logic [7:0] w_taken_q;
  logic [7:0] b_taken_q;
  logic b_hold_q;
  logic [1:0] bresp_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_taken_q <= '0;
      w_taken_q  <= '0;
      b_taken_q  <= '0;
      b_hold_q   <= 1'b0;
    end else begin
      aw_taken_q <= aw_taken_q + 8'(m_axi_awvalid && m_axi_awready);
      w_taken_q  <= w_taken_q + 8'(w_fire && m_axi_wlast);
      b_taken_q  <= b_taken_q + 8'(m_axi_bvalid && m_axi_bready);
      b_hold_q   <= m_axi_bvalid && !m_axi_bready;
    end
  end

  always_ff @(posedge clk) begin
    bresp_q <= m_axi_bresp;
  end

  always_comb begin
    if (m_axi_bvalid) begin
      assume (b_taken_q < aw_taken_q && b_taken_q < w_taken_q);
    end
    if (b_hold_q) begin
      assume (m_axi_bvalid && m_axi_bresp == bresp_q);
    end
  end

  // The per-write checks, the model's own among them, and the completion
  // checks are proved to different depths, because the first need far more
  // solver time per step.

  // every W beat belongs to a burst whose address was presented
  a_model_w_after_aw :
  assert property (@(posedge clk) !CHECK_WRITES || !(rst_n && w_fire) || note_count_q != '0);

  a_model_room :
  assert property (@(posedge clk) !CHECK_WRITES || !rst_n ||
      note_count_q < (MODEL_W + 1)'(MODEL_DEPTH));

  a_model_wlast :
  assert property (@(posedge clk) !CHECK_WRITES || !(rst_n && w_fire) ||
      m_axi_wlast == (w_beat_q == note.last_beat));

  // the tracked byte is written once, after it entered, with its own value
  a_byte_once :
  assert property (@(posedge clk) !(CHECK_WRITES && rst_n && track_write) || track_writes_q == '0);

  a_byte_entered :
  assert property (@(posedge clk) !(CHECK_WRITES && rst_n && track_write) || track_entered_q);

  a_byte_value :
  assert property (@(posedge clk) !(CHECK_WRITES && rst_n && track_write) ||
      m_axi_wdata[track_addr[BEAT_OFFSET_W-1:0]*LLR_W+:LLR_W] == track_value_q);

  // the byte after it is never written first
  a_byte_order :
  assert property (@(posedge clk) !(CHECK_WRITES && rst_n && next_write) ||
      track_writes_q != '0 || track_write);

  a_next_entered :
  assert property (@(posedge clk) !(CHECK_WRITES && rst_n && next_write) || next_entered_q);

  // Nothing is lost: the job's done pulse, and the unit going idle after the
  // job's marker, both find the byte written.
  a_done_written :
  assert property (@(posedge clk) !(CHECK_COMPLETE && rst_n && wr_cfg_done_valid &&
      wr_cfg_done.ctx == track_ctx && track_entered_q) || track_writes_q == 2'd1);

  a_idle_written :
  assert property (@(posedge clk) !(CHECK_COMPLETE && rst_n && !busy && track_ended_q &&
      track_entered_q) || track_writes_q == 2'd1);

  // reachability of the checks
  c_byte_written :
  cover property (@(posedge clk) rst_n && track_write);

  c_next_written :
  cover property (@(posedge clk) rst_n && next_write && !track_write);

  c_done :
  cover property (@(posedge clk) rst_n && wr_cfg_done_valid && wr_cfg_done.ctx == track_ctx &&
      track_entered_q);

  c_idle :
  cover property (@(posedge clk) rst_n && !busy && track_ended_q && track_entered_q);

endmodule
