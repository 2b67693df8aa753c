// Job ring storage and descriptor copy

module aly_cfg_ring
  import aly_pkg::*;
#(
    localparam int unsigned RING_RAM_DEPTH = RING_WORDS / 2,
    localparam int unsigned RING_RAM_ADDR_W = $clog2(RING_RAM_DEPTH),
    localparam int unsigned DESC_WORD_W = $clog2(DESC_WORDS)
) (
    input logic clk,
    input logic rst_n,

    input  logic                  jobs_ring_fetch_start,
    input  logic [RING_IDX_W-1:0] jobs_ring_fetch_slot,
    input  ctx_t                  jobs_ring_fetch_ctx,
    input  logic                  jobs_ring_cancel,
    output logic                  ring_jobs_fetch_ready,

    output logic                                        ring_check_desc_valid,
    output logic [     DESC_WORDS-1:0][AXIL_DATA_W-1:0] ring_check_desc,
    output logic [     RING_IDX_W-1:0]                  ring_check_slot,
    output ctx_t                                        ring_check_ctx,
    output logic [                1:0]                  ring_port_bank_free,
    input  logic [                1:0]                  port_ring_enable,
    input  logic                                        port_ring_write,
    input  logic [RING_RAM_ADDR_W-1:0]                  port_ring_addr,
    input  logic [    AXIL_DATA_W-1:0]                  port_ring_write_data,
    output logic [                1:0][AXIL_DATA_W-1:0] ring_port_read_data
);

  localparam logic [DESC_WORD_W-1:0] LAST_WORD = DESC_WORD_W'(DESC_WORDS - 1);

  logic fetch_active_q;
  logic [DESC_WORD_W-1:0] fetch_word_q;
  logic [RING_IDX_W-1:0] fetch_slot_q;
  ctx_t fetch_ctx_q;
  logic data_valid_q;
  logic [DESC_WORD_W-1:0] data_word_q;
  logic desc_valid_q;
  logic [DESC_WORDS-1:0][AXIL_DATA_W-1:0] desc_q;
  logic [RING_IDX_W-1:0] desc_slot_q;
  ctx_t desc_ctx_q;

  logic fetch_bank;
  logic fetch_last;
  logic [1:0] bank_enable;
  logic [1:0] bank_write;
  logic [1:0][RING_RAM_ADDR_W-1:0] bank_addr;
  logic [1:0][AXIL_DATA_W-1:0] bank_read_data;

  // Words alternate between the two banks, so the copy leaves one bank free
  // on every cycle and a software access waits at most one cycle.
  assign fetch_bank = fetch_word_q[0];
  assign fetch_last = fetch_active_q && (fetch_word_q == LAST_WORD);
  assign ring_jobs_fetch_ready = !fetch_active_q || fetch_last;
  assign ring_port_bank_free[0] = !(fetch_active_q && !fetch_bank);
  assign ring_port_bank_free[1] = !(fetch_active_q && fetch_bank);

  // copy sequencer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_active_q <= 1'b0;
      fetch_word_q <= '0;
      data_valid_q <= 1'b0;
      data_word_q <= '0;
      desc_valid_q <= 1'b0;
    end else if (jobs_ring_cancel) begin
      fetch_active_q <= 1'b0;
      fetch_word_q   <= '0;
      data_valid_q   <= 1'b0;
      desc_valid_q   <= 1'b0;
    end else begin
      if (jobs_ring_fetch_start) begin
        fetch_active_q <= 1'b1;
      end else if (fetch_last) begin
        fetch_active_q <= 1'b0;
      end

      if (fetch_active_q) begin
        fetch_word_q <= fetch_word_q + 1'b1;
      end

      data_valid_q <= fetch_active_q;
      if (fetch_active_q) begin
        data_word_q <= fetch_word_q;
      end

      desc_valid_q <= data_valid_q && (data_word_q == LAST_WORD);
    end
  end

  // slot and context of the copy
  always_ff @(posedge clk) begin
    if (jobs_ring_fetch_start) begin
      fetch_slot_q <= jobs_ring_fetch_slot;
      fetch_ctx_q  <= jobs_ring_fetch_ctx;
    end
    if (fetch_last) begin
      desc_slot_q <= fetch_slot_q;
      desc_ctx_q  <= fetch_ctx_q;
    end
  end

  // descriptor words
  always_ff @(posedge clk) begin
    if (data_valid_q) begin
      desc_q[data_word_q] <= bank_read_data[data_word_q[0]];
    end
  end

  assign ring_check_desc_valid = desc_valid_q;
  assign ring_check_desc = desc_q;
  assign ring_check_slot = desc_slot_q;
  assign ring_check_ctx = desc_ctx_q;

  // bank access, the copy first
  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      if (fetch_active_q && (fetch_bank == bank[0])) begin
        bank_enable[bank] = 1'b1;
        bank_write[bank]  = 1'b0;
        bank_addr[bank]   = {fetch_slot_q, fetch_word_q[DESC_WORD_W-1:1]};
      end else begin
        bank_enable[bank] = port_ring_enable[bank];
        bank_write[bank]  = port_ring_write;
        bank_addr[bank]   = port_ring_addr;
      end
    end
  end

  // ring banks, even and odd words
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    aly_ram_1p #(
        .DEPTH(RING_RAM_DEPTH),
        .WIDTH(AXIL_DATA_W)
    ) u_ram (
        .clk       (clk),
        .enable    (bank_enable[bank]),
        .write     (bank_write[bank]),
        .addr      (bank_addr[bank]),
        .write_data(port_ring_write_data),
        .read_data (bank_read_data[bank])
    );
  end

  assign ring_port_read_data = bank_read_data;

endmodule
