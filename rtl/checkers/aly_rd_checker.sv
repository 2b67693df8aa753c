// Read master checker

module aly_rd_checker
  import aly_pkg::*;
#(
    localparam int unsigned TAKE_W = 6,
    localparam int unsigned STAGE_COUNT_W = 8,
    localparam int unsigned STAGE_DEPTH = 128,
    localparam int unsigned BURST_COUNT_W = 5,
    localparam int unsigned BURSTS_MAX = 16,
    localparam int unsigned BURST_PTR_W = $clog2(BURSTS_MAX)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           gate_open,
    input logic                           busy,
    input logic                           cfg_rd_start_valid,
    input logic                           cfg_rd_start_ready,
    input ctx_t                           cfg_rd_start_ctx,
    input logic       [     CREDIT_W-1:0] cfg_rd_credit,
    input logic                           rd_cfg_credit_take_valid,
    input logic       [       TAKE_W-1:0] rd_cfg_credit_take_count,
    input logic                           cfg_rd_abort,
    input logic                           rd_cfg_abort_done,
    input logic       [     AXI_ID_W-1:0] m_axi_arid,
    input addr_t                          m_axi_araddr,
    input logic       [    AXI_LEN_W-1:0] m_axi_arlen,
    input logic       [              2:0] m_axi_arsize,
    input logic       [              1:0] m_axi_arburst,
    input logic                           m_axi_arlock,
    input logic       [              3:0] m_axi_arcache,
    input logic       [              2:0] m_axi_arprot,
    input logic       [              3:0] m_axi_arqos,
    input logic                           m_axi_arvalid,
    input logic                           m_axi_arready,
    input logic                           m_axi_rlast,
    input logic                           m_axi_rvalid,
    input logic                           m_axi_rready,
    input logic                           rd_chan_valid,
    input logic                           rd_chan_ready,
    input chan_item_t                     rd_chan_item,
    input logic                           rd_re_valid,
    input logic                           rd_re_ready,
    input re_item_t                       rd_re_item,
    input logic       [BURST_COUNT_W-1:0] outstanding,
    input logic                           pick_valid,
    input ctx_t                           pick_ctx,
    input logic       [STAGE_COUNT_W-1:0] chan_free,
    input logic       [STAGE_COUNT_W-1:0] re_free,
    input logic       [STAGE_COUNT_W-1:0] chan_avail,
    input logic       [STAGE_COUNT_W-1:0] re_avail,
    input logic                           chan_push_valid,
    input logic                           chan_push_ready,
    input logic                           re_push_valid,
    input logic                           re_push_ready,
    input logic       [      NUM_CTX-1:0] active,
    input logic                           re_walking
);

  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned ADDR_PAGE_W = 14;

  logic [ADDR_PAGE_W-1:0] burst_end;
  ctx_t [BURSTS_MAX-1:0] burst_ctx_q;
  logic [BURST_PTR_W-1:0] burst_head_q;
  logic [BURST_PTR_W-1:0] burst_tail_q;
  logic [NUM_CTX-1:0][BURST_COUNT_W-1:0] ctx_bursts_q;
  logic burst_last;

  assign burst_end = ADDR_PAGE_W'(m_axi_araddr[11:0])
      + (ADDR_PAGE_W'(m_axi_arlen) + 1'b1) * ADDR_PAGE_W'(AXI_DATA_W / 8);

  // count bursts per context from choice to last beat
  assign burst_last = m_axi_rvalid && m_axi_rready && m_axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_ctx_q  <= '0;
      burst_head_q <= '0;
      burst_tail_q <= '0;
      ctx_bursts_q <= '0;
    end else begin
      if (pick_valid) begin
        burst_ctx_q[burst_tail_q] <= pick_ctx;
        burst_tail_q <= burst_tail_q + 1'b1;
      end
      if (burst_last) begin
        burst_head_q <= burst_head_q + 1'b1;
      end
      for (int c = 0; c < NUM_CTX; c++) begin
        ctx_bursts_q[c] <= ctx_bursts_q[c]
            + BURST_COUNT_W'(pick_valid && (pick_ctx == ctx_t'(c)))
            - BURST_COUNT_W'(burst_last && (burst_ctx_q[burst_head_q] == ctx_t'(c)));
      end
    end
  end

  // read address channel
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid
      && $stable(
      m_axi_araddr
  ) && $stable(
      m_axi_arlen
  ))
  else $error("aly_rd: AR request changed before its handshake");

  a_ar_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> m_axi_arlen < AXI_LEN_W'(AXI_BURST_MAX))
  else $error("aly_rd: burst longer than 16 beats");

  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> burst_end <= ADDR_PAGE_W'(PAGE_BYTES))
  else $error("aly_rd: burst crosses a 4 KB boundary");

  a_ar_align :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_araddr[4:0] == '0)
  else $error("aly_rd: burst address not beat aligned");

  a_ar_attributes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> (m_axi_arid == AXI_RD_ID) && (m_axi_arsize == AXI_SIZE_32B)
      && (m_axi_arburst == AXI_BURST_INCR) && !m_axi_arlock && (m_axi_arcache == 4'b0011)
      && (m_axi_arprot == '0) && (m_axi_arqos == '0))
  else $error("aly_rd: AR attributes differ from the interface");

  a_ar_no_new_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      m_axi_arvalid
  ) |-> !$past(
      cfg_rd_abort
  ))
  else $error("aly_rd: burst issued during an abort");

  // job contexts
  a_start_inactive :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(cfg_rd_start_valid && cfg_rd_start_ready) || !active[cfg_rd_start_ctx])
  else $error("aly_rd: job started on a context still active in aly_rd");

  // The proof of mutant M04 assumes a_start_inactive and rests on this one.
  a_re_walk_active :
  assert property (@(posedge clk) disable iff (!rst_n) !re_walking || active != '0)
  else $error("aly_rd: RE side walking a job with no context active");

  // bursts in flight and read data
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= BURST_COUNT_W'(BURSTS_MAX))
  else $error("aly_rd: more than 16 bursts in flight");

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> outstanding != '0)
  else $error("aly_rd: read data with no burst outstanding");

  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 gate_open |-> m_axi_rready)
  else $error("aly_rd: RREADY low while the gate is open");

  // staging reservation
  a_chan_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (chan_free <= STAGE_COUNT_W'(STAGE_DEPTH))
      && (chan_avail + chan_free <= STAGE_COUNT_W'(STAGE_DEPTH)))
  else $error("aly_rd: channel staging over-reserved");

  a_re_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (re_free <= STAGE_COUNT_W'(STAGE_DEPTH))
      && (re_avail + re_free <= STAGE_COUNT_W'(STAGE_DEPTH)))
  else $error("aly_rd: RE staging over-reserved");

  a_chan_push_space :
  assert property (@(posedge clk) disable iff (!rst_n) chan_push_valid |-> chan_push_ready)
  else $error("aly_rd: channel output FIFO overflow");

  a_re_push_space :
  assert property (@(posedge clk) disable iff (!rst_n) re_push_valid |-> re_push_ready)
  else $error("aly_rd: RE output FIFO overflow");

  // clock gate qualification
  a_start_gated :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_rd_start_ready |-> gate_open)
  else $error("aly_rd: start ready while the gate is closed");

  a_rbeat_gated :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid && m_axi_rready |-> gate_open)
  else $error("aly_rd: read beat while the gate is closed");

  a_busy_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      (outstanding != '0) || rd_chan_valid || rd_re_valid |-> busy)
  else $error("aly_rd: busy low while holding work");

  // input credit
  a_take_covered :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cfg_credit_take_valid |-> (rd_cfg_credit_take_count != '0)
      && (CREDIT_W'(rd_cfg_credit_take_count) <= cfg_rd_credit))
  else $error("aly_rd: credit taken beyond the credit available");

  // abort completion
  a_abort_done_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cfg_abort_done |-> cfg_rd_abort ##1 !rd_cfg_abort_done)
  else $error("aly_rd: abort done is not a pulse inside the abort");

  // Software frees a job's input buffers on its ABORTED record.
  a_chan_aborted_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_chan_valid && rd_chan_item.hdr.marker && (rd_chan_item.hdr.status == STATUS_ABORTED)
      |-> ctx_bursts_q[rd_chan_item.hdr.ctx] == '0)
  else $error("aly_rd: ABORTED channel marker with a read burst of its job outstanding");

  a_re_aborted_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_re_valid && rd_re_item.hdr.marker && (rd_re_item.hdr.status == STATUS_ABORTED)
      |-> ctx_bursts_q[rd_re_item.hdr.ctx] == '0)
  else $error("aly_rd: ABORTED RE marker with a read burst of its job outstanding");

  a_abort_done_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cfg_abort_done |-> (outstanding == '0) && !rd_chan_valid && !rd_re_valid)
  else $error("aly_rd: abort done with work still held");

  // output streams
  a_chan_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_chan_valid && !rd_chan_ready |=> rd_chan_valid && $stable(
      rd_chan_item
  ))
  else $error("aly_rd: channel item changed before its handshake");

  a_re_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_re_valid && !rd_re_ready |=> rd_re_valid && $stable(
      rd_re_item
  ))
  else $error("aly_rd: RE item changed before its handshake");

  a_chan_marker_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_chan_valid && rd_chan_item.hdr.marker |-> (rd_chan_item.h == '0)
      && (rd_chan_item.group == '0) && !rd_chan_item.hdr.symbol_first)
  else $error("aly_rd: channel marker with payload");

  a_re_marker_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_re_valid && rd_re_item.hdr.marker |-> (rd_re_item.y == '0)
      && (rd_re_item.subcarrier == '0) && !rd_re_item.hdr.symbol_first)
  else $error("aly_rd: RE marker with payload");

  a_data_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_re_valid && !rd_re_item.hdr.marker |-> (rd_re_item.hdr.status == STATUS_OK)
      && (rd_re_item.hdr.field == FIELD_NONE))
  else $error("aly_rd: data item with a status");

  a_start_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_rd_start_valid && !cfg_rd_start_ready |=> cfg_rd_start_valid
      && $stable(
      cfg_rd_start_ctx
  ))
  else $error("aly_rd: start request changed before its handshake");

endmodule
