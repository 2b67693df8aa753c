// Read burst issue and staging buffers

module aly_rd_fetch
  import aly_pkg::*;
#(
    localparam int unsigned BURST_LEN_W = 5,
    localparam int unsigned TAKE_W = 6,
    localparam int unsigned STAGE_DEPTH = 128,
    localparam int unsigned STAGE_PTR_W = $clog2(STAGE_DEPTH),
    localparam int unsigned STAGE_COUNT_W = STAGE_PTR_W + 1,
    localparam int unsigned BURSTS_MAX = 16,
    localparam int unsigned BURST_COUNT_W = $clog2(BURSTS_MAX + 1)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      abort,
    input  logic                      stage_clear,
    // channel cursor
    input  logic                      chan_fetch_valid,
    input  addr_t                     chan_fetch_addr,
    input  logic  [  BURST_LEN_W-1:0] chan_fetch_len,
    input  ctx_t                      chan_fetch_ctx,
    output logic                      fetch_chan_pick,
    // RE cursor
    input  logic                      re_fetch_valid,
    input  addr_t                     re_fetch_addr,
    input  logic  [  BURST_LEN_W-1:0] re_fetch_len,
    input  ctx_t                      re_fetch_ctx,
    input  logic                      re_fetch_paced,
    input  logic  [       TAKE_W-1:0] re_fetch_records,
    output logic                      fetch_re_pick,
    // input credit
    output logic                      rd_cfg_credit_take_valid,
    output logic  [       TAKE_W-1:0] rd_cfg_credit_take_count,
    // AXI4 read address and data
    output logic  [     AXI_ID_W-1:0] m_axi_arid,
    output addr_t                     m_axi_araddr,
    output logic  [    AXI_LEN_W-1:0] m_axi_arlen,
    output logic  [              2:0] m_axi_arsize,
    output logic  [              1:0] m_axi_arburst,
    output logic                      m_axi_arlock,
    output logic  [              3:0] m_axi_arcache,
    output logic  [              2:0] m_axi_arprot,
    output logic  [              3:0] m_axi_arqos,
    output logic                      m_axi_arvalid,
    input  logic                      m_axi_arready,
    input  logic  [     AXI_ID_W-1:0] m_axi_rid,
    input  logic  [   AXI_DATA_W-1:0] m_axi_rdata,
    input  logic  [              1:0] m_axi_rresp,
    input  logic                      m_axi_rlast,
    input  logic                      m_axi_rvalid,
    output logic                      m_axi_rready,
    // staging reads
    output logic                      fetch_chan_avail,
    input  logic                      chan_fetch_read,
    input  logic                      chan_fetch_release,
    output logic  [   AXI_DATA_W-1:0] fetch_chan_data,
    output logic                      fetch_re_avail,
    input  logic                      re_fetch_read,
    input  logic                      re_fetch_release,
    output logic  [   AXI_DATA_W-1:0] fetch_re_data,
    // per-context events
    output logic                      fetch_top_pick_valid,
    output ctx_t                      fetch_top_pick_ctx,
    output logic                      fetch_top_burst_done,
    output logic                      fetch_top_error_valid,
    output ctx_t                      fetch_top_burst_ctx,
    output logic  [BURST_COUNT_W-1:0] fetch_top_outstanding,
    output logic                      busy
);

  localparam int unsigned BURST_INFO_W = 1 + CTX_W;
  localparam logic [3:0] AR_CACHE_MODIFIABLE = 4'b0011;

  typedef struct packed {
    logic to_chan;
    ctx_t ctx;
  } burst_info_t;

  logic ready_q;
  logic ar_valid_q;
  addr_t ar_addr_q;
  logic [AXI_LEN_W-1:0] ar_len_q;
  logic can_pick;
  logic chan_fits;
  logic re_fits;
  logic [BURST_LEN_W-1:0] pick_len;

  burst_info_t pick_info;
  burst_info_t head_info;
  logic burst_push_ready;
  logic burst_head_valid;
  logic [BURST_COUNT_W-1:0] burst_count;
  logic beat_taken;
  logic burst_done;

  logic r_valid_q;
  logic r_to_chan_q;
  logic [AXI_DATA_W-1:0] r_data_q;

  logic [STAGE_COUNT_W-1:0] chan_free_q;
  logic [STAGE_COUNT_W-1:0] re_free_q;
  logic [STAGE_COUNT_W-1:0] chan_avail_q;
  logic [STAGE_COUNT_W-1:0] re_avail_q;
  logic [STAGE_PTR_W-1:0] chan_write_ptr_q;
  logic [STAGE_PTR_W-1:0] re_write_ptr_q;
  logic [STAGE_PTR_W-1:0] chan_read_ptr_q;
  logic [STAGE_PTR_W-1:0] re_read_ptr_q;
  logic chan_write;
  logic re_write;

  // leave reset before any ready rises
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // pick a burst that fits its buffer, channel first
  assign can_pick = ready_q && !abort && !ar_valid_q && burst_push_ready;
  assign chan_fits = chan_fetch_valid && (chan_free_q >= STAGE_COUNT_W'(chan_fetch_len));
  assign re_fits = re_fetch_valid && (re_free_q >= STAGE_COUNT_W'(re_fetch_len));
  assign fetch_chan_pick = can_pick && chan_fits;
  assign fetch_re_pick = can_pick && re_fits && !chan_fits;
  assign pick_len = fetch_chan_pick ? chan_fetch_len : re_fetch_len;
  assign pick_info.to_chan = fetch_chan_pick;
  assign pick_info.ctx = fetch_chan_pick ? chan_fetch_ctx : re_fetch_ctx;

  assign rd_cfg_credit_take_valid = fetch_re_pick && re_fetch_paced;
  assign rd_cfg_credit_take_count = re_fetch_records;

  // read address register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (fetch_chan_pick || fetch_re_pick) begin
      ar_valid_q <= 1'b1;
    end else if (m_axi_arready) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_chan_pick || fetch_re_pick) begin
      ar_addr_q <= fetch_chan_pick ? chan_fetch_addr : re_fetch_addr;
      ar_len_q  <= AXI_LEN_W'(pick_len - 1'b1);
    end
  end

  assign m_axi_arid = AXI_RD_ID;
  assign m_axi_araddr = ar_addr_q;
  assign m_axi_arlen = ar_len_q;
  assign m_axi_arsize = AXI_SIZE_32B;
  assign m_axi_arburst = AXI_BURST_INCR;
  assign m_axi_arlock = 1'b0;
  assign m_axi_arcache = AR_CACHE_MODIFIABLE;
  assign m_axi_arprot = '0;
  assign m_axi_arqos = '0;
  assign m_axi_arvalid = ar_valid_q;

  // bursts in flight, in issue order
  aly_fifo #(
      .WIDTH(BURST_INFO_W),
      .DEPTH(BURSTS_MAX)
  ) u_bursts (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fetch_chan_pick || fetch_re_pick),
      .in_ready (burst_push_ready),
      .in_data  (pick_info),
      .out_valid(burst_head_valid),
      .out_ready(burst_done),
      .out_data (head_info),
      .count    (burst_count)
  );

  // Drive RREADY from its flop alone. The gate closes only while no burst
  // is outstanding, so no beat can arrive while it is closed.
  assign m_axi_rready = ready_q;
  assign beat_taken = m_axi_rvalid && m_axi_rready && burst_head_valid;
  assign burst_done = beat_taken && m_axi_rlast;

  assign fetch_top_pick_valid = fetch_chan_pick || fetch_re_pick;
  assign fetch_top_pick_ctx = pick_info.ctx;
  assign fetch_top_burst_done = burst_done;
  assign fetch_top_error_valid = beat_taken && m_axi_rresp[1];
  assign fetch_top_burst_ctx = head_info.ctx;
  assign fetch_top_outstanding = burst_count;

  // register the beat; an error beat becomes zeros
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= beat_taken && !abort;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_taken && !abort) begin
      r_to_chan_q <= head_info.to_chan;
      r_data_q <= m_axi_rresp[1] ? '0 : m_axi_rdata;
    end
  end

  // Beats that arrive during an abort belong to aborted jobs, so they are
  // dropped here and the buffers are emptied once the bursts have drained.
  assign chan_write = r_valid_q && r_to_chan_q && !abort;
  assign re_write   = r_valid_q && !r_to_chan_q && !abort;

  // staging occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chan_free_q <= STAGE_COUNT_W'(STAGE_DEPTH);
      re_free_q <= STAGE_COUNT_W'(STAGE_DEPTH);
      chan_avail_q <= '0;
      re_avail_q <= '0;
      chan_write_ptr_q <= '0;
      re_write_ptr_q <= '0;
      chan_read_ptr_q <= '0;
      re_read_ptr_q <= '0;
    end else if (stage_clear) begin
      chan_free_q <= STAGE_COUNT_W'(STAGE_DEPTH);
      re_free_q <= STAGE_COUNT_W'(STAGE_DEPTH);
      chan_avail_q <= '0;
      re_avail_q <= '0;
      chan_write_ptr_q <= '0;
      re_write_ptr_q <= '0;
      chan_read_ptr_q <= '0;
      re_read_ptr_q <= '0;
    end else begin
      chan_free_q <= chan_free_q - (fetch_chan_pick ? STAGE_COUNT_W'(pick_len) : '0)
          + STAGE_COUNT_W'(chan_fetch_release);
      re_free_q <= re_free_q - (fetch_re_pick ? STAGE_COUNT_W'(pick_len) : '0)
          + STAGE_COUNT_W'(re_fetch_release);
      chan_avail_q <= chan_avail_q + STAGE_COUNT_W'(chan_write)
          - STAGE_COUNT_W'(chan_fetch_release);
      re_avail_q <= re_avail_q + STAGE_COUNT_W'(re_write) - STAGE_COUNT_W'(re_fetch_release);
      if (chan_write) begin
        chan_write_ptr_q <= chan_write_ptr_q + 1'b1;
      end
      if (re_write) begin
        re_write_ptr_q <= re_write_ptr_q + 1'b1;
      end
      if (chan_fetch_release) begin
        chan_read_ptr_q <= chan_read_ptr_q + 1'b1;
      end
      if (re_fetch_release) begin
        re_read_ptr_q <= re_read_ptr_q + 1'b1;
      end
    end
  end

  // one buffer per stream so that each can stall alone
  aly_ram_1r1w #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_chan_stage (
      .clk         (clk),
      .write_enable(chan_write),
      .write_addr  (chan_write_ptr_q),
      .write_data  (r_data_q),
      .read_enable (chan_fetch_read),
      .read_addr   (chan_read_ptr_q),
      .read_data   (fetch_chan_data)
  );

  aly_ram_1r1w #(
      .DEPTH(STAGE_DEPTH),
      .WIDTH(AXI_DATA_W)
  ) u_re_stage (
      .clk         (clk),
      .write_enable(re_write),
      .write_addr  (re_write_ptr_q),
      .write_data  (r_data_q),
      .read_enable (re_fetch_read),
      .read_addr   (re_read_ptr_q),
      .read_data   (fetch_re_data)
  );

  assign fetch_chan_avail = chan_avail_q != '0;
  assign fetch_re_avail = re_avail_q != '0;
  assign busy = ar_valid_q || burst_head_valid || r_valid_q;

endmodule
