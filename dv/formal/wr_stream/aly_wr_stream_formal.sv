// LLR stream proof harness

module aly_wr_stream_formal
  import aly_pkg::*;
  import aly_wr_pkg::*;
#(
    parameter int unsigned NUM_LAYERS  = 2,
    parameter int unsigned STREAM_LOG2 = 20
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       gate_open,
    input job_t      [   NUM_CTX-1:0] cfg_all_job,
    input addr_t                      cfg_wr_comp_base,
    input logic      [RING_IDX_W-1:0] cfg_wr_comp_slot,
    input logic                       llr_wr_valid,
    input llr_item_t                  llr_wr_free,
    input logic                       m_axi_awready,
    input logic                       m_axi_wready,
    input logic      [  AXI_ID_W-1:0] m_axi_bid,
    input logic      [           1:0] m_axi_bresp,
    input logic                       m_axi_bvalid
);

  logic busy;
  logic llr_wr_ready;
  llr_item_t llr_wr_item;
  job_t [NUM_CTX-1:0] job;

  // Pass only the job fields that order and place writes, and only for the
  // two contexts in use, so that Yosys drops the rest of the table.
  always_comb begin
    job = '0;
    for (int k = 0; k < 2; k++) begin
      job[k].layers = cfg_all_job[k].layers;
      job[k].two_cw = cfg_all_job[k].two_cw;
      job[k].mod0 = cfg_all_job[k].mod0;
      job[k].mod1 = cfg_all_job[k].mod1;
      job[k].llr_base0 = cfg_all_job[k].llr_base0;
      job[k].llr_base1 = cfg_all_job[k].llr_base1;
      job[k].seq = cfg_all_job[k].seq;
    end
  end

  // Two contexts carry the jobs. Wiring the upper context bits to zero, rather
  // than assuming them, lets Yosys drop the state of the other six.
  always_comb begin
    llr_wr_item = llr_wr_free;
    llr_wr_item.hdr.ctx = ctx_t'(llr_wr_free.hdr.ctx[0]);
  end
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
      .cfg_all_job      (job),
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

  // Start from one reset, and load a context's job only while the context
  // is free, from its done pulse to its first item, as aly_cfg does.
  logic first_q = 1'b1;
  job_t [NUM_CTX-1:0] job_q;
  logic [NUM_CTX-1:0] job_valid;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
    job_q   <= job;
  end

  always_comb begin
    assume (first_q != rst_n);
    for (int k = 0; k < NUM_CTX; k++) begin
      if (!first_q && u_wr.u_checker.started_q[k]) begin
        assume (job[k] == job_q[k]);
      end
      job_valid[k] = job[k].llr_base0[BEAT_OFFSET_W-1:0] == '0 && job[k].layers >= 1 &&
          job[k].layers <= NUM_LAYERS &&
          (!job[k].two_cw || job[k].layers >= 2 && job[k].llr_base1[BEAT_OFFSET_W-1:0] == '0);
    end
  end

  // Change the context only after a symbol end or a marker, send nothing of
  // a job between its marker and its done pulse, and keep every stream
  // shorter than 2^STREAM_LOG2 bytes so that no byte count wraps.
  ctx_t in_ctx;
  logic [CW_COUNT_W-1:0] re_bytes[2];

  assign in_ctx = llr_wr_item.hdr.ctx;

  // A job that fails validation sends only its marker. LLR_BASE1 of a
  // one-codeword job can be unaligned.
  always_comb begin
    re_bytes[0] = u_wr.u_checker.job_bytes(job[in_ctx], 1'b0);
    re_bytes[1] = u_wr.u_checker.job_bytes(job[in_ctx], 1'b1);
    if (llr_wr_valid && !llr_wr_item.hdr.marker) begin
      assume (job_valid[in_ctx]);
    end
    if (llr_wr_valid && u_wr.u_checker.in_open_q) begin
      assume (in_ctx == u_wr.u_checker.in_ctx_q);
    end
    if (llr_wr_valid) begin
      assume (!u_wr.u_checker.marker_seen_q[in_ctx]);
    end
    if (llr_wr_valid && !llr_wr_item.hdr.marker) begin
      for (int c = 0; c < 2; c++) begin
        assume (u_wr.u_checker.in_bytes_q[in_ctx][c] + byte_count_t'(re_bytes[c]) <
                byte_count_t'(2 ** STREAM_LOG2));
      end
    end
  end

  // answer only writes whose last data beat has been taken
  always_comb begin
    if (m_axi_bvalid) begin
      assume (u_wr.u_checker.response_read_q != u_wr.u_checker.len_read_q);
    end
  end

  // Check the lemmas and the stream rules in the same step, so that
  // induction assumes them in every earlier step. The checker's own
  // assertions sample one edge later.
  always_comb begin
    if (rst_n) begin
      a_input : assert (u_wr.u_checker.input_ok);
      a_packer : assert (&u_wr.u_checker.packer_ok);
      a_job : assert (&u_wr.u_checker.job_ok);
      a_ring : assert (&u_wr.u_checker.ring_ok);
      a_order : assert (u_wr.u_checker.order_ok);
      a_response : assert (u_wr.u_checker.response_ok);
      a_token : assert (u_wr.u_checker.token_ok);
      a_stream : assert (&u_wr.u_checker.stream_ok);
      a_order_now :
      assert (!(u_wr.u_checker.w_fire && u_wr.u_checker.w_llr) ||
              u_wr.u_checker.w_addr == u_wr.u_checker.w_expected);
      a_entered_now :
      assert (!(u_wr.u_checker.w_fire && u_wr.u_checker.w_llr) ||
              u_wr.u_checker.out_bytes_q[u_wr.u_checker.w_ctx][u_wr.u_checker.w_cw] +
              byte_count_t'(u_wr.u_checker.strobe_count) <=
              u_wr.u_checker.in_bytes_q[u_wr.u_checker.w_ctx][u_wr.u_checker.w_cw]);
      a_complete_now :
      assert (!wr_cfg_done_valid ||
              u_wr.u_checker.out_bytes_q[wr_cfg_done.ctx][0] ==
              u_wr.u_checker.in_bytes_q[wr_cfg_done.ctx][0] &&
              u_wr.u_checker.out_bytes_q[wr_cfg_done.ctx][1] ==
              u_wr.u_checker.in_bytes_q[wr_cfg_done.ctx][1]);
    end
  end

  // reachability of the checks
  c_llr_write :
  cover property (@(posedge clk) rst_n && m_axi_wvalid && m_axi_wready && u_wr.u_checker.w_llr);

  c_done :
  cover property (@(posedge clk) rst_n && wr_cfg_done_valid &&
      u_wr.u_checker.in_bytes_q[wr_cfg_done.ctx][0] != '0);

endmodule
