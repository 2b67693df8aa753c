// Write unit random traffic test

`timescale 1ns / 1ps

module tb_wr_top;
  import aly_pkg::*;
  import aly_wr_pkg::*;

  localparam int unsigned JOBS = 400;
  localparam int unsigned CONTEXTS = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  job_t [NUM_CTX-1:0] cfg_all_job;
  logic [RING_IDX_W-1:0] comp_slot;
  logic llr_wr_valid;
  logic llr_wr_ready;
  llr_item_t llr_wr_item;
  logic busy;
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
  logic m_axi_awready;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic m_axi_wlast;
  logic m_axi_wvalid;
  logic m_axi_wready;
  logic [1:0] m_axi_bresp;
  logic m_axi_bvalid;
  logic m_axi_bready;
  logic done_valid;
  done_t done;

  always #1 clk = !clk;

  aly_wr #(
      .NUM_LAYERS(LAYERS_MAX)
  ) u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .gate_open        (1'b1),
      .busy             (busy),
      .cfg_all_job      (cfg_all_job),
      .cfg_wr_comp_base (32'h4000_0000),
      .cfg_wr_comp_slot (comp_slot),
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
      .m_axi_bid        ('0),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .wr_cfg_done_valid(done_valid),
      .wr_cfg_done      (done)
  );

  // memory with random readies, answering each write after its last beat
  int unsigned bursts_written;
  int unsigned responses;
  int unsigned jobs_done;
  int unsigned jobs_ended[NUM_CTX];
  int unsigned jobs_begun[NUM_CTX];
  logic [SEQ_W-1:0] next_seq;

  always_ff @(posedge clk) begin
    m_axi_awready <= ($urandom % 4) != 0;
    m_axi_wready  <= ($urandom % 3) != 0;
    if (m_axi_wvalid && m_axi_wready && m_axi_wlast) begin
      bursts_written <= bursts_written + 1;
    end
    if (m_axi_bvalid && m_axi_bready) begin
      responses <= responses + 1;
    end
    if (!m_axi_bvalid || m_axi_bready) begin
      m_axi_bvalid <= rst_n && responses + int'(m_axi_bvalid && m_axi_bready) < bursts_written &&
          ($urandom % 2) == 0;
      m_axi_bresp <= (($urandom % 50) == 0) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
    if (done_valid) begin
      comp_slot <= comp_slot + 1'b1;
      jobs_ended[done.ctx] <= jobs_ended[done.ctx] + 1;
      jobs_done <= jobs_done + 1;
      if (jobs_done % 50 == 49) begin
        $display("tb_wr: %0d jobs done", jobs_done + 1);
      end
    end
  end

  // set up a new job in a context
  task automatic start_job(int ctx);
    job_t job;
    job = '0;
    job.layers = layer_count_t'(1 + $urandom % LAYERS_MAX);
    job.two_cw = job.layers >= 2 && ($urandom % 2) == 1;
    job.mod0 = mod_e'($urandom % 4);
    job.mod1 = mod_e'($urandom % 4);
    job.llr_base0 = {2'(ctx), 5'($urandom), 20'($urandom), 5'd0};
    job.llr_base1 = {2'(ctx + 2), 5'($urandom), 20'($urandom), 5'd0};
    job.seq = next_seq;
    job.slot = next_seq[RING_IDX_W-1:0];
    cfg_all_job[ctx] = job;
    next_seq = next_seq + 1'b1;
    jobs_begun[ctx]++;
  endtask

  // offer one item and hold it until taken
  task automatic send(int ctx, logic marker, logic symbol_last);
    @(negedge clk);
    llr_wr_item = '0;
    llr_wr_item.hdr.ctx = ctx_t'(ctx);
    llr_wr_item.hdr.marker = marker;
    llr_wr_item.hdr.symbol_last = symbol_last;
    llr_wr_item.hdr.status = marker && ($urandom % 8) == 0 ? STATUS_ABORTED : STATUS_OK;
    for (int layer = 0; layer < LAYERS_MAX; layer++) begin
      for (int q = 0; q < QM_MAX; q++) begin
        llr_wr_item.llr[layer][q] = llr_t'($urandom);
      end
    end
    llr_wr_valid = 1'b1;

    // Drive and sample at the falling edge, where ready holds the value that
    // the next rising edge takes the item with.
    while (!llr_wr_ready) @(negedge clk);
    @(posedge clk);
    #0.1;
    llr_wr_valid = 1'b0;
    while (($urandom % 3) == 0) @(posedge clk);
  endtask

  // interleave the symbols of two jobs at symbol ends
  int symbols_left[CONTEXTS];
  int started;

  initial begin
    if ($test$plusargs("trace")) begin
      $dumpfile("tb_wr.vcd");
      $dumpvars(0, tb_wr_top);
    end
    llr_wr_valid = 1'b0;
    llr_wr_item = '0;
    cfg_all_job = '0;
    comp_slot = '0;
    next_seq = '0;
    for (int x = 0; x < NUM_CTX; x++) begin
      jobs_ended[x] = 0;
      jobs_begun[x] = 0;
    end
    bursts_written = 0;
    responses = 0;
    jobs_done = 0;
    m_axi_bvalid = 1'b0;
    m_axi_bresp = AXI_RESP_OKAY;
    started = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    for (int c = 0; c < CONTEXTS; c++) begin
      symbols_left[c] = 0;
    end
    while (started < JOBS || symbols_left[0] != 0 || symbols_left[1] != 0) begin
      int c;
      c = $urandom % CONTEXTS;
      if (symbols_left[c] == 0) begin
        if (jobs_begun[c] != jobs_ended[c] || started >= JOBS) begin
          @(posedge clk);
          continue;
        end
        start_job(c);
        started++;
        symbols_left[c] = 1 + $urandom % 3;
      end
      if (($urandom % 40) == 0) begin
        symbols_left[c] = 0;
      end else begin
        int res;
        res = 1 + $urandom % 24;
        for (int k = 0; k < res; k++) begin
          send(c, 1'b0, k == res - 1);
        end
        symbols_left[c]--;
      end
      if (symbols_left[c] == 0) begin
        send(c, 1'b1, 1'b0);
      end
    end
    while (jobs_done < JOBS) @(posedge clk);

    // Send the longest stream the interface allows, 1,467,648 bytes in one
    // codeword. Its byte count passes 2^20, where the checker's job lemma
    // once failed in the full-slot tests of the top level.
    start_job(0);
    cfg_all_job[0].layers = layer_count_t'(LAYERS_MAX);
    cfg_all_job[0].two_cw = 1'b0;
    cfg_all_job[0].mod0   = MOD_256QAM;
    $display("tb_wr: longest stream, %0d symbols of %0d REs", SYMBOLS_MAX, SUBCARRIERS_MAX);
    for (int symbol = 0; symbol < SYMBOLS_MAX; symbol++) begin
      for (int k = 0; k < SUBCARRIERS_MAX; k++) begin
        send(0, 1'b0, k == SUBCARRIERS_MAX - 1);
      end
    end
    send(0, 1'b1, 1'b0);
    while (jobs_done < JOBS + 1) @(posedge clk);

    repeat (20) @(posedge clk);
    $display("tb_wr: PASS, %0d jobs, %0d writes answered", jobs_done, responses);
    $finish;
  end

  initial begin
    #2000000;
    $display("tb_wr: FAIL, timed out with %0d of %0d jobs done", jobs_done, JOBS + 1);
    $fatal(1);
  end

endmodule
