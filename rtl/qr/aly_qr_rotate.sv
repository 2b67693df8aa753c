// QR rotator and RE pairing

module aly_qr_rotate
  import aly_pkg::*;
  import aly_qr_pkg::*;
#(
    parameter int unsigned NUM_LAYERS   = LAYERS_MAX,
    parameter int unsigned NUM_ANTENNAS = ANTENNAS_MAX
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     gate_open,
    input  job_t       [NUM_CTX-1:0] cfg_all_job,
    input  logic                     rd_qr_chan_valid,
    input  logic                     rd_qr_chan_ready,
    input  chan_item_t               rd_qr_chan_item,
    input  logic                     rd_qr_re_valid,
    output logic                     rd_qr_re_ready,
    input  re_item_t                 rd_qr_re_item,
    input  logic                     head_valid,
    input  qr_result_t               head,
    output logic                     head_release,
    output logic                     qr_disp_valid,
    input  logic                     qr_disp_ready,
    output rot_item_t                qr_disp_item,
    output logic                     busy
);

  localparam int unsigned HALF = (NUM_ANTENNAS + 1) / 2;
  localparam int unsigned CPROD_W = 2 * SAMPLE_W + 1;
  localparam int unsigned ROT_ACC_W = CPROD_W + 4;
  // The dispatcher pops an item only with the aly_lin item of its RE, up to
  // 19 cycles after the accept, so 10 entries cover the round trip at one RE
  // every 2 cycles and 2 more are margin.
  localparam int unsigned OUT_DEPTH = 12;
  localparam int unsigned OFF_COUNT = NUM_LAYERS * (NUM_LAYERS - 1) / 2;
  localparam int unsigned RESERVE_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned PASS_GROUPS_W = $clog2(SYMBOLS_MAX * SUBCARRIERS_MAX / 2 + 1);

  typedef struct packed {
    item_hdr_t hdr;
    subcarrier_t subcarrier;
    logic rotate;
    layer_count_t layers;
  } rot_tag_t;

  // output entries hold only the build's own layers
  typedef struct packed {
    item_hdr_t hdr;
    subcarrier_t subcarrier;
    tri_cplx_t [NUM_LAYERS-1:0] y_rot;
  } rot_head_t;

  typedef struct packed {
    logic [NUM_LAYERS-1:0][LAYER_W-1:0] perm;
    tri_t [NUM_LAYERS-1:0] r_diag;
    inv_t [NUM_LAYERS-1:0] r_diag_inv;
    tri_cplx_t [OFF_COUNT-1:0] r_off;
  } rot_tri_t;

  function automatic logic signed [ROT_ACC_W-1:0] round_saturate(
      logic signed [ROT_ACC_W-1:0] value);
    logic signed [ROT_ACC_W-1:0] rounded;
    logic signed [ROT_ACC_W-1:0] limit;
    rounded = (value + ROT_ACC_W'(1 << (QVEC_FRAC - 1))) >>> QVEC_FRAC;
    limit   = ROT_ACC_W'((1 << (TRI_W - 1)) - 1);
    if (rounded > limit) begin
      return limit;
    end else if (rounded < -limit) begin
      return -limit;
    end
    return rounded;
  endfunction

  // input classification
  job_t in_job;
  logic in_qr;
  logic in_marker;
  logic head_match;
  logic head_marker;
  logic head_usable;
  logic accept_rotate;
  logic accept_pass;
  logic accept;
  logic discard;
  logic drop;
  logic stage_free;
  logic credit;
  logic group_end;

  // groups of CP-OFDM jobs passed without QR
  job_t chan_job;
  logic chan_pass;
  logic pass_chan_accept;
  logic pass_group_close;
  logic in_pass;
  logic pass_first;
  logic pass_ahead;
  logic pass_closed;
  logic pass_start;
  logic pass_marker;
  logic [NUM_CTX-1:0][PASS_GROUPS_W-1:0] pass_ahead_q;
  logic [NUM_CTX-1:0] pass_closed_q;

  logic release_pending_q;
  logic [COUNT_W-1:0] re_count_q;
  logic [RESERVE_W-1:0] reserved_q;
  logic out_pop;

  assign in_job = cfg_all_job[rd_qr_re_item.hdr.ctx];
  assign in_qr = job_needs_qr(in_job);
  assign in_marker = rd_qr_re_item.hdr.marker;
  assign head_match = head_valid && (head.triangle.hdr.ctx == rd_qr_re_item.hdr.ctx);
  assign head_marker = head.triangle.hdr.marker;
  assign head_usable = head_match && !release_pending_q;

  // DFT-spread samples come from aly_white in whole symbols
  assign chan_job = cfg_all_job[rd_qr_chan_item.hdr.ctx];
  assign chan_pass = !job_needs_qr(chan_job) && !takes_dfts_path(chan_job);
  assign in_pass = !in_qr && !takes_dfts_path(in_job);

  // A DFT-spread symbol has one group for all M samples, so its last sample
  // ends the group whatever the job's channel-group size says.
  always_comb begin
    if (in_job.mode_dfts) begin
      group_end = rd_qr_re_item.hdr.symbol_last;
    end else begin
      group_end = re_count_q == COUNT_W'(gran_size(in_job.gran) - 1);
    end
  end

  // stage A is free unless it is about to run the second half of an RE
  logic a_valid_q;
  logic a_rotate_q;
  logic a_second_q;
  logic a_release_q;
  assign stage_free = !(a_valid_q && a_rotate_q && !a_second_q);
  assign credit = reserved_q != RESERVE_W'(OUT_DEPTH);

  // Route the RE: rotate, pass with zero payload, or drop an aborted group.
  // The first RE of a group whose job has no more complete groups is
  // dropped, because an abort cut its group short and aly_mmse drops the
  // same RE.
  always_comb begin
    accept_rotate = 1'b0;
    accept_pass = 1'b0;
    discard = 1'b0;
    drop = 1'b0;
    if (gate_open && rd_qr_re_valid) begin
      if (!in_qr) begin
        if (!in_pass) begin
          accept_pass = stage_free && credit;
        end else if (in_marker) begin
          accept_pass = stage_free && credit && pass_closed;
        end else if (pass_first && !pass_ahead) begin
          drop = pass_closed;
        end else begin
          accept_pass = stage_free && credit;
        end
      end else if (head_usable && in_marker) begin
        if (head_marker) begin
          accept_pass = stage_free && credit;
        end else begin
          // wait until stage A has taken the head's triangle
          discard = stage_free;
        end
      end else if (head_usable) begin
        if (head_marker) begin
          drop = 1'b1;
        end else begin
          accept_rotate = stage_free && credit;
        end
      end
    end
  end

  assign accept = accept_rotate || accept_pass;
  assign rd_qr_re_ready = accept || drop;

  // release the head after its last RE or with its marker
  assign head_release = (a_valid_q && a_rotate_q && a_second_q && a_release_q)
      || discard || (accept_pass && in_qr && in_marker);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_pending_q <= 1'b0;
      re_count_q <= '0;
    end else begin
      if (accept_rotate) begin
        if (group_end) begin
          re_count_q <= '0;
          release_pending_q <= 1'b1;
        end else if (!in_job.mode_dfts) begin
          re_count_q <= re_count_q + 1'b1;
        end
      end else if (discard || (accept_pass && (in_qr || in_pass) && in_marker)) begin
        re_count_q <= '0;
      end else if (accept_pass && in_pass) begin
        re_count_q <= group_end ? '0 : re_count_q + 1'b1;
      end
      if (a_valid_q && a_rotate_q && a_second_q && a_release_q) begin
        release_pending_q <= 1'b0;
      end
    end
  end

  // Track the complete groups of each CP-OFDM job passed without QR, so
  // that an RE whose group an abort cut short is dropped as for a job with
  // QR.
  assign pass_chan_accept = rd_qr_chan_valid && rd_qr_chan_ready && chan_pass;
  assign pass_group_close = pass_chan_accept && !rd_qr_chan_item.hdr.marker
      && rd_qr_chan_item.layer_last;
  assign pass_first = re_count_q == '0;
  assign pass_ahead = pass_ahead_q[rd_qr_re_item.hdr.ctx] != '0;
  assign pass_closed = pass_closed_q[rd_qr_re_item.hdr.ctx];
  assign pass_start = accept_pass && in_pass && !in_marker && pass_first;
  assign pass_marker = accept_pass && in_pass && in_marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_ahead_q  <= '0;
      pass_closed_q <= '0;
    end else begin
      for (int ctx = 0; ctx < NUM_CTX; ctx++) begin
        if (pass_marker && (rd_qr_re_item.hdr.ctx == ctx_t'(ctx))) begin
          pass_ahead_q[ctx]  <= '0;
          pass_closed_q[ctx] <= 1'b0;
        end else begin
          if (pass_group_close && (rd_qr_chan_item.hdr.ctx == ctx_t'(ctx))) begin
            if (!(pass_start && (rd_qr_re_item.hdr.ctx == ctx_t'(ctx)))) begin
              pass_ahead_q[ctx] <= pass_ahead_q[ctx] + 1'b1;
            end
          end else if (pass_start && (rd_qr_re_item.hdr.ctx == ctx_t'(ctx))) begin
            pass_ahead_q[ctx] <= pass_ahead_q[ctx] - 1'b1;
          end
          if (pass_chan_accept && rd_qr_chan_item.hdr.marker
              && (rd_qr_chan_item.hdr.ctx == ctx_t'(ctx))) begin
            pass_closed_q[ctx] <= 1'b1;
          end
        end
      end
    end
  end

  // Stage A: hold the RE for two cycles

  sample_cplx_t [NUM_ANTENNAS-1:0] y_a;
  rot_tag_t tag_a;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q   <= 1'b0;
      a_rotate_q  <= 1'b0;
      a_second_q  <= 1'b0;
      a_release_q <= 1'b0;
    end else begin
      if (a_valid_q && a_rotate_q && !a_second_q) begin
        a_second_q <= 1'b1;
      end else begin
        a_valid_q  <= accept;
        a_second_q <= 1'b0;
        if (accept) begin
          a_rotate_q  <= accept_rotate;
          a_release_q <= accept_rotate && group_end;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept_rotate) begin
      y_a <= rd_qr_re_item.y[NUM_ANTENNAS-1:0];
    end
    if (accept) begin
      tag_a.hdr <= rd_qr_re_item.hdr;
      tag_a.subcarrier <= rd_qr_re_item.subcarrier;
      tag_a.rotate <= accept_rotate;
      tag_a.layers <= in_job.layers;
    end
  end

  // Stage B: products of one half of the antennas

  logic a_last;
  logic signed [CPROD_W-1:0] prod_re_b[NUM_LAYERS][HALF];
  logic signed [CPROD_W-1:0] prod_im_b[NUM_LAYERS][HALF];
  logic b_valid_q;
  logic b_second_q;
  logic b_last_q;
  rot_tag_t tag_b;

  assign a_last = a_valid_q && (!a_rotate_q || a_second_q);

  for (genvar position = 0; position < NUM_LAYERS; position++) begin : g_prod
    for (genvar antenna = 0; antenna < HALF; antenna++) begin : g_antenna
      sample_cplx_t y;
      qvec_cplx_t   q;
      always_comb begin
        y = '0;
        q = '0;
        if (!a_second_q) begin
          y = y_a[antenna];
          q = head.q[position][antenna];
        end else if (HALF + antenna < NUM_ANTENNAS) begin
          y = y_a[HALF+antenna];
          q = head.q[position][HALF+antenna];
        end
      end

      always_ff @(posedge clk) begin
        if (a_valid_q && a_rotate_q && (layer_count_t'(position) < tag_a.layers)) begin
          prod_re_b[position][antenna] <= CPROD_W'(q.re * y.re) + CPROD_W'(q.im * y.im);
          prod_im_b[position][antenna] <= CPROD_W'(q.re * y.im) - CPROD_W'(q.im * y.re);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q  <= 1'b0;
      b_second_q <= 1'b0;
      b_last_q   <= 1'b0;
    end else begin
      b_valid_q  <= a_valid_q;
      b_second_q <= a_second_q;
      b_last_q   <= a_last;
    end
  end

  always_ff @(posedge clk) begin
    if (a_last) begin
      tag_b <= tag_a;
    end
  end

  // Stage C: sum over the antennas

  logic signed [ROT_ACC_W-1:0] acc_re_c[NUM_LAYERS];
  logic signed [ROT_ACC_W-1:0] acc_im_c[NUM_LAYERS];
  logic c_done_q;
  rot_tag_t tag_c;
  logic rotate_b;
  layer_count_t layers_b;
  logic [NUM_LAYERS-1:0] lane_en_b;

  // the tag of stage B loads on the last A cycle, so the first half still reads stage A
  assign rotate_b = b_last_q ? tag_b.rotate : tag_a.rotate;
  assign layers_b = b_last_q ? tag_b.layers : tag_a.layers;

  always_comb begin
    for (int position = 0; position < NUM_LAYERS; position++) begin
      lane_en_b[position] = b_valid_q && rotate_b && (layer_count_t'(position) < layers_b);
    end
  end

  for (genvar position = 0; position < NUM_LAYERS; position++) begin : g_acc
    logic signed [ROT_ACC_W-1:0] sum_re;
    logic signed [ROT_ACC_W-1:0] sum_im;
    always_comb begin
      sum_re = b_second_q ? acc_re_c[position] : '0;
      sum_im = b_second_q ? acc_im_c[position] : '0;
      for (int antenna = 0; antenna < HALF; antenna++) begin
        sum_re = sum_re + ROT_ACC_W'(prod_re_b[position][antenna]);
        sum_im = sum_im + ROT_ACC_W'(prod_im_b[position][antenna]);
      end
    end

    always_ff @(posedge clk) begin
      if (lane_en_b[position]) begin
        acc_re_c[position] <= sum_re;
        acc_im_c[position] <= sum_im;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_done_q <= 1'b0;
    end else begin
      c_done_q <= b_valid_q && b_last_q;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_q && b_last_q) begin
      tag_c <= tag_b;
    end
  end

  // Stage D: round into the output queues

  rot_head_t head_d;
  rot_head_t head_out;
  rot_tri_t tri_a;
  rot_tri_t tri_out;
  logic head_out_valid;
  logic tri_out_valid;

  always_comb begin
    head_d = '0;
    head_d.hdr = tag_c.hdr;
    head_d.subcarrier = tag_c.subcarrier;
    for (int position = 0; position < NUM_LAYERS; position++) begin
      if (tag_c.rotate && (layer_count_t'(position) < tag_c.layers)) begin
        head_d.y_rot[position].re = tri_t'(round_saturate(acc_re_c[position]));
        head_d.y_rot[position].im = tri_t'(round_saturate(acc_im_c[position]));
      end
    end
  end


  // the triangle is taken while the head is still in place
  always_comb begin
    int unsigned entry;
    tri_a = '0;
    entry = 0;
    if (a_rotate_q) begin
      for (int position = 0; position < NUM_LAYERS; position++) begin
        tri_a.perm[position] = head.triangle.perm[position];
        tri_a.r_diag[position] = head.triangle.r_diag[position];
        tri_a.r_diag_inv[position] = head.triangle.r_diag_inv[position];
      end
      for (int row = 0; row < NUM_LAYERS; row++) begin
        for (int col = row + 1; col < NUM_LAYERS; col++) begin
          tri_a.r_off[entry] = head.triangle.r_off[off_index(row, col)];
          entry++;
        end
      end
    end
  end

  // Keep the triangles in the RAM wrapper, because they are the wide part of
  // the entry. Its read register loads before the head reaches the output.
  aly_fifo_ram #(
      .WIDTH($bits(rot_tri_t)),
      .DEPTH(OUT_DEPTH)
  ) u_tri_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (a_last),
      .in_ready (),
      .in_data  (tri_a),
      .out_valid(tri_out_valid),
      .out_ready(out_pop),
      .out_data (tri_out),
      .count    ()
  );

  aly_fifo #(
      .WIDTH($bits(rot_head_t)),
      .DEPTH(OUT_DEPTH)
  ) u_head_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c_done_q),
      .in_ready (),
      .in_data  (head_d),
      .out_valid(head_out_valid),
      .out_ready(out_pop),
      .out_data (head_out),
      .count    ()
  );

  // output item
  assign qr_disp_valid = head_out_valid;
  assign out_pop = qr_disp_valid && qr_disp_ready;

  always_comb begin
    int unsigned entry;
    qr_disp_item = '0;
    qr_disp_item.hdr = head_out.hdr;
    qr_disp_item.subcarrier = head_out.subcarrier;
    for (int position = 0; position < NUM_LAYERS; position++) begin
      qr_disp_item.y_rot[position] = head_out.y_rot[position];
      qr_disp_item.perm[position] = tri_out.perm[position];
      qr_disp_item.r_diag[position] = tri_out.r_diag[position];
      qr_disp_item.r_diag_inv[position] = tri_out.r_diag_inv[position];
    end
    entry = 0;
    for (int row = 0; row < NUM_LAYERS; row++) begin
      for (int col = row + 1; col < NUM_LAYERS; col++) begin
        qr_disp_item.r_off[off_index(row, col)] = tri_out.r_off[entry];
        entry++;
      end
    end
  end

  // output space reserved at accept
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserved_q <= '0;
    end else if (accept != out_pop) begin
      reserved_q <= accept ? reserved_q + 1'b1 : reserved_q - 1'b1;
    end
  end

  assign busy = a_valid_q || b_valid_q || c_done_q || (reserved_q != '0) || release_pending_q
      || tri_out_valid;

endmodule
