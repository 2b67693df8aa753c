// LLR write unit

module aly_wr
  import aly_pkg::*;
  import aly_wr_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       gate_open,
    output logic                       busy,
    input  job_t      [   NUM_CTX-1:0] cfg_all_job,
    input  addr_t                      cfg_wr_comp_base,
    input  logic      [RING_IDX_W-1:0] cfg_wr_comp_slot,
    input  logic                       llr_wr_valid,
    output logic                       llr_wr_ready,
    input  llr_item_t                  llr_wr_item,
    output logic      [  AXI_ID_W-1:0] m_axi_awid,
    output addr_t                      m_axi_awaddr,
    output logic      [ AXI_LEN_W-1:0] m_axi_awlen,
    output logic      [           2:0] m_axi_awsize,
    output logic      [           1:0] m_axi_awburst,
    output logic                       m_axi_awlock,
    output logic      [           3:0] m_axi_awcache,
    output logic      [           2:0] m_axi_awprot,
    output logic      [           3:0] m_axi_awqos,
    output logic                       m_axi_awvalid,
    input  logic                       m_axi_awready,
    output logic      [AXI_DATA_W-1:0] m_axi_wdata,
    output logic      [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                       m_axi_wlast,
    output logic                       m_axi_wvalid,
    input  logic                       m_axi_wready,
    input  logic      [  AXI_ID_W-1:0] m_axi_bid,
    input  logic      [           1:0] m_axi_bresp,
    input  logic                       m_axi_bvalid,
    output logic                       m_axi_bready,
    output logic                       wr_cfg_done_valid,
    output done_t                      wr_cfg_done
);

  logic skid_demap_valid;
  logic skid_demap_ready;
  llr_item_t skid_demap_item;
  logic skid_open;
  logic busy_next;
  logic demap_pack_valid;
  logic demap_pack_ready;
  demap_t demap_pack_item;

  logic step_q;
  logic room;
  logic go;
  logic final_step;
  logic append;
  logic flush;
  logic job_end;
  logic switch_step;
  ctx_t pack_ctx_q;
  logic pack_live_q;
  cw_state_t [1:0] pack_state;
  cw_state_t [1:0] load_state;
  cw_state_t [NUM_CTX-1:0][1:0] table_q;
  logic [NUM_CTX-1:0] table_open_q;

  logic [1:0] pack_space;
  byte_count_t [1:0] pack_byte_count;
  logic [1:0] pack_holding;
  logic [1:0] pack_burst_valid;
  burst_t [1:0] pack_burst;
  logic [1:0] burst_fifo_ready;
  logic [1:0] pack_issue_burst_valid;
  logic [1:0] pack_issue_burst_ready;
  burst_t [1:0] pack_issue_burst;
  logic [1:0][$clog2(BURST_FIFO_DEPTH+1)-1:0] burst_fifo_count;
  job_end_t job_fifo_in;
  logic job_fifo_ready;
  logic pack_issue_job_valid;
  logic pack_issue_job_ready;
  job_end_t pack_issue_job;
  logic [$clog2(JOB_FIFO_DEPTH+1)-1:0] job_fifo_count;

  logic issue_wdata_order_valid;
  write_kind_e issue_wdata_order_kind;
  logic [BURST_LEN_W-1:0] issue_wdata_order_last_beat;
  logic issue_wdata_record_valid;
  logic issue_wdata_record_ready;
  record_t issue_wdata_record;
  logic [1:0] wdata_pack_read;
  beat_t [1:0] pack_wdata_beat;
  logic issue_busy;
  logic wdata_busy;

  // The input ready is a flop, so it may rise only while the unit keeps its
  // gate open through the next edge: an offered item or busy does that.
  assign skid_open = gate_open && (llr_wr_valid || busy);

  aly_skid #(
      .WIDTH($bits(llr_item_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_open  (skid_open),
      .in_valid (llr_wr_valid),
      .in_ready (llr_wr_ready),
      .in_data  (llr_wr_item),
      .out_valid(skid_demap_valid),
      .out_ready(skid_demap_ready),
      .out_data (skid_demap_item)
  );

  aly_wr_demap #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_demap (
      .clk             (clk),
      .rst_n           (rst_n),
      .gate_open       (gate_open),
      .cfg_all_job     (cfg_all_job),
      .llr_wr_valid    (skid_demap_valid),
      .llr_wr_ready    (skid_demap_ready),
      .llr_wr_item     (skid_demap_item),
      .demap_pack_valid(demap_pack_valid),
      .demap_pack_ready(demap_pack_ready),
      .demap_pack_item (demap_pack_item)
  );

  // An item of another job first takes a step to swap the packers' state.
  // The input changes job only after a flush, so nothing is left half
  // written when the state is put away.
  assign switch_step = demap_pack_valid && (!pack_live_q || demap_pack_item.ctx != pack_ctx_q);

  always_comb begin
    if (table_open_q[demap_pack_item.ctx]) begin
      load_state = table_q[demap_pack_item.ctx];
    end else begin
      load_state[0].addr = cfg_all_job[demap_pack_item.ctx].llr_base0[AXI_ADDR_W-1:BEAT_OFFSET_W];
      load_state[1].addr = cfg_all_job[demap_pack_item.ctx].llr_base1[AXI_ADDR_W-1:BEAT_OFFSET_W];
      for (int c = 0; c < 2; c++) begin
        load_state[c].fill  = '0;
        load_state[c].count = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_ctx_q   <= '0;
      pack_live_q  <= 1'b0;
      table_open_q <= '0;
    end else begin
      if (switch_step) begin
        pack_ctx_q  <= demap_pack_item.ctx;
        pack_live_q <= 1'b1;
        if (pack_live_q) begin
          table_open_q[pack_ctx_q] <= 1'b1;
        end
      end else if (job_end) begin
        pack_live_q <= 1'b0;
        table_open_q[pack_ctx_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (switch_step && pack_live_q) begin
      table_q[pack_ctx_q] <= pack_state;
    end
  end

  // Each step may write one beat and close one burst per codeword, so a
  // symbol end takes a second step to flush, and a marker flushes and then
  // queues the job end.
  assign room = &pack_space && &burst_fifo_ready && job_fifo_ready;
  assign go = demap_pack_valid && room && !switch_step;
  assign final_step = step_q || (!demap_pack_item.marker && !demap_pack_item.symbol_last);
  assign demap_pack_ready = go && final_step;
  assign append = go && !step_q && !demap_pack_item.marker;
  assign flush = go && (step_q ? !demap_pack_item.marker : demap_pack_item.marker);
  assign job_end = go && step_q && demap_pack_item.marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= 1'b0;
    end else if (go) begin
      step_q <= !final_step;
    end
  end

  // pack each codeword
  aly_wr_packer #(
      .IN_BYTES(CW0_BYTES_MAX)
  ) u_packer0 (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (switch_step),
      .load_state  (load_state[0]),
      .state       (pack_state[0]),
      .job_ctx     (demap_pack_item.ctx),
      .append      (append),
      .append_count(demap_pack_item.count0),
      .append_bytes(demap_pack_item.bytes0),
      .flush       (flush),
      .job_end     (job_end),
      .space       (pack_space[0]),
      .byte_count  (pack_byte_count[0]),
      .holding     (pack_holding[0]),
      .burst_valid (pack_burst_valid[0]),
      .burst       (pack_burst[0]),
      .read_enable (wdata_pack_read[0]),
      .read_beat   (pack_wdata_beat[0])
  );

  aly_wr_packer #(
      .IN_BYTES(CW1_BYTES_MAX)
  ) u_packer1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .load        (switch_step),
      .load_state  (load_state[1]),
      .state       (pack_state[1]),
      .job_ctx     (demap_pack_item.ctx),
      .append      (append),
      .append_count(demap_pack_item.count1),
      .append_bytes(demap_pack_item.bytes1),
      .flush       (flush),
      .job_end     (job_end),
      .space       (pack_space[1]),
      .byte_count  (pack_byte_count[1]),
      .holding     (pack_holding[1]),
      .burst_valid (pack_burst_valid[1]),
      .burst       (pack_burst[1]),
      .read_enable (wdata_pack_read[1]),
      .read_beat   (pack_wdata_beat[1])
  );

  // queue closed bursts and job ends
  for (genvar c = 0; c < 2; c++) begin : g_burst_fifo
    aly_fifo #(
        .WIDTH($bits(burst_t)),
        .DEPTH(BURST_FIFO_DEPTH)
    ) u_burst_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (pack_burst_valid[c]),
        .in_ready (burst_fifo_ready[c]),
        .in_data  (pack_burst[c]),
        .out_valid(pack_issue_burst_valid[c]),
        .out_ready(pack_issue_burst_ready[c]),
        .out_data (pack_issue_burst[c]),
        .count    (burst_fifo_count[c])
    );
  end

  always_comb begin
    job_fifo_in.ctx = demap_pack_item.ctx;
    job_fifo_in.status = demap_pack_item.status;
    job_fifo_in.field = demap_pack_item.field;
    job_fifo_in.bytes0 = pack_byte_count[0];
    job_fifo_in.bytes1 = pack_byte_count[1];
  end

  aly_fifo #(
      .WIDTH($bits(job_end_t)),
      .DEPTH(JOB_FIFO_DEPTH)
  ) u_job_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (job_end),
      .in_ready (job_fifo_ready),
      .in_data  (job_fifo_in),
      .out_valid(pack_issue_job_valid),
      .out_ready(pack_issue_job_ready),
      .out_data (pack_issue_job),
      .count    (job_fifo_count)
  );

  aly_wr_issue u_issue (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cfg_all_job                (cfg_all_job),
      .cfg_wr_comp_base           (cfg_wr_comp_base),
      .cfg_wr_comp_slot           (cfg_wr_comp_slot),
      .pack_issue_burst_valid     (pack_issue_burst_valid),
      .pack_issue_burst_ready     (pack_issue_burst_ready),
      .pack_issue_burst           (pack_issue_burst),
      .pack_issue_job_valid       (pack_issue_job_valid),
      .pack_issue_job_ready       (pack_issue_job_ready),
      .pack_issue_job             (pack_issue_job),
      .issue_wdata_order_valid    (issue_wdata_order_valid),
      .issue_wdata_order_kind     (issue_wdata_order_kind),
      .issue_wdata_order_last_beat(issue_wdata_order_last_beat),
      .issue_wdata_record_valid   (issue_wdata_record_valid),
      .issue_wdata_record_ready   (issue_wdata_record_ready),
      .issue_wdata_record         (issue_wdata_record),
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
      .wr_cfg_done_valid          (wr_cfg_done_valid),
      .wr_cfg_done                (wr_cfg_done),
      .busy                       (issue_busy)
  );

  aly_wr_wdata u_wdata (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .cfg_all_job                (cfg_all_job),
      .issue_wdata_order_valid    (issue_wdata_order_valid),
      .issue_wdata_order_kind     (issue_wdata_order_kind),
      .issue_wdata_order_last_beat(issue_wdata_order_last_beat),
      .issue_wdata_record_valid   (issue_wdata_record_valid),
      .issue_wdata_record_ready   (issue_wdata_record_ready),
      .issue_wdata_record         (issue_wdata_record),
      .wdata_pack_read            (wdata_pack_read),
      .pack_wdata_beat            (pack_wdata_beat),
      .m_axi_wdata                (m_axi_wdata),
      .m_axi_wstrb                (m_axi_wstrb),
      .m_axi_wlast                (m_axi_wlast),
      .m_axi_wvalid               (m_axi_wvalid),
      .m_axi_wready               (m_axi_wready),
      .busy                       (wdata_busy)
  );

  // Register busy. An offered item sets it too, so it covers the cycle in
  // which a taken item is not yet counted.
  assign busy_next = llr_wr_valid || skid_demap_valid || demap_pack_valid || |pack_holding ||
      burst_fifo_count[0] != '0 || burst_fifo_count[1] != '0 || job_fifo_count != '0 ||
      issue_busy || wdata_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (busy_next != busy) begin
      busy <= busy_next;
    end
  end

endmodule
