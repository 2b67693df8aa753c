// QR channel collector and row streamer

module aly_qr_front
  import aly_pkg::*;
  import aly_qr_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned NUM_ANTENNAS = ANTENNAS_MAX,
    parameter int unsigned RESULT_DEPTH = 16,
    localparam int unsigned BEATS = (NUM_ANTENNAS + NUM_LAYERS + BEAT_ROWS - 1) / BEAT_ROWS
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     gate_open,
    input  job_t       [NUM_CTX-1:0] cfg_all_job,
    input  logic                     rd_qr_chan_valid,
    output logic                     rd_qr_chan_ready,
    input  chan_item_t               rd_qr_chan_item,
    input  logic                     result_front_release,
    output logic                     front_step_valid,
    output logic                     front_step_first,
    output logic                     front_step_last,
    output qr_beat_t                 front_step_beat,
    output qr_meta_t                 front_step_meta,
    output logic                     busy
);

  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;
  localparam int unsigned SPACE_W = $clog2(DECOMP_INTERVAL + 1);
  localparam int unsigned RESERVE_W = $clog2(RESULT_DEPTH + 1);
  localparam work_t WORK_ONE = work_t'(1 << WORK_FRAC);

  typedef struct packed {
    item_hdr_t hdr;
    layer_count_t layers;
  } group_tag_t;

  // collector buffers
  sample_cplx_t [1:0][NUM_LAYERS-1:0][NUM_ANTENNAS-1:0] column_q;
  group_tag_t [1:0] tag_q;
  logic [1:0] full_q;
  logic write_sel_q;
  logic read_sel_q;
  logic partial_q;

  // streamer state
  logic streaming_q;
  logic [BEAT_W-1:0] beat_q;
  logic [SPACE_W-1:0] space_q;
  logic [RESERVE_W-1:0] reserved_q;

  job_t in_job;
  logic in_qr;
  logic in_fire;
  logic in_close;
  logic start;
  logic stream_beat;
  logic stream_last;
  group_tag_t read_tag;

  qr_beat_t next_beat;
  group_tag_t start_tag_q;

  // classify the column
  assign in_job = cfg_all_job[rd_qr_chan_item.hdr.ctx];
  assign in_qr = job_needs_qr(in_job);
  assign rd_qr_chan_ready = gate_open && (!in_qr || !full_q[write_sel_q]);
  assign in_fire = rd_qr_chan_valid && rd_qr_chan_ready && in_qr;
  assign in_close = in_fire && (rd_qr_chan_item.hdr.marker || rd_qr_chan_item.layer_last);

  // load one column
  for (genvar buffer = 0; buffer < 2; buffer++) begin : g_buffer
    for (genvar layer = 0; layer < NUM_LAYERS; layer++) begin : g_layer
      always_ff @(posedge clk) begin
        if (in_fire && !rd_qr_chan_item.hdr.marker && (write_sel_q == 1'(buffer))
            && (rd_qr_chan_item.layer == layer_t'(layer))) begin
          column_q[buffer][layer] <= rd_qr_chan_item.h[NUM_ANTENNAS-1:0];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (in_close && (write_sel_q == 1'(buffer))) begin
        tag_q[buffer].hdr <= rd_qr_chan_item.hdr;
        tag_q[buffer].layers <= in_job.layers;
      end
    end
  end

  // buffer ownership
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= '0;
      write_sel_q <= 1'b0;
      read_sel_q <= 1'b0;
      partial_q <= 1'b0;
    end else begin
      if (in_close) begin
        write_sel_q <= !write_sel_q;
      end
      if (in_fire) begin
        partial_q <= !in_close;
      end
      if (stream_last) begin
        read_sel_q <= !read_sel_q;
      end
      for (int buffer = 0; buffer < 2; buffer++) begin
        if (in_close && (write_sel_q == 1'(buffer))) begin
          full_q[buffer] <= 1'b1;
        end else if (stream_last && (read_sel_q == 1'(buffer))) begin
          full_q[buffer] <= 1'b0;
        end
      end
    end
  end

  // start a group when spacing and result space allow
  assign read_tag = tag_q[read_sel_q];
  assign start = full_q[read_sel_q] && !streaming_q && (space_q == '0)
      && (reserved_q != RESERVE_W'(RESULT_DEPTH));
  assign stream_beat = start || streaming_q;
  assign stream_last = stream_beat && (beat_q == BEAT_W'(BEATS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streaming_q <= 1'b0;
      beat_q <= '0;
      space_q <= '0;
      reserved_q <= '0;
    end else begin
      if (stream_beat) begin
        streaming_q <= !stream_last;
        beat_q <= stream_last ? '0 : beat_q + 1'b1;
      end
      if (start) begin
        space_q <= SPACE_W'(DECOMP_INTERVAL - 1);
      end else if (space_q != '0) begin
        space_q <= space_q - 1'b1;
      end
      if (start != result_front_release) begin
        reserved_q <= start ? reserved_q + 1'b1 : reserved_q - 1'b1;
      end
    end
  end

  // select the two rows of this beat
  always_comb begin
    next_beat = '0;
    for (int row = 0; row < BEAT_ROWS; row++) begin
      for (int slot = 0; slot < NUM_LAYERS; slot++) begin
        for (int index = 0; index < BEATS; index++) begin
          if (beat_q == BEAT_W'(index)) begin
            if (BEAT_ROWS * index + row < NUM_ANTENNAS) begin
              next_beat.entry[row][slot].re =
                  work_t'(column_q[read_sel_q][slot][BEAT_ROWS*index+row].re) <<< (WORK_FRAC - SAMPLE_FRAC);
              next_beat.entry[row][slot].im =
                  work_t'(column_q[read_sel_q][slot][BEAT_ROWS*index+row].im) <<< (WORK_FRAC - SAMPLE_FRAC);
            end else if (BEAT_ROWS * index + row == NUM_ANTENNAS + slot) begin
              next_beat.entry[row][slot].re = WORK_ONE;
            end
          end
        end
      end
    end
  end

  // load present columns only
  for (genvar slot = 0; slot < NUM_LAYERS; slot++) begin : g_slot
    always_ff @(posedge clk) begin
      if (stream_beat && !read_tag.hdr.marker && (layer_count_t'(slot) < read_tag.layers)) begin
        for (int row = 0; row < BEAT_ROWS; row++) begin
          front_step_beat.entry[row][slot] <= next_beat.entry[row][slot];
        end
      end
    end
  end

  if (NUM_LAYERS < LAYERS_MAX) begin : g_absent
    for (genvar slot = NUM_LAYERS; slot < LAYERS_MAX; slot++) begin : g_slot
      for (genvar row = 0; row < BEAT_ROWS; row++) begin : g_row
        assign front_step_beat.entry[row][slot] = '0;
      end
    end
  end

  // Only the tag is registered. The slots start in layer order, and every
  // result field starts at zero.
  always_ff @(posedge clk) begin
    if (start) begin
      start_tag_q <= read_tag;
    end
  end

  always_comb begin
    front_step_meta = '0;
    front_step_meta.hdr = start_tag_q.hdr;
    front_step_meta.layers = start_tag_q.layers;
    for (int slot = 0; slot < LAYERS_MAX; slot++) begin
      front_step_meta.slot_layer[slot] = layer_t'(slot);
    end
  end

  // beat flags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      front_step_valid <= 1'b0;
      front_step_first <= 1'b0;
      front_step_last  <= 1'b0;
    end else begin
      front_step_valid <= stream_beat;
      front_step_first <= start;
      front_step_last  <= stream_last;
    end
  end

  assign busy = partial_q || (full_q != '0) || streaming_q || front_step_valid || (reserved_q != '0);

endmodule
