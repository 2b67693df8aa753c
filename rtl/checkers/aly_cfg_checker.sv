// Register block checker

module aly_cfg_checker
  import aly_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                   s_axil_awvalid,
    input logic                   s_axil_awready,
    input logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input logic                   s_axil_wvalid,
    input logic                   s_axil_wready,
    input logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input logic                   s_axil_bvalid,
    input logic                   s_axil_bready,
    input logic [            1:0] s_axil_bresp,
    input logic                   s_axil_arvalid,
    input logic                   s_axil_arready,
    input logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input logic                   s_axil_rvalid,
    input logic                   s_axil_rready,
    input logic [AXIL_DATA_W-1:0] s_axil_rdata,
    input logic [            1:0] s_axil_rresp,
    input logic                   irq_done,
    input logic                   irq_error,

    input job_t  [ NUM_CTX-1:0] cfg_all_job,
    input logic  [ NUM_CTX-1:0] cfg_all_ctx_busy,
    input logic                 cfg_rd_start_valid,
    input logic                 cfg_rd_start_ready,
    input ctx_t                 cfg_rd_start_ctx,
    input logic  [CREDIT_W-1:0] cfg_rd_credit,
    input logic                 rd_cfg_credit_take_valid,
    input logic  [         5:0] rd_cfg_credit_take_count,
    input logic                 cfg_rd_abort,
    input logic                 wr_cfg_done_valid,
    input done_t                wr_cfg_done,

    input logic                  aborting,
    input logic [RING_PTR_W-1:0] ring_head,
    input logic [RING_PTR_W-1:0] ring_tail,
    input logic [COMP_PTR_W-1:0] job_seq,
    input logic [COMP_PTR_W-1:0] comp_wr,
    input logic [COMP_PTR_W-1:0] comp_rd,
    input logic                  fetch_start,
    input logic                  commit,
    input logic                  start_in_ready,
    input logic [           1:0] ring_bank_free,
    input logic [           1:0] port_ring_enable,
    input logic [           4:0] irq_status,
    input logic [           4:0] irq_enable
);

  localparam int unsigned START_SPACING = DESC_WORDS;
  localparam int unsigned GAP_W = $clog2(START_SPACING + 1);
  localparam logic [4:0] IRQ_DONE_MASK = 5'b00101;
  localparam logic [4:0] IRQ_ERROR_MASK = 5'b11010;

  logic [GAP_W-1:0] start_gap_q;
  logic seen_start_q;

  // cycles since the last start, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_gap_q  <= '0;
      seen_start_q <= 1'b0;
    end else if (fetch_start) begin
      start_gap_q  <= GAP_W'(1);
      seen_start_q <= 1'b1;
    end else if (start_gap_q != GAP_W'(START_SPACING)) begin
      start_gap_q <= start_gap_q + 1'b1;
    end
  end

  // reset behaviour
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
      !s_axil_awready && !s_axil_wready && !s_axil_arready && !s_axil_bvalid &&
      !s_axil_rvalid && !irq_done && !irq_error && !cfg_rd_start_valid && !cfg_rd_abort)
  else $error("aly_cfg: output active in reset");

  // register port responses
  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("aly_cfg: write response dropped or changed");

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=>
      s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("aly_cfg: read response dropped or changed");

  // register port requests, held by the master
  a_aw_master_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("aly_cfg: master changed a pending AW");

  a_w_master_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ))
  else $error("aly_cfg: master changed a pending W");

  a_ar_master_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("aly_cfg: master changed a pending AR");

  // interrupts follow the enabled status bits
  a_irq_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_done == |(irq_status & irq_enable & IRQ_DONE_MASK))
  else $error("aly_cfg: irq_done disagrees with IRQ_STATUS");

  a_irq_error :
  assert property (@(posedge clk) disable iff (!rst_n)
      irq_error == |(irq_status & irq_enable & IRQ_ERROR_MASK))
  else $error("aly_cfg: irq_error disagrees with IRQ_STATUS");

  // ring and completion indices
  a_ring_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      RING_PTR_W'(ring_tail - ring_head) <= RING_PTR_W'(RING_ENTRIES))
  else $error("aly_cfg: ring holds more than 64 entries");

  a_comp_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
      COMP_PTR_W'(job_seq - comp_rd) <= COMP_PTR_W'(COMP_ENTRIES))
  else $error("aly_cfg: more than 64 completion slots taken");

  a_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      COMP_PTR_W'(job_seq - comp_wr) <= COMP_PTR_W'(NUM_CTX))
  else $error("aly_cfg: more jobs in flight than contexts");

  a_comp_rd_behind :
  assert property (@(posedge clk) disable iff (!rst_n)
      COMP_PTR_W'(comp_wr - comp_rd) <= COMP_PTR_W'(COMP_ENTRIES))
  else $error("aly_cfg: COMP_RD ahead of COMP_WR");

  // job starts
  a_start_rate :
  assert property (@(posedge clk) disable iff (!rst_n)
      fetch_start && seen_start_q |-> start_gap_q >= GAP_W'(START_SPACING))
  else $error("aly_cfg: two job starts within 8 cycles");

  a_no_start_aborting :
  assert property (@(posedge clk) disable iff (!rst_n) fetch_start |-> !aborting)
  else $error("aly_cfg: job started during an abort");

  a_commit_room :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> start_in_ready)
  else $error("aly_cfg: start queue full");

  a_start_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_rd_start_valid |-> cfg_all_ctx_busy[cfg_rd_start_ctx])
  else $error("aly_cfg: offered context not in use");

  a_start_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_rd_start_valid && !cfg_rd_start_ready |=>
      cfg_rd_start_valid && $stable(
      cfg_rd_start_ctx
  ))
  else $error("aly_cfg: start offer dropped or changed");

  // completions and contexts
  a_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cfg_done_valid |-> cfg_all_ctx_busy[wr_cfg_done.ctx])
  else $error("aly_cfg: completion for free context %0d", wr_cfg_done.ctx);

  a_done_status :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_cfg_done_valid |-> wr_cfg_done.status <= STATUS_ABORTED)
  else $error("aly_cfg: completion with an unknown status");

  for (genvar ctx = 0; ctx < NUM_CTX; ctx++) begin : g_ctx
    a_ctx_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        cfg_all_ctx_busy[ctx] |=> !cfg_all_ctx_busy[ctx] || $stable(
        cfg_all_job[ctx]
    ))
    else $error("aly_cfg: context %0d changed while in use", ctx);
  end

  // credit
  a_credit_take :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_cfg_credit_take_valid |-> CREDIT_W'(rd_cfg_credit_take_count) <= cfg_rd_credit)
  else $error("aly_cfg: aly_rd took more credit than there is");

  a_abort_flag :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_rd_abort |-> aborting)
  else $error("aly_cfg: flush request outside an abort");

  // ring RAM arbitration
  a_bank_free :
  assert property (@(posedge clk) disable iff (!rst_n) (port_ring_enable & ~ring_bank_free) == '0)
  else $error("aly_cfg: software ring access collided with a copy");

endmodule
