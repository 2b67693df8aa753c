// Write unit checker

module aly_wr_checker
  import aly_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       gate_open,
    input job_t      [   NUM_CTX-1:0] cfg_all_job,
    input logic                       llr_wr_valid,
    input logic                       llr_wr_ready,
    input llr_item_t                  llr_wr_item,
    input logic      [  AXI_ID_W-1:0] m_axi_awid,
    input addr_t                      m_axi_awaddr,
    input logic      [ AXI_LEN_W-1:0] m_axi_awlen,
    input logic      [           2:0] m_axi_awsize,
    input logic      [           1:0] m_axi_awburst,
    input logic                       m_axi_awlock,
    input logic      [           3:0] m_axi_awcache,
    input logic      [           2:0] m_axi_awprot,
    input logic      [           3:0] m_axi_awqos,
    input logic                       m_axi_awvalid,
    input logic                       m_axi_awready,
    input logic      [AXI_DATA_W-1:0] m_axi_wdata,
    input logic      [AXI_STRB_W-1:0] m_axi_wstrb,
    input logic                       m_axi_wlast,
    input logic                       m_axi_wvalid,
    input logic                       m_axi_wready,
    input logic                       m_axi_bvalid,
    input logic                       m_axi_bready,
    input logic                       wr_cfg_done_valid,
    input logic                       record_go,
    input ctx_t                       record_ctx,
    input logic      [RING_IDX_W-1:0] record_slot,
    input logic                       order_push,
    input logic                       order_ready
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
      beat_q <= '0;
    end else begin
      if (aw_new) begin
        aw_count_q <= aw_count_q + 1'b1;
        len_q[len_write_q] <= m_axi_awlen;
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

  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) order_push |-> order_ready)
  else $error("aly_wr: write order FIFO overflow");

endmodule
