// Resource element read cursor

module aly_rd_re_cursor
  import aly_pkg::*;
#(
    parameter int unsigned NUM_ANTENNAS = 8,
    localparam int unsigned PTR_W = CTX_W + 2,
    localparam int unsigned BURST_LEN_W = 5,
    localparam int unsigned TAKE_W = 6
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  job_t    [    NUM_CTX-1:0] cfg_all_job,
    input  ctx_t    [    NUM_CTX-1:0] queue_ctx,
    input  logic    [      PTR_W-1:0] queue_wr_ptr,
    input  logic                      abort,
    input  logic    [   CREDIT_W-1:0] cfg_rd_credit,
    input  logic                      fetch_re_pick,
    output logic                      re_fetch_valid,
    output addr_t                     re_fetch_addr,
    output logic    [BURST_LEN_W-1:0] re_fetch_len,
    output ctx_t                      re_fetch_ctx,
    output logic                      re_fetch_paced,
    output logic    [     TAKE_W-1:0] re_fetch_records,
    output logic    [      PTR_W-1:0] re_chan_ptr,
    output symbol_t                   re_chan_symbol,
    output logic                      re_chan_started,
    output logic                      re_chan_loaded,
    output logic                      re_top_issued_valid,
    output ctx_t                      re_top_issued_ctx
);

  localparam int unsigned RECORDS_PER_BEAT = 8 / NUM_ANTENNAS;
  localparam int unsigned RECORD_SHIFT = $clog2(RECORDS_PER_BEAT);
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS) + 1;
  localparam int unsigned BEATS_W = SUBCARRIER_W;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_LOAD,
    ST_BLOCK,
    ST_NEXT
  } state_e;

  state_e state_q;
  logic [PTR_W-1:0] ptr_q;
  ctx_t ctx_q;
  symbol_t symbol_q;
  logic started_q;
  addr_t symbol_addr_q;
  addr_t addr_q;
  logic [BEATS_W-1:0] remain_q;
  logic [BEATS_W-1:0] block_beats_q;
  logic offer_valid_q;
  logic [BURST_LEN_W-1:0] offer_len_q;

  ctx_t ctx;
  job_t job;
  logic [SUBCARRIER_W-1:0] subcarriers;
  logic [CREDIT_W-1:0] credit_beats;
  logic [PAGE_W-1:0] page_left;
  logic [BURST_LEN_W-1:0] block_len;
  logic offering;
  logic last_symbol;

  assign ctx = ctx_q;
  assign job = cfg_all_job[ctx];
  assign subcarriers = SUBCARRIER_W'(job.num_prb) * SUBCARRIER_W'(12);
  assign last_symbol = symbol_q == job.num_symbols - 1'b1;

  // burst length, limited by the page, 16 beats and paced credit
  always_comb begin
    credit_beats = cfg_rd_credit >> RECORD_SHIFT;
    page_left = PAGE_W'(PAGE_BEATS) - PAGE_W'(addr_q[11:5]);
    block_len = BURST_LEN_W'(AXI_BURST_MAX);
    if (remain_q < BEATS_W'(block_len)) begin
      block_len = BURST_LEN_W'(remain_q);
    end
    if (page_left < PAGE_W'(block_len)) begin
      block_len = BURST_LEN_W'(page_left);
    end
    if (job.paced && (credit_beats < CREDIT_W'(block_len))) begin
      block_len = BURST_LEN_W'(credit_beats);
    end
  end

  assign offering = !abort && !fetch_re_pick && (state_q == ST_BLOCK) && (block_len != '0);

  // offered burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
    end else begin
      offer_valid_q <= offering || (offer_valid_q && !fetch_re_pick && !abort);
    end
  end

  always_ff @(posedge clk) begin
    if (offering && !offer_valid_q) begin
      offer_len_q <= block_len;
    end
  end

  // walk jobs, symbols and bursts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      ptr_q <= '0;
      ctx_q <= '0;
      started_q <= 1'b0;
    end else if (abort) begin
      state_q <= ST_IDLE;
      ptr_q <= queue_wr_ptr;
      started_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (ptr_q != queue_wr_ptr) begin
            state_q <= ST_LOAD;
            ctx_q   <= queue_ctx[ptr_q[CTX_W-1:0]];
          end
        end
        ST_LOAD: begin
          started_q <= 1'b0;
          if (job.invalid) begin
            state_q <= ST_IDLE;
            ptr_q   <= ptr_q + 1'b1;
          end else begin
            state_q <= ST_BLOCK;
          end
        end
        ST_BLOCK: begin
          if (fetch_re_pick) begin
            started_q <= 1'b1;
            if (remain_q == BEATS_W'(offer_len_q)) begin
              state_q <= ST_NEXT;
            end
          end
        end
        ST_NEXT: begin
          if (last_symbol) begin
            state_q <= ST_IDLE;
            ptr_q   <= ptr_q + 1'b1;
          end else begin
            state_q   <= ST_BLOCK;
            started_q <= 1'b0;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // addresses and counts, records after the 32-byte header
  always_ff @(posedge clk) begin
    if (state_q == ST_LOAD) begin
      symbol_q <= '0;
      symbol_addr_q <= job.re_base;
      addr_q <= job.re_base + AXI_ADDR_W'(BEAT_BYTES);
      block_beats_q <= subcarriers >> RECORD_SHIFT;
      remain_q <= subcarriers >> RECORD_SHIFT;
    end
    if ((state_q == ST_BLOCK) && fetch_re_pick) begin
      addr_q   <= addr_q + (AXI_ADDR_W'(offer_len_q) << 5);
      remain_q <= remain_q - BEATS_W'(offer_len_q);
    end
    if ((state_q == ST_NEXT) && !last_symbol) begin
      symbol_q <= symbol_q + 1'b1;
      symbol_addr_q <= symbol_addr_q + job.re_stride;
      addr_q <= symbol_addr_q + job.re_stride + AXI_ADDR_W'(BEAT_BYTES);
      remain_q <= block_beats_q;
    end
  end

  assign re_fetch_valid = offer_valid_q;
  assign re_fetch_addr = addr_q;
  assign re_fetch_len = offer_len_q;
  assign re_fetch_ctx = ctx;
  assign re_fetch_paced = job.paced;
  assign re_fetch_records = TAKE_W'(offer_len_q) << RECORD_SHIFT;

  assign re_chan_ptr = ptr_q;
  assign re_chan_symbol = symbol_q;
  assign re_chan_started = started_q;
  assign re_chan_loaded = (state_q == ST_BLOCK) || (state_q == ST_NEXT);

  assign re_top_issued_valid = !abort && (state_q == ST_NEXT) && last_symbol;
  assign re_top_issued_ctx = ctx;

endmodule
