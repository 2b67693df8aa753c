// Linear MMSE equalizer

module aly_mmse
  import aly_pkg::*;
  import aly_mmse_pkg::*;
#(
    parameter int unsigned NUM_LAYERS   = LAYERS_MAX,
    parameter int unsigned NUM_ANTENNAS = ANTENNAS_MAX,
    parameter bit          DFTS_EN      = 1'b1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     gate_open,
    output logic                     busy,
    input  job_t       [NUM_CTX-1:0] cfg_all_job,
    input  logic                     rd_mmse_chan_valid,
    output logic                     rd_mmse_chan_ready,
    input  chan_item_t               rd_mmse_chan_item,
    input  logic                     rd_mmse_re_valid,
    output logic                     rd_mmse_re_ready,
    input  re_item_t                 rd_mmse_re_item,
    output logic                     mmse_lin_valid,
    input  logic                     mmse_lin_ready,
    output eq_item_t                 mmse_lin_item,
    output logic                     mmse_idft_valid,
    input  logic                     mmse_idft_ready,
    output eq_item_t                 mmse_idft_item,
    output logic                     mmse_white_valid,
    input  logic                     mmse_white_ready,
    output ginv_item_t               mmse_white_item
);

  // group pipeline from the final Gram issue to the result FIFO
  localparam int unsigned PIPE_LATENCY = 4 + STEP_LATENCY * NUM_LAYERS + finish_latency(NUM_LAYERS);
  localparam int unsigned PAIRS = NUM_ANTENNAS / 2;
  localparam int unsigned COLUMNS_DEPTH = (5 + STEP_LATENCY * NUM_LAYERS + PAIRS) / GROUP_INTERVAL + 1;
  localparam int unsigned RESULT_DEPTH = (GROUP_INTERVAL + PIPE_LATENCY + GROUP_INTERVAL - 1) / GROUP_INTERVAL + 2;
  localparam int unsigned OUT_DEPTH = 8;
  localparam int unsigned GINV_OUT_DEPTH = 2;
  localparam int unsigned RESERVE_W = $clog2(RESULT_DEPTH + 1);
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned GAP_W = $clog2(GROUP_INTERVAL + 1);
  localparam int unsigned INFLIGHT_W = 3;
  // counts the REs of a group, up to twelve
  localparam int unsigned GROUP_COUNT_W = 4;
  localparam int unsigned PASS_GROUPS_W = $clog2(SYMBOLS_MAX * SUBCARRIERS_MAX / 2 + 1);
  localparam int unsigned TRI_BUILD = NUM_LAYERS * (NUM_LAYERS + 1) / 2;

  // RAM words of the column and result FIFOs, lanes of the build only
  typedef struct packed {
    layer_count_t layers;
    sample_cplx_t [NUM_LAYERS-1:0][NUM_ANTENNAS-1:0] h;
  } columns_word_t;

  typedef struct packed {
    logic marker;
    ctx_t ctx;
    layer_count_t layers;
    weight_cplx_t [NUM_ANTENNAS-1:0][NUM_LAYERS-1:0] b;
    vinv_cplx_t [TRI_BUILD-1:0] v;
    bias_t [NUM_LAYERS-1:0] bias;
    gain_t [NUM_LAYERS-1:0] gain;
  } result_word_t;

  // positions in the triangle and above the diagonal of the build's layers
  function automatic int unsigned word_tri_index(int unsigned row, int unsigned col);
    return row * NUM_LAYERS - row * (row - 1) / 2 + col - row;
  endfunction

  function automatic int unsigned word_off_index(int unsigned row, int unsigned col);
    return row * (2 * NUM_LAYERS - row - 1) / 2 + col - row - 1;
  endfunction

  logic alive_q;
  logic port_open;

  // channel side
  job_t chan_job;
  logic chan_active;
  logic chan_first;
  logic chan_marker;
  logic [1:0] chan_issues;
  logic chan_accept;
  logic column_accept;
  logic marker_accept;
  logic [1:0] issue_left;
  logic final_issue;
  logic [GAP_W-1:0] gap_q;
  logic [GAP_W-1:0] gap_now;
  logic group_partial_q;
  logic [RESERVE_W-1:0] reserved_q;
  logic reserve_take;
  logic reserve_free;

  logic marker_valid_q[PIPE_LATENCY];
  ctx_t marker_ctx_q[PIPE_LATENCY];

  columns_t columns_in;
  columns_t columns_head;
  columns_word_t columns_word_in;
  columns_word_t columns_word_head;
  logic columns_push;
  logic columns_pop;
  logic columns_ready;
  logic columns_valid;
  logic [$clog2(COLUMNS_DEPTH+1)-1:0] columns_count;

  logic step_start[NUM_LAYERS+1];
  layer_count_t step_layers[NUM_LAYERS+1];
  chol_state_t step_state[NUM_LAYERS+1];

  logic finish_push;
  group_result_t finish_result;
  logic [LAYERS_MAX-1:0][DIAG_W-1:0] finish_diag;
  layer_count_t finish_layers;
  group_result_t result_in;
  group_result_t result_head;
  result_word_t result_word_in;
  result_word_t result_word_head;
  logic result_push;
  logic result_ready;
  logic result_valid;
  logic result_pop;
  logic [$clog2(RESULT_DEPTH+1)-1:0] result_count;

  // RE side
  job_t re_job;
  logic re_active;
  logic re_marker;
  logic re_first;
  logic [GROUP_COUNT_W-1:0] group_count_q;
  logic credit_ok;
  logic re_accept;
  logic re_drop;
  logic flush_pop;
  logic [INFLIGHT_W-1:0] inflight;
  group_context_t head_context;
  logic apply_valid;
  eq_item_t apply_item;
  logic out_ready;
  logic slot_free;
  logic [OUT_COUNT_W-1:0] out_count;
  logic out_valid;
  logic out_pop;
  logic out_dfts;
  logic apply_dfts;
  eq_item_t out_item;

  // groups of jobs passed without MMSE
  logic [NUM_CTX-1:0][PASS_GROUPS_W-1:0] pass_ahead_q;
  logic [NUM_CTX-1:0] pass_closed_q;
  logic [GROUP_COUNT_W-1:0] pass_count_q;
  logic pass_chan_accept;
  logic pass_group_close;
  logic pass_first;
  logic pass_ahead;
  logic pass_closed;
  logic pass_start;
  logic pass_marker;

  // DFT-spread side
  logic chan_dfts;
  logic re_dfts;
  logic ginv_room;
  logic ginv_busy;
  logic mode_ready;
  logic mode_valid;
  logic tag_push;
  logic tag_ready;
  logic tag_valid;
  logic ginv_done;
  logic ginv_ready;
  logic ginv_valid;
  logic ginv_pop;

  // The gate is open during reset, so the inputs also wait for the first
  // edge after reset to avoid a handshake that the unit does not see.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign port_open = gate_open && alive_q;

  // job lookups
  assign chan_job = cfg_all_job[rd_mmse_chan_item.hdr.ctx];
  assign chan_dfts = DFTS_EN && takes_dfts_path(chan_job);
  assign chan_active = job_needs_mmse(
      chan_job.det_linear, chan_job.layers, chan_job.seed_en
  ) || chan_dfts;
  assign chan_marker = rd_mmse_chan_item.hdr.marker;
  assign chan_first = rd_mmse_chan_item.layer == '0;
  assign chan_issues = 2'(rd_mmse_chan_item.layer >> 1) + 2'd1;
  assign gap_now = final_issue ? GAP_W'(GROUP_INTERVAL) : gap_q;

  // Channel columns of jobs without MMSE are dropped. A column waits for the
  // issue slots, a new group for a result slot, and a group's last column
  // until its final issue is at least six cycles after the previous one.
  always_comb begin
    if (!chan_active) begin
      rd_mmse_chan_ready = port_open;
    end else if (chan_marker) begin
      rd_mmse_chan_ready = port_open && (issue_left == '0)
          && (group_partial_q || (reserved_q < RESERVE_W'(RESULT_DEPTH)));
    end else begin
      rd_mmse_chan_ready = port_open && (issue_left <= 2'd1)
          && (!chan_first || (reserved_q < RESERVE_W'(RESULT_DEPTH)))
          && (!rd_mmse_chan_item.layer_last || (gap_now <= GAP_W'(chan_issues)));
    end
  end

  assign chan_accept   = rd_mmse_chan_valid && rd_mmse_chan_ready && chan_active;
  assign column_accept = chan_accept && !chan_marker;
  assign marker_accept = chan_accept && chan_marker;

  // group spacing and result reservations
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= '0;
      group_partial_q <= 1'b0;
      reserved_q <= '0;
    end else begin
      if (final_issue) begin
        gap_q <= GAP_W'(GROUP_INTERVAL - 1);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
      if (marker_accept || (column_accept && rd_mmse_chan_item.layer_last)) begin
        group_partial_q <= 1'b0;
      end else if (column_accept) begin
        group_partial_q <= 1'b1;
      end
      if (reserve_take != reserve_free) begin
        reserved_q <= reserve_take ? reserved_q + 1'b1 : reserved_q - 1'b1;
      end
    end
  end

  assign reserve_take = (column_accept && chan_first) || (marker_accept && !group_partial_q);
  assign reserve_free = result_pop;

  // Gram matrix
  aly_mmse_gram #(
      .NUM_LAYERS  (NUM_LAYERS),
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_gram (
      .clk          (clk),
      .rst_n        (rst_n),
      .column_accept(column_accept),
      .column_layer (rd_mmse_chan_item.layer),
      .column_last  (rd_mmse_chan_item.layer_last),
      .column_h     (rd_mmse_chan_item.h),
      .issue_left   (issue_left),
      .final_issue  (final_issue),
      .columns      (columns_in),
      .start        (step_start[0]),
      .matrix_layers(step_layers[0]),
      .matrix       (step_state[0].s)
  );

  // The first step starts with no inverse factor or sums.
  assign step_state[0].n = '0;
  assign step_state[0].v = '0;

  // channel columns wait here for the weight stage
  assign columns_push = final_issue;

  aly_fifo_ram #(
      .WIDTH($bits(columns_word_t)),
      .DEPTH(COLUMNS_DEPTH)
  ) u_columns_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (columns_push),
      .in_ready (columns_ready),
      .in_data  (columns_word_in),
      .out_valid(columns_valid),
      .out_ready(columns_pop),
      .out_data (columns_word_head),
      .count    (columns_count)
  );

  // Cholesky steps
  for (genvar step = 0; step < NUM_LAYERS; step++) begin : g_step
    aly_mmse_step #(
        .NUM_LAYERS(NUM_LAYERS),
        .STEP      (step)
    ) u_step (
        .clk       (clk),
        .rst_n     (rst_n),
        .start     (step_start[step]),
        .layers_in (step_layers[step]),
        .state_in  (step_state[step]),
        .done      (step_start[step+1]),
        .layers_out(step_layers[step+1]),
        .state_out (step_state[step+1])
    );
  end

  aly_mmse_finish #(
      .NUM_LAYERS  (NUM_LAYERS),
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_finish (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (step_start[NUM_LAYERS]),
      .vinv       (step_state[NUM_LAYERS].v),
      .columns    (columns_head),
      .columns_pop(columns_pop),
      .push       (finish_push),
      .result     (finish_result),
      .diag       (finish_diag),
      .layers     (finish_layers)
  );

  // Markers take the same latency as a group, so they reach the result
  // FIFO behind the job's last group.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < PIPE_LATENCY; stage++) begin
        marker_valid_q[stage] <= 1'b0;
      end
    end else begin
      marker_valid_q[0] <= marker_accept;
      for (int stage = 1; stage < PIPE_LATENCY; stage++) begin
        marker_valid_q[stage] <= marker_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (marker_accept) begin
      marker_ctx_q[0] <= rd_mmse_chan_item.hdr.ctx;
    end
    for (int stage = 1; stage < PIPE_LATENCY; stage++) begin
      if (marker_valid_q[stage-1]) begin
        marker_ctx_q[stage] <= marker_ctx_q[stage-1];
      end
    end
  end

  // group results
  always_comb begin
    result_in = finish_result;
    if (marker_valid_q[PIPE_LATENCY-1]) begin
      result_in = '0;
      result_in.marker = 1'b1;
      result_in.ctx = marker_ctx_q[PIPE_LATENCY-1];
    end
  end

  assign result_push = finish_push || marker_valid_q[PIPE_LATENCY-1];

  aly_fifo_ram #(
      .WIDTH($bits(result_word_t)),
      .DEPTH(RESULT_DEPTH)
  ) u_result_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (result_push),
      .in_ready (result_ready),
      .in_data  (result_word_in),
      .out_valid(result_valid),
      .out_ready(result_pop),
      .out_data (result_word_head),
      .count    (result_count)
  );

  // Pack the lanes of the build into the RAM words and clear the other
  // lanes after them.
  always_comb begin
    columns_word_in.layers = columns_in.layers;
    columns_head = '0;
    columns_head.layers = columns_word_head.layers;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        columns_word_in.h[l][a] = columns_in.h[l][a];
        columns_head.h[l][a] = columns_word_head.h[l][a];
      end
    end
  end

  always_comb begin
    result_word_in.marker = result_in.marker;
    result_word_in.ctx = result_in.ctx;
    result_word_in.layers = result_in.layers;
    result_head = '0;
    result_head.marker = result_word_head.marker;
    result_head.ctx = result_word_head.ctx;
    result_head.layers = result_word_head.layers;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      for (int a = 0; a < NUM_ANTENNAS; a++) begin
        result_word_in.b[a][l] = result_in.b[a][l];
        result_head.b[a][l] = result_word_head.b[a][l];
      end
      for (int j = l; j < NUM_LAYERS; j++) begin
        result_word_in.v[word_tri_index(l, j)] = result_in.v[tri_index(l, j)];
        result_head.v[tri_index(l, j)] = result_word_head.v[word_tri_index(l, j)];
      end
      result_word_in.bias[l] = result_in.bias[l];
      result_word_in.gain[l] = result_in.gain[l];
      result_head.bias[l] = result_word_head.bias[l];
      result_head.gain[l] = result_word_head.gain[l];
    end
  end

  // RE side
  assign head_context.layers = result_head.layers;
  assign head_context.v = result_head.v;
  assign head_context.bias = result_head.bias;
  assign head_context.gain = result_head.gain;
  assign re_job = cfg_all_job[rd_mmse_re_item.hdr.ctx];
  assign re_dfts = DFTS_EN && takes_dfts_path(re_job);
  assign re_active = job_needs_mmse(re_job.det_linear, re_job.layers, re_job.seed_en) || re_dfts;
  assign re_marker = rd_mmse_re_item.hdr.marker;
  assign re_first = group_count_q == '0;
  assign credit_ok = slot_free && ((32'(out_count) + 32'(inflight)) < OUT_DEPTH);

  // An RE takes its group's result from the head; a marker pops up to and
  // including its own channel marker, which discards the rest of an
  // aborted job. Items that send on the ginv stream also need its room.
  // The first RE of a group that finds its own job's channel marker at the
  // head is dropped, because an abort cut its group short and aly_qr drops
  // the same RE.
  always_comb begin
    if (!re_active) begin
      if (re_marker) begin
        rd_mmse_re_ready = port_open && credit_ok && pass_closed;
      end else if (pass_first && !pass_ahead) begin
        rd_mmse_re_ready = port_open && pass_closed;
      end else begin
        rd_mmse_re_ready = port_open && credit_ok;
      end
    end else if (re_marker) begin
      rd_mmse_re_ready = port_open && credit_ok && result_valid && result_head.marker
          && (!re_dfts || ginv_room);
    end else if (re_first && result_valid && result_head.marker) begin
      rd_mmse_re_ready = port_open;
    end else begin
      rd_mmse_re_ready = port_open && credit_ok
          && (!re_first || (result_valid && !result_head.marker && (!re_dfts || ginv_room)));
    end
  end

  assign re_drop = rd_mmse_re_valid && rd_mmse_re_ready && !re_marker && (re_active
      ? (re_first && result_head.marker) : (pass_first && !pass_ahead));
  assign re_accept = rd_mmse_re_valid && rd_mmse_re_ready && !re_drop;
  assign flush_pop = port_open && rd_mmse_re_valid && re_active && re_marker
      && result_valid && !result_head.marker;
  assign result_pop = (re_accept && re_active && (re_marker || re_first)) || flush_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_count_q <= '0;
    end else if (re_accept && re_active) begin
      if (re_marker || (group_count_q + 1'b1 == gran_size(re_job.gran))) begin
        group_count_q <= '0;
      end else begin
        group_count_q <= group_count_q + 1'b1;
      end
    end
  end

  // Track the complete groups of each job passed without MMSE, so that an
  // RE whose group an abort cut short is dropped as for a job with MMSE.
  assign pass_chan_accept = rd_mmse_chan_valid && rd_mmse_chan_ready && !chan_active;
  assign pass_group_close = pass_chan_accept && !chan_marker && rd_mmse_chan_item.layer_last;
  assign pass_first = pass_count_q == '0;
  assign pass_ahead = pass_ahead_q[rd_mmse_re_item.hdr.ctx] != '0;
  assign pass_closed = pass_closed_q[rd_mmse_re_item.hdr.ctx];
  assign pass_start = re_accept && !re_active && !re_marker && pass_first;
  assign pass_marker = re_accept && !re_active && re_marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_ahead_q  <= '0;
      pass_closed_q <= '0;
      pass_count_q  <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (pass_marker && (rd_mmse_re_item.hdr.ctx == ctx_t'(ctx))) begin
          pass_ahead_q[ctx]  <= '0;
          pass_closed_q[ctx] <= 1'b0;
        end else begin
          if (pass_group_close && (rd_mmse_chan_item.hdr.ctx == ctx_t'(ctx))) begin
            if (!(pass_start && (rd_mmse_re_item.hdr.ctx == ctx_t'(ctx)))) begin
              pass_ahead_q[ctx] <= pass_ahead_q[ctx] + 1'b1;
            end
          end else if (pass_start && (rd_mmse_re_item.hdr.ctx == ctx_t'(ctx))) begin
            pass_ahead_q[ctx] <= pass_ahead_q[ctx] - 1'b1;
          end
          if (pass_chan_accept && chan_marker && (rd_mmse_chan_item.hdr.ctx == ctx_t'(ctx))) begin
            pass_closed_q[ctx] <= 1'b1;
          end
        end
      end
      if (pass_marker) begin
        pass_count_q <= '0;
      end else if (re_accept && !re_active) begin
        if (pass_count_q + 1'b1 == gran_size(re_job.gran)) begin
          pass_count_q <= '0;
        end else begin
          pass_count_q <= pass_count_q + 1'b1;
        end
      end
    end
  end

  aly_mmse_apply #(
      .NUM_LAYERS  (NUM_LAYERS),
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_apply (
      .clk          (clk),
      .rst_n        (rst_n),
      .accept       (re_accept),
      .accept_data  (re_accept && re_active && !re_marker),
      .accept_first (re_accept && re_active && !re_marker && re_first),
      .in_hdr       (rd_mmse_re_item.hdr),
      .in_subcarrier(rd_mmse_re_item.subcarrier),
      .in_y         (rd_mmse_re_item.y),
      .group_weight (result_head.b),
      .group_context(head_context),
      .out_valid    (apply_valid),
      .out_item     (apply_item),
      .inflight     (inflight),
      .slot_free    (slot_free)
  );

  // Route eq items by the job's mode, decided as they enter the output FIFO
  // so that no path runs from the context table to an output valid. An
  // INVALID job carries only its markers, which take the CP-OFDM path in
  // every build.
  assign apply_dfts = DFTS_EN && takes_dfts_path(cfg_all_job[apply_item.hdr.ctx]);

  // output FIFO, never full because of the credit check
  aly_fifo #(
      .WIDTH($bits(eq_item_t) + 1),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (apply_valid),
      .in_ready (out_ready),
      .in_data  ({apply_dfts, apply_item}),
      .out_valid(out_valid),
      .out_ready(out_pop),
      .out_data ({out_dfts, out_item}),
      .count    (out_count)
  );

  assign out_pop = out_dfts ? mmse_idft_ready : mmse_lin_ready;
  assign mmse_lin_valid = out_valid && !out_dfts;
  assign mmse_lin_item = out_item;

  if (DFTS_EN) begin : g_dfts
    localparam int unsigned TAG_DEPTH = PIPE_LATENCY / GROUP_INTERVAL + 1;

    typedef struct packed {
      item_hdr_t hdr;
      group_t group;
    } tag_t;

    localparam int unsigned OFF_BUILD = NUM_LAYERS * (NUM_LAYERS - 1) / 2;
    localparam int unsigned OFF_DEPTH = (OFF_BUILD > 0) ? OFF_BUILD : 1;

    typedef struct packed {
      tag_t tag;
      ginv_diag_t [LAYERS_MAX-1:0] diag;
      ginv_cplx_t [OFF_DIAG_MAX-1:0] off;
    } ginv_entry_t;

    typedef struct packed {
      tag_t tag;
      ginv_diag_t [NUM_LAYERS-1:0] diag;
      ginv_cplx_t [OFF_DEPTH-1:0] off;
    } ginv_word_t;

    logic group_dfts_q;
    tag_t group_tag_q;
    logic mode_head;
    logic [$clog2(TAG_DEPTH+1)-1:0] mode_count;
    tag_t tag_head;
    logic [$clog2(TAG_DEPTH+1)-1:0] tag_count;
    logic ginv_start;
    ginv_entry_t ginv_result;
    ginv_entry_t ginv_head;
    ginv_word_t ginv_word_in;
    ginv_word_t ginv_word_head;
    logic [$clog2(RESULT_DEPTH+1)-1:0] ginv_count;
    ginv_item_t ginv_in;
    logic ginv_push;
    logic [$clog2(GINV_OUT_DEPTH+1)-1:0] ginv_out_count;

    // header of the group being read, from its first and last columns
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        group_dfts_q <= 1'b0;
      end else if (column_accept && chan_first) begin
        group_dfts_q <= chan_dfts;
      end
    end

    always_ff @(posedge clk) begin
      if (column_accept && chan_dfts && chan_first) begin
        group_tag_q.hdr   <= rd_mmse_chan_item.hdr;
        group_tag_q.group <= rd_mmse_chan_item.group;
      end
      if (column_accept && chan_dfts && rd_mmse_chan_item.layer_last) begin
        group_tag_q.hdr.symbol_last <= rd_mmse_chan_item.hdr.symbol_last;
      end
    end

    // Every group leaves its mode bit for the start of the inverse, and a
    // DFT-spread group its header for the ginv FIFO.
    aly_fifo #(
        .WIDTH(1),
        .DEPTH(TAG_DEPTH)
    ) u_mode_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (final_issue),
        .in_ready (mode_ready),
        .in_data  (group_dfts_q),
        .out_valid(mode_valid),
        .out_ready(step_start[NUM_LAYERS]),
        .out_data (mode_head),
        .count    (mode_count)
    );

    assign tag_push = final_issue && group_dfts_q;

    aly_fifo #(
        .WIDTH($bits(tag_t)),
        .DEPTH(TAG_DEPTH)
    ) u_tag_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (tag_push),
        .in_ready (tag_ready),
        .in_data  (group_tag_q),
        .out_valid(tag_valid),
        .out_ready(ginv_done),
        .out_data (tag_head),
        .count    (tag_count)
    );

    // group inverse
    assign ginv_start = step_start[NUM_LAYERS] && mode_head;

    aly_mmse_ginv #(
        .NUM_LAYERS(NUM_LAYERS)
    ) u_ginv (
        .clk         (clk),
        .rst_n       (rst_n),
        .start       (ginv_start),
        .start_layers(columns_head.layers),
        .vinv        (step_state[NUM_LAYERS].v),
        .diag        (finish_diag),
        .layers      (finish_layers),
        .push        (ginv_done),
        .ginv_diag   (ginv_result.diag),
        .ginv_off    (ginv_result.off)
    );

    assign ginv_result.tag = tag_head;

    // The inverses wait beside the group results. Only DFT-spread groups
    // are written, and the RE side pops them with their group results.
    aly_fifo_ram #(
        .WIDTH($bits(ginv_word_t)),
        .DEPTH(RESULT_DEPTH)
    ) u_ginv_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (ginv_done),
        .in_ready (ginv_ready),
        .in_data  (ginv_word_in),
        .out_valid(ginv_valid),
        .out_ready(ginv_pop),
        .out_data (ginv_word_head),
        .count    (ginv_count)
    );

    // pack the inverse of the build's layers
    always_comb begin
      ginv_word_in = '0;
      ginv_word_in.tag = ginv_result.tag;
      ginv_head = '0;
      ginv_head.tag = ginv_word_head.tag;
      for (int i = 0; i < NUM_LAYERS; i++) begin
        ginv_word_in.diag[i] = ginv_result.diag[i];
        ginv_head.diag[i] = ginv_word_head.diag[i];
        for (int j = i + 1; j < NUM_LAYERS; j++) begin
          ginv_word_in.off[word_off_index(i, j)] = ginv_result.off[off_index(i, j)];
          ginv_head.off[off_index(i, j)] = ginv_word_head.off[word_off_index(i, j)];
        end
      end
    end

    assign ginv_pop = result_pop && re_dfts && !result_head.marker;

    // A group's inverse leaves with its first RE, and the job's marker with
    // its RE marker.
    always_comb begin
      ginv_in = '0;
      if (re_marker) begin
        ginv_in.hdr = rd_mmse_re_item.hdr;
      end else begin
        ginv_in.hdr   = ginv_head.tag.hdr;
        ginv_in.group = ginv_head.tag.group;
        ginv_in.diag  = ginv_head.diag;
        ginv_in.off   = ginv_head.off;
      end
    end

    assign ginv_push = re_accept && re_dfts && (re_marker || re_first);

    aly_fifo #(
        .WIDTH($bits(ginv_item_t)),
        .DEPTH(GINV_OUT_DEPTH)
    ) u_ginv_out_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (ginv_push),
        .in_ready (ginv_room),
        .in_data  (ginv_in),
        .out_valid(mmse_white_valid),
        .out_ready(mmse_white_ready),
        .out_data (mmse_white_item),
        .count    (ginv_out_count)
    );

    // eq items of DFT-spread jobs
    assign mmse_idft_valid = out_valid && out_dfts;
    assign mmse_idft_item = out_item;

    assign ginv_busy = (ginv_out_count != '0) || (ginv_count != '0) || (tag_count != '0)
        || (mode_count != '0);
  end else begin : g_no_dfts
    assign mmse_idft_valid = 1'b0;
    assign mmse_idft_item = '0;
    assign mmse_white_valid = 1'b0;
    assign mmse_white_item = '0;
    assign ginv_room = 1'b1;
    assign ginv_busy = 1'b0;
    assign mode_ready = 1'b1;
    assign mode_valid = 1'b0;
    assign tag_push = 1'b0;
    assign tag_ready = 1'b1;
    assign tag_valid = 1'b0;
    assign ginv_done = 1'b0;
    assign ginv_ready = 1'b1;
    assign ginv_valid = 1'b0;
    assign ginv_pop = 1'b0;
  end

  assign busy = (issue_left != '0) || group_partial_q || (reserved_q != '0)
      || (inflight != '0) || (out_count != '0) || (group_count_q != '0) || ginv_busy;

endmodule
