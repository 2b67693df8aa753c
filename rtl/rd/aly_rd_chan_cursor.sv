// Header and channel read cursor

module aly_rd_chan_cursor
  import aly_pkg::*;
#(
    parameter int unsigned NUM_ANTENNAS = 8,
    localparam int unsigned PTR_W = CTX_W + 2,
    localparam int unsigned BURST_LEN_W = 5,
    localparam int unsigned BEATS_W = 13
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  job_t    [    NUM_CTX-1:0] cfg_all_job,
    input  ctx_t    [    NUM_CTX-1:0] queue_ctx,
    input  logic    [      PTR_W-1:0] queue_wr_ptr,
    input  logic                      abort,
    input  logic    [      PTR_W-1:0] re_ptr,
    input  symbol_t                   re_symbol,
    input  logic                      re_started,
    input  logic                      re_loaded,
    input  logic                      fetch_chan_pick,
    output logic                      chan_fetch_valid,
    output addr_t                     chan_fetch_addr,
    output logic    [BURST_LEN_W-1:0] chan_fetch_len,
    output ctx_t                      chan_fetch_ctx,
    output logic                      chan_top_issued_valid,
    output ctx_t                      chan_top_issued_ctx
);

  localparam int unsigned RECORDS_PER_BEAT = 8 / NUM_ANTENNAS;
  localparam int unsigned BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS) + 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_HEADER,
    ST_BLOCK,
    ST_NEXT
  } state_e;

  state_e state_q;
  logic [PTR_W-1:0] ptr_q;
  ctx_t ctx_q;
  symbol_t symbol_q;
  addr_t header_addr_q;
  addr_t block_addr_q;
  addr_t addr_q;
  logic [BEATS_W-1:0] remain_q;
  logic [BEATS_W-1:0] block_beats_q;
  logic offer_valid_q;
  logic [BURST_LEN_W-1:0] offer_len_q;

  ctx_t ctx;
  job_t job;
  logic [GROUP_W-1:0] groups;
  logic [BEATS_W-1:0] columns;
  logic [BEATS_W-1:0] block_beats;
  logic [PTR_W-1:0] re_lead;
  logic credit_ok;
  logic offering;
  logic [PAGE_W-1:0] page_left;
  logic [BURST_LEN_W-1:0] block_len;

  assign ctx = ctx_q;
  assign job = cfg_all_job[ctx];

  // size the channel block
  always_comb begin
    case (job.gran)
      GRAN_2:  groups = GROUP_W'(job.num_prb) * GROUP_W'(6);
      GRAN_4:  groups = GROUP_W'(job.num_prb) * GROUP_W'(3);
      GRAN_6:  groups = GROUP_W'(job.num_prb) * GROUP_W'(2);
      default: groups = GROUP_W'(job.num_prb);
    endcase
    columns = BEATS_W'(groups) * BEATS_W'(job.layers);
    block_beats = (RECORDS_PER_BEAT == 1) ? columns : (columns + 1'b1) >> 1;
  end

  // A paced symbol's header and channel block wait until the RE cursor has
  // requested the symbol's first record, so software can write them late.
  always_comb begin
    re_lead = re_ptr - ptr_q;
    credit_ok = !job.paced
        || ((re_lead != '0) && (re_lead <= PTR_W'(NUM_CTX)))
        || ((re_lead == '0) && re_loaded
            && ((re_symbol > symbol_q) || ((re_symbol == symbol_q) && re_started)));
  end

  // burst length, at most 16 beats and never past a 4 KB page
  always_comb begin
    page_left = PAGE_W'(PAGE_BEATS) - PAGE_W'(addr_q[11:5]);
    block_len = BURST_LEN_W'(AXI_BURST_MAX);
    if (remain_q < BEATS_W'(block_len)) begin
      block_len = BURST_LEN_W'(remain_q);
    end
    if (page_left < PAGE_W'(block_len)) begin
      block_len = BURST_LEN_W'(page_left);
    end
  end

  assign offering = !abort && !fetch_chan_pick
      && (((state_q == ST_HEADER) && credit_ok) || (state_q == ST_BLOCK));

  // offered burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q <= 1'b0;
    end else begin
      offer_valid_q <= offering;
    end
  end

  always_ff @(posedge clk) begin
    if (offering && !offer_valid_q) begin
      offer_len_q <= (state_q == ST_HEADER) ? BURST_LEN_W'(1) : block_len;
    end
  end

  // walk jobs, symbols and bursts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      ptr_q   <= '0;
      ctx_q   <= '0;
    end else if (abort) begin
      state_q <= ST_IDLE;
      ptr_q   <= queue_wr_ptr;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (ptr_q != queue_wr_ptr) begin
            state_q <= ST_LOAD;
            ctx_q   <= queue_ctx[ptr_q[CTX_W-1:0]];
          end
        end
        ST_LOAD: begin
          if (job.invalid) begin
            state_q <= ST_IDLE;
            ptr_q   <= ptr_q + 1'b1;
          end else begin
            state_q <= ST_HEADER;
          end
        end
        ST_HEADER: begin
          if (fetch_chan_pick) begin
            state_q <= ST_BLOCK;
          end
        end
        ST_BLOCK: begin
          if (fetch_chan_pick && (remain_q == BEATS_W'(offer_len_q))) begin
            state_q <= ST_NEXT;
          end
        end
        ST_NEXT: begin
          if (symbol_q == job.num_symbols - 1'b1) begin
            state_q <= ST_IDLE;
            ptr_q   <= ptr_q + 1'b1;
          end else begin
            state_q <= ST_HEADER;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  // addresses and counts
  always_ff @(posedge clk) begin
    if (state_q == ST_LOAD) begin
      symbol_q <= '0;
      header_addr_q <= job.re_base;
      block_addr_q <= job.ch_base;
      block_beats_q <= block_beats;
    end
    if ((state_q == ST_NEXT) && (symbol_q != job.num_symbols - 1'b1)) begin
      symbol_q <= symbol_q + 1'b1;
      header_addr_q <= header_addr_q + job.re_stride;
      block_addr_q <= block_addr_q + job.ch_stride;
    end
    if ((state_q == ST_HEADER) && fetch_chan_pick) begin
      addr_q   <= block_addr_q;
      remain_q <= block_beats_q;
    end
    if ((state_q == ST_BLOCK) && fetch_chan_pick) begin
      addr_q   <= addr_q + (AXI_ADDR_W'(offer_len_q) << 5);
      remain_q <= remain_q - BEATS_W'(offer_len_q);
    end
  end

  assign chan_fetch_valid = offer_valid_q;
  assign chan_fetch_addr = (state_q == ST_HEADER) ? header_addr_q : addr_q;
  assign chan_fetch_len = offer_len_q;
  assign chan_fetch_ctx = ctx;

  assign chan_top_issued_valid = !abort && (state_q == ST_NEXT)
      && (symbol_q == job.num_symbols - 1'b1);
  assign chan_top_issued_ctx = ctx;

endmodule
