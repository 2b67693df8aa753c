// Channel stream output

module aly_rd_chan
  import aly_pkg::*;
#(
    parameter int unsigned NUM_ANTENNAS = 8,
    localparam int unsigned PTR_W = CTX_W + 2,
    localparam int unsigned NORM_LEFT_W = 5,
    localparam int unsigned NORM_RIGHT_W = 6
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  job_t       [     NUM_CTX-1:0] cfg_all_job,
    input  ctx_t       [     NUM_CTX-1:0] queue_ctx,
    input  logic       [       PTR_W-1:0] queue_wr_ptr,
    input  logic       [     NUM_CTX-1:0] top_chan_aborted,
    input  logic       [     NUM_CTX-1:0] top_chan_received,
    input  logic       [     NUM_CTX-1:0] top_chan_drained,
    input  logic       [     NUM_CTX-1:0] top_chan_error,
    // staging
    input  logic                          fetch_chan_avail,
    output logic                          chan_fetch_read,
    output logic                          chan_fetch_release,
    input  logic       [  AXI_DATA_W-1:0] fetch_chan_data,
    // header parameters
    output logic                          chan_hdr_valid,
    output logic       [            39:0] chan_hdr_fields,
    input  logic                          hdr_param_valid,
    input  logic       [RSQRT_MANT_W-1:0] hdr_param_mant,
    input  logic       [ NORM_LEFT_W-1:0] hdr_chan_left,
    input  logic       [NORM_RIGHT_W-1:0] hdr_chan_right,
    input  logic                          re_chan_param_space,
    // stream
    output logic                          rd_chan_valid,
    input  logic                          rd_chan_ready,
    output chan_item_t                    rd_chan_item,
    // events
    output logic                          chan_top_data_done,
    output logic                          chan_top_marker_sent,
    output ctx_t                          chan_top_ctx,
    output ctx_t                          chan_top_marker_ctx,
    output logic                          busy
);

  localparam int unsigned RECORDS_PER_BEAT = 8 / NUM_ANTENNAS;
  localparam int unsigned RECORD_W = 32 * NUM_ANTENNAS;
  localparam int unsigned OUT_DEPTH = 5;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_HEADER,
    ST_PARAM,
    ST_DATA,
    ST_MARK
  } state_e;

  typedef struct packed {
    item_hdr_t hdr;
    group_t group;
    layer_t layer;
    logic layer_last;
  } chan_meta_t;

  localparam int unsigned META_W = $bits(chan_meta_t);

  state_e state_q;
  logic [PTR_W-1:0] ptr_q;
  ctx_t ctx_q;
  symbol_t symbol_q;
  group_t group_q;
  layer_t layer_q;
  logic half_q;
  group_t last_group_q;
  layer_t last_layer_q;
  logic [RSQRT_MANT_W-1:0] mant_q;
  logic [NORM_LEFT_W-1:0] left_q;
  logic [NORM_RIGHT_W-1:0] right_q;
  logic [OUT_COUNT_W-1:0] inflight_q;

  logic header_r1_q;
  logic valid_r1_q;
  logic half_r1_q;
  chan_meta_t meta_r1_q;

  ctx_t ctx;
  job_t job;
  logic aborted;
  group_t groups;
  logic space;
  logic item_last;
  logic symbol_last;
  logic issue_header;
  logic issue_data;
  logic issue_marker;
  chan_meta_t issue_meta;
  status_e marker_status;

  logic norm_valid;
  chan_meta_t norm_meta;
  sample_cplx_t [ANTENNAS_MAX-1:0] norm_samples;
  chan_item_t push_item;
  logic out_push_ready;
  logic [OUT_COUNT_W-1:0] out_count;

  assign ctx = ctx_q;
  assign job = cfg_all_job[ctx];
  assign aborted = top_chan_aborted[ctx];

  always_comb begin
    case (job.gran)
      GRAN_2:  groups = group_t'(job.num_prb) * group_t'(6);
      GRAN_4:  groups = group_t'(job.num_prb) * group_t'(3);
      GRAN_6:  groups = group_t'(job.num_prb) * group_t'(2);
      default: groups = group_t'(job.num_prb);
    endcase
  end

  // issue one header, column or marker per cycle
  assign space = (inflight_q + out_count) < OUT_COUNT_W'(OUT_DEPTH);
  assign item_last = (group_q == last_group_q) && (layer_q == last_layer_q);
  assign symbol_last = symbol_q == job.num_symbols - 1'b1;
  assign issue_header = (state_q == ST_HEADER) && !aborted && fetch_chan_avail
      && re_chan_param_space;
  assign issue_data = (state_q == ST_DATA) && !aborted && fetch_chan_avail && space;
  // An ABORTED marker waits for the job's outstanding bursts, because
  // software frees the input buffers on the job's record.
  assign issue_marker = (state_q == ST_MARK) && space
      && ((aborted && top_chan_drained[ctx]) || job.invalid || top_chan_received[ctx]);

  // The buffer output holds its beat until the next read, so the second
  // column of a shared beat is taken from it without another read.
  assign chan_fetch_read = issue_header || (issue_data && ((RECORDS_PER_BEAT == 1) || !half_q));
  assign chan_fetch_release = issue_header
      || (issue_data && ((RECORDS_PER_BEAT == 1) || half_q || item_last));

  always_comb begin
    if (aborted) begin
      marker_status = STATUS_ABORTED;
    end else if (job.invalid) begin
      marker_status = STATUS_INVALID;
    end else if (top_chan_error[ctx]) begin
      marker_status = STATUS_READ_ERROR;
    end else begin
      marker_status = STATUS_OK;
    end
  end

  always_comb begin
    issue_meta = '0;
    issue_meta.hdr.ctx = ctx;
    if (state_q == ST_MARK) begin
      issue_meta.hdr.marker = 1'b1;
      issue_meta.hdr.status = marker_status;
      issue_meta.hdr.field  = (marker_status == STATUS_INVALID) ? job.field : FIELD_NONE;
    end else begin
      issue_meta.hdr.symbol = symbol_q;
      issue_meta.hdr.symbol_first = (group_q == '0) && (layer_q == '0);
      issue_meta.hdr.symbol_last = item_last;
      issue_meta.group = group_q;
      issue_meta.layer = layer_q;
      issue_meta.layer_last = layer_q == last_layer_q;
    end
  end

  // walk jobs, symbols, groups and layers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      ptr_q   <= '0;
      ctx_q   <= '0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (ptr_q != queue_wr_ptr) begin
            state_q <= ST_LOAD;
            ctx_q   <= queue_ctx[ptr_q[CTX_W-1:0]];
          end
        end
        ST_LOAD: begin
          state_q <= (aborted || job.invalid) ? ST_MARK : ST_HEADER;
        end
        ST_HEADER: begin
          if (aborted) begin
            state_q <= ST_MARK;
          end else if (issue_header) begin
            state_q <= ST_PARAM;
          end
        end
        ST_PARAM: begin
          if (aborted) begin
            state_q <= ST_MARK;
          end else if (hdr_param_valid) begin
            state_q <= ST_DATA;
          end
        end
        ST_DATA: begin
          if (aborted) begin
            state_q <= ST_MARK;
          end else if (issue_data && item_last) begin
            state_q <= symbol_last ? ST_MARK : ST_HEADER;
          end
        end
        ST_MARK: begin
          if (issue_marker) begin
            state_q <= ST_IDLE;
            ptr_q   <= ptr_q + 1'b1;
          end
        end
        default: state_q <= ST_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_LOAD) begin
      symbol_q <= '0;
      last_group_q <= groups - 1'b1;
      last_layer_q <= layer_t'(job.layers - 1'b1);
    end
    if (hdr_param_valid) begin
      mant_q  <= hdr_param_mant;
      left_q  <= hdr_chan_left;
      right_q <= hdr_chan_right;
    end
    if (issue_header) begin
      group_q <= '0;
      layer_q <= '0;
      half_q  <= 1'b0;
    end
    if (issue_data) begin
      half_q <= !half_q;
      if (layer_q == last_layer_q) begin
        layer_q <= '0;
        group_q <= group_q + 1'b1;
      end else begin
        layer_q <= layer_q + 1'b1;
      end
      if (item_last) begin
        symbol_q <= symbol_q + 1'b1;
      end
    end
  end

  // items between issue and the output FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      header_r1_q <= 1'b0;
      valid_r1_q  <= 1'b0;
      inflight_q  <= '0;
    end else begin
      header_r1_q <= issue_header;
      valid_r1_q <= issue_data || issue_marker;
      inflight_q <= inflight_q + OUT_COUNT_W'(issue_data || issue_marker)
          - OUT_COUNT_W'(norm_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_data || issue_marker) begin
      meta_r1_q <= issue_meta;
      half_r1_q <= half_q && (RECORDS_PER_BEAT > 1);
    end
  end

  assign chan_hdr_valid  = header_r1_q;
  assign chan_hdr_fields = fetch_chan_data[39:0];

  // scale the column by the symbol's noise
  aly_rd_norm #(
      .NUM_ANTENNAS(NUM_ANTENNAS),
      .META_W      (META_W)
  ) u_norm (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_r1_q),
      .in_sample_en(!meta_r1_q.hdr.marker),
      .in_meta     (meta_r1_q),
      .in_record   (fetch_chan_data[half_r1_q*RECORD_W+:RECORD_W]),
      .in_mant     (mant_q),
      .in_left     (left_q),
      .in_right    (right_q),
      .out_valid   (norm_valid),
      .out_meta    (norm_meta),
      .out_samples (norm_samples)
  );

  always_comb begin
    push_item.hdr = norm_meta.hdr;
    push_item.group = norm_meta.group;
    push_item.layer = norm_meta.layer;
    push_item.layer_last = norm_meta.layer_last;
    push_item.h = norm_samples;
  end

  aly_fifo #(
      .WIDTH($bits(chan_item_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (norm_valid),
      .in_ready (out_push_ready),
      .in_data  (push_item),
      .out_valid(rd_chan_valid),
      .out_ready(rd_chan_ready),
      .out_data (rd_chan_item),
      .count    (out_count)
  );

  assign chan_top_data_done = issue_data && item_last && symbol_last;
  assign chan_top_ctx = ctx;
  assign chan_top_marker_sent = rd_chan_valid && rd_chan_ready && rd_chan_item.hdr.marker;
  assign chan_top_marker_ctx = rd_chan_item.hdr.ctx;
  assign busy = (state_q != ST_IDLE) || header_r1_q || valid_r1_q || (inflight_q != '0)
      || rd_chan_valid;

endmodule
