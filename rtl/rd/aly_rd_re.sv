// Resource element stream output

module aly_rd_re
  import aly_pkg::*;
#(
    parameter int unsigned NUM_ANTENNAS = 8,
    localparam int unsigned PTR_W = CTX_W + 2,
    localparam int unsigned NORM_LEFT_W = 5,
    localparam int unsigned NORM_RIGHT_W = 6
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  job_t     [     NUM_CTX-1:0] cfg_all_job,
    input  ctx_t     [     NUM_CTX-1:0] queue_ctx,
    input  logic     [       PTR_W-1:0] queue_wr_ptr,
    input  logic                        abort,
    input  logic     [     NUM_CTX-1:0] top_re_aborted,
    input  logic     [     NUM_CTX-1:0] top_re_received,
    input  logic     [     NUM_CTX-1:0] top_re_drained,
    input  logic     [     NUM_CTX-1:0] top_re_error,
    // staging
    input  logic                        fetch_re_avail,
    output logic                        re_fetch_read,
    output logic                        re_fetch_release,
    input  logic     [  AXI_DATA_W-1:0] fetch_re_data,
    // header parameters
    input  logic                        hdr_param_valid,
    input  logic     [RSQRT_MANT_W-1:0] hdr_param_mant,
    input  logic     [ NORM_LEFT_W-1:0] hdr_re_left,
    input  logic     [NORM_RIGHT_W-1:0] hdr_re_right,
    output logic                        re_chan_param_space,
    output logic                        re_top_param_empty,
    // stream
    output logic                        rd_re_valid,
    input  logic                        rd_re_ready,
    output re_item_t                    rd_re_item,
    // events
    output logic                        re_top_data_done,
    output logic                        re_top_marker_sent,
    output ctx_t                        re_top_ctx,
    output ctx_t                        re_top_marker_ctx,
    output logic                        busy
);

  localparam int unsigned RECORDS_PER_BEAT = 8 / NUM_ANTENNAS;
  localparam int unsigned RECORD_W = 32 * NUM_ANTENNAS;
  localparam int unsigned OUT_DEPTH = 5;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned PARAM_DEPTH = 4;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_LOAD,
    ST_DATA,
    ST_MARK
  } state_e;

  typedef struct packed {
    item_hdr_t   hdr;
    subcarrier_t subcarrier;
  } re_meta_t;

  typedef struct packed {
    logic [RSQRT_MANT_W-1:0] mant;
    logic [NORM_LEFT_W-1:0]  left;
    logic [NORM_RIGHT_W-1:0] right;
  } param_t;

  localparam int unsigned META_W = $bits(re_meta_t);

  state_e state_q;
  logic [PTR_W-1:0] ptr_q;
  ctx_t ctx_q;
  symbol_t symbol_q;
  subcarrier_t subcarrier_q;
  subcarrier_t last_subcarrier_q;
  logic [OUT_COUNT_W-1:0] inflight_q;

  logic valid_r1_q;
  logic half_r1_q;
  re_meta_t meta_r1_q;
  param_t param_r1_q;

  ctx_t ctx;
  job_t job;
  logic aborted;
  logic space;
  logic item_last;
  logic symbol_last;
  logic issue_data;
  logic issue_marker;
  re_meta_t issue_meta;
  status_e marker_status;

  param_t param_in;
  param_t param_head;
  logic param_valid;
  logic param_pop;
  logic param_push_ready;
  logic [$clog2(PARAM_DEPTH+1)-1:0] param_count;

  logic norm_valid;
  re_meta_t norm_meta;
  sample_cplx_t [ANTENNAS_MAX-1:0] norm_samples;
  re_item_t push_item;
  logic out_push_ready;
  logic [OUT_COUNT_W-1:0] out_count;

  assign ctx = ctx_q;
  assign job = cfg_all_job[ctx];
  assign aborted = top_re_aborted[ctx];

  // per-symbol parameters, produced by the channel side from the header
  assign param_in.mant = hdr_param_mant;
  assign param_in.left = hdr_re_left;
  assign param_in.right = hdr_re_right;
  assign param_pop = (issue_data && item_last) || (abort && param_valid);

  aly_fifo #(
      .WIDTH($bits(param_t)),
      .DEPTH(PARAM_DEPTH)
  ) u_param (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hdr_param_valid),
      .in_ready (param_push_ready),
      .in_data  (param_in),
      .out_valid(param_valid),
      .out_ready(param_pop),
      .out_data (param_head),
      .count    (param_count)
  );

  assign re_chan_param_space = param_push_ready;
  assign re_top_param_empty = !param_valid;

  // issue one RE or marker per cycle
  assign space = (inflight_q + out_count) < OUT_COUNT_W'(OUT_DEPTH);
  assign item_last = subcarrier_q == last_subcarrier_q;
  assign symbol_last = symbol_q == job.num_symbols - 1'b1;
  assign issue_data = (state_q == ST_DATA) && !aborted && fetch_re_avail && param_valid
      && !abort && space;
  // An ABORTED marker waits for the job's outstanding bursts, because
  // software frees the input buffers on the job's record.
  assign issue_marker = (state_q == ST_MARK) && space
      && ((aborted && top_re_drained[ctx]) || job.invalid || top_re_received[ctx]);

  // The buffer output holds its beat until the next read, so the second
  // record of a shared beat is taken from it without another read.
  assign re_fetch_read = issue_data && ((RECORDS_PER_BEAT == 1) || !subcarrier_q[0]);
  assign re_fetch_release = issue_data && ((RECORDS_PER_BEAT == 1) || subcarrier_q[0]);

  always_comb begin
    if (aborted) begin
      marker_status = STATUS_ABORTED;
    end else if (job.invalid) begin
      marker_status = STATUS_INVALID;
    end else if (top_re_error[ctx]) begin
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
      issue_meta.hdr.symbol_first = subcarrier_q == '0;
      issue_meta.hdr.symbol_last = item_last;
      issue_meta.subcarrier = subcarrier_q;
    end
  end

  // walk jobs, symbols and subcarriers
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
          state_q <= (aborted || job.invalid) ? ST_MARK : ST_DATA;
        end
        ST_DATA: begin
          if (aborted) begin
            state_q <= ST_MARK;
          end else if (issue_data && item_last && symbol_last) begin
            state_q <= ST_MARK;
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
      subcarrier_q <= '0;
      last_subcarrier_q <= subcarrier_t'(job.num_prb) * subcarrier_t'(12) - 1'b1;
    end
    if (issue_data) begin
      if (item_last) begin
        subcarrier_q <= '0;
        symbol_q <= symbol_q + 1'b1;
      end else begin
        subcarrier_q <= subcarrier_q + 1'b1;
      end
    end
  end

  // items between issue and the output FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r1_q <= 1'b0;
      inflight_q <= '0;
    end else begin
      valid_r1_q <= issue_data || issue_marker;
      inflight_q <= inflight_q + OUT_COUNT_W'(issue_data || issue_marker)
          - OUT_COUNT_W'(norm_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_data || issue_marker) begin
      meta_r1_q <= issue_meta;
      half_r1_q <= subcarrier_q[0] && (RECORDS_PER_BEAT > 1);
    end
    if (issue_data) begin
      param_r1_q <= param_head;
    end
  end

  // scale the RE by the symbol's noise
  aly_rd_norm #(
      .NUM_ANTENNAS(NUM_ANTENNAS),
      .META_W      (META_W)
  ) u_norm (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (valid_r1_q),
      .in_sample_en(!meta_r1_q.hdr.marker),
      .in_meta     (meta_r1_q),
      .in_record   (fetch_re_data[half_r1_q*RECORD_W+:RECORD_W]),
      .in_mant     (param_r1_q.mant),
      .in_left     (param_r1_q.left),
      .in_right    (param_r1_q.right),
      .out_valid   (norm_valid),
      .out_meta    (norm_meta),
      .out_samples (norm_samples)
  );

  always_comb begin
    push_item.hdr = norm_meta.hdr;
    push_item.subcarrier = norm_meta.subcarrier;
    push_item.y = norm_samples;
  end

  aly_fifo #(
      .WIDTH($bits(re_item_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (norm_valid),
      .in_ready (out_push_ready),
      .in_data  (push_item),
      .out_valid(rd_re_valid),
      .out_ready(rd_re_ready),
      .out_data (rd_re_item),
      .count    (out_count)
  );

  assign re_top_data_done = issue_data && item_last && symbol_last;
  assign re_top_ctx = ctx;
  assign re_top_marker_sent = rd_re_valid && rd_re_ready && rd_re_item.hdr.marker;
  assign re_top_marker_ctx = rd_re_item.hdr.ctx;
  assign busy = (state_q != ST_IDLE) || valid_r1_q || (inflight_q != '0) || rd_re_valid
      || param_valid;

endmodule
