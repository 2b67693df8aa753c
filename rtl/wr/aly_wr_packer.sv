// Codeword byte packer and beat buffer

module aly_wr_packer
  import aly_pkg::*;
  import aly_wr_pkg::*;
#(
    parameter int unsigned IN_BYTES = CW0_BYTES_MAX
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         load,
    input  cw_state_t                    load_state,
    output cw_state_t                    state,
    input  ctx_t                         job_ctx,
    input  logic                         append,
    input  logic        [CW_COUNT_W-1:0] append_count,
    input  llr_t        [  IN_BYTES-1:0] append_bytes,
    input  logic                         flush,
    input  logic                         job_end,
    output logic                         space,
    output byte_count_t                  byte_count,
    output logic                         holding,
    output logic                         burst_valid,
    output burst_t                       burst,
    input  logic                         read_enable,
    output beat_t                        read_beat
);

  localparam int unsigned PTR_W = $clog2(BEAT_DEPTH);
  localparam int unsigned LEVEL_W = $clog2(BEAT_DEPTH + 1);
  localparam int unsigned OPEN_W = $clog2(AXI_BURST_MAX + 1);
  localparam logic [PAGE_BEATS_W-1:0] PAGE_LAST = '1;

  logic [BEAT_OFFSET_W-1:0] fill_q;
  logic [BEAT_OFFSET_W-1:0] mark_q;
  beat_addr_t addr_q;
  beat_addr_t beat_addr;
  logic [OPEN_W-1:0] open_count_q;
  beat_addr_t open_addr_q;
  llr_t [BEAT_BYTES-1:0] buffer_q;
  byte_count_t byte_count_q;
  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [LEVEL_W-1:0] level_q;

  llr_t [BEAT_BYTES-1:0] padded;
  llr_t [2*BEAT_BYTES-1:0] doubled;
  llr_t [BEAT_BYTES-1:0] rotated;
  logic [BEAT_OFFSET_W+1:0] append_end;
  logic complete;
  logic [BEAT_BYTES-1:0] byte_load;
  logic flush_beat;
  logic beat_write;
  beat_t beat;
  logic [OPEN_W-1:0] open_next;
  logic close;

  // rotate the new bytes to the fill position
  always_comb begin
    padded = '0;
    for (int j = 0; j < IN_BYTES && j < BEAT_BYTES; j++) begin
      padded[j] = append_bytes[j];
    end
    doubled = {padded, padded};
    rotated = doubled[BEAT_BYTES-int'(fill_q)+:BEAT_BYTES];
  end

  assign append_end = (BEAT_OFFSET_W + 2)'(fill_q) + (BEAT_OFFSET_W + 2)'(append_count);
  assign complete   = append && append_end >= (BEAT_OFFSET_W + 2)'(BEAT_BYTES);
  assign flush_beat = flush && fill_q != mark_q;
  assign beat_write = complete || flush_beat;
  assign beat_addr  = addr_q;

  // select the bytes this append fills
  always_comb begin
    for (int k = 0; k < BEAT_BYTES; k++) begin
      if (complete) begin
        byte_load[k] = k >= int'(fill_q) || k < int'(append_end) - BEAT_BYTES;
      end else begin
        byte_load[k] = append && k >= int'(fill_q) && k < int'(append_end);
      end
    end
  end

  // build the beat, strobed from the mark
  always_comb begin
    for (int k = 0; k < BEAT_BYTES; k++) begin
      beat.data[k*LLR_W+:LLR_W] = (complete && k >= int'(fill_q)) ? rotated[k] : buffer_q[k];
    end
    beat.first = mark_q;
    beat.last  = complete ? BEAT_OFFSET_W'(BEAT_BYTES - 1) : fill_q - 1'b1;
  end

  // close a burst at 16 beats, at a 4 KB boundary and at every flush
  assign open_next = open_count_q + OPEN_W'(beat_write);
  assign close = (beat_write && (open_next == OPEN_W'(AXI_BURST_MAX) ||
      beat_addr[PAGE_BEATS_W-1:0] == PAGE_LAST)) || (flush && open_next != '0);
  assign burst_valid = close || job_end;

  always_comb begin
    burst.job_end = job_end;
    burst.ctx = job_ctx;
    burst.addr = (open_count_q == '0) ? beat_addr : open_addr_q;
    burst.last_beat = BURST_LEN_W'(open_next - 1'b1);
  end

  // update the fill state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_q <= '0;
      mark_q <= '0;
      addr_q <= '0;
      open_count_q <= '0;
      open_addr_q <= '0;
      byte_count_q <= '0;
    end else begin
      if (load) begin
        fill_q <= load_state.fill;
        mark_q <= load_state.fill;
        byte_count_q <= load_state.count;
        addr_q <= load_state.addr;
      end
      if (append) begin
        fill_q <= BEAT_OFFSET_W'(append_end);
        byte_count_q <= byte_count_q + byte_count_t'(append_count);
      end
      if (complete) begin
        mark_q <= '0;
        addr_q <= addr_q + 1'b1;
      end else if (flush_beat) begin
        mark_q <= fill_q;
      end
      if (beat_write && open_count_q == '0) begin
        open_addr_q <= beat_addr;
      end
      if (beat_write || close) begin
        open_count_q <= close ? '0 : open_next;
      end
      if (job_end) begin
        fill_q <= '0;
        mark_q <= '0;
        byte_count_q <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < BEAT_BYTES; k++) begin
      if (byte_load[k]) begin
        buffer_q[k] <= rotated[k];
      end
    end
  end

  // run the beat buffer ring
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      level_q <= '0;
    end else begin
      if (beat_write) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (read_enable) begin
        read_ptr_q <= read_ptr_q + 1'b1;
      end
      if (beat_write != read_enable) begin
        level_q <= beat_write ? level_q + 1'b1 : level_q - 1'b1;
      end
    end
  end

  aly_ram_1r1w #(
      .DEPTH(BEAT_DEPTH),
      .WIDTH($bits(beat_t))
  ) u_beat_ram (
      .clk         (clk),
      .write_enable(beat_write),
      .write_addr  (write_ptr_q),
      .write_data  (beat),
      .read_enable (read_enable),
      .read_addr   (read_ptr_q),
      .read_data   (read_beat)
  );

  // Between symbols the mark equals the fill point and no burst is open, so
  // these three fields are all a job needs to resume.
  always_comb begin
    state.addr  = addr_q;
    state.fill  = fill_q;
    state.count = byte_count_q;
  end

  assign space = level_q != LEVEL_W'(BEAT_DEPTH);
  assign byte_count = byte_count_q;
  assign holding = fill_q != mark_q || open_count_q != '0 || level_q != '0;

endmodule
