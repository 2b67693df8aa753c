// aly_qr testbench top

module tb_qr_top
  import aly_pkg::*;
#(
    parameter int unsigned NUM_LAYERS   = LAYERS_MAX,
    parameter int unsigned NUM_ANTENNAS = ANTENNAS_MAX
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               gate_open,
    output logic               busy,
    // context table fields that the unit reads
    input  logic               ctx_det_linear   [     NUM_CTX],
    input  logic        [ 2:0] ctx_layers       [     NUM_CTX],
    input  logic        [ 1:0] ctx_gran         [     NUM_CTX],
    input  logic               ctx_mode_dfts    [     NUM_CTX],
    input  logic        [ 8:0] ctx_num_prb      [     NUM_CTX],
    // chan stream
    input  logic               chan_valid,
    output logic               chan_ready,
    input  logic               chan_marker,
    input  logic        [ 2:0] chan_status,
    input  logic        [ 2:0] chan_ctx,
    input  logic        [ 3:0] chan_symbol,
    input  logic               chan_symbol_first,
    input  logic               chan_symbol_last,
    input  logic        [10:0] chan_group,
    input  logic        [ 1:0] chan_layer,
    input  logic               chan_layer_last,
    input  logic signed [17:0] chan_h_re        [ANTENNAS_MAX],
    input  logic signed [17:0] chan_h_im        [ANTENNAS_MAX],
    // re stream
    input  logic               re_valid,
    output logic               re_ready,
    input  logic               re_marker,
    input  logic        [ 2:0] re_status,
    input  logic        [ 2:0] re_ctx,
    input  logic        [ 3:0] re_symbol,
    input  logic               re_symbol_first,
    input  logic               re_symbol_last,
    input  logic        [11:0] re_subcarrier,
    input  logic signed [17:0] re_y_re          [ANTENNAS_MAX],
    input  logic signed [17:0] re_y_im          [ANTENNAS_MAX],
    // rot stream
    output logic               rot_valid,
    input  logic               rot_ready,
    output logic               rot_marker,
    output logic        [ 2:0] rot_status,
    output logic        [ 7:0] rot_field,
    output logic        [ 2:0] rot_ctx,
    output logic        [ 3:0] rot_symbol,
    output logic               rot_symbol_first,
    output logic               rot_symbol_last,
    output logic        [11:0] rot_subcarrier,
    output logic        [ 1:0] rot_perm         [  LAYERS_MAX],
    output logic signed [19:0] rot_y_re         [  LAYERS_MAX],
    output logic signed [19:0] rot_y_im         [  LAYERS_MAX],
    output logic signed [19:0] rot_r_diag       [  LAYERS_MAX],
    output logic        [17:0] rot_r_diag_inv   [  LAYERS_MAX],
    output logic signed [19:0] rot_r_off_re     [OFF_DIAG_MAX],
    output logic signed [19:0] rot_r_off_im     [OFF_DIAG_MAX]
);

  job_t [NUM_CTX-1:0] cfg_all_job;
  chan_item_t chan_item;
  re_item_t re_item;
  rot_item_t rot_item;

  // fill the context table
  always_comb begin
    cfg_all_job = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      cfg_all_job[c].det_linear = ctx_det_linear[c];
      cfg_all_job[c].layers = layer_count_t'(ctx_layers[c]);
      cfg_all_job[c].gran = gran_e'(ctx_gran[c]);
      cfg_all_job[c].mode_dfts = ctx_mode_dfts[c];
      cfg_all_job[c].num_prb = ctx_num_prb[c];
      cfg_all_job[c].kbest = KBEST_8;
    end
  end

  // pack the input items
  always_comb begin
    chan_item = '0;
    chan_item.hdr.marker = chan_marker;
    chan_item.hdr.status = status_e'(chan_status);
    chan_item.hdr.ctx = chan_ctx;
    chan_item.hdr.symbol = chan_symbol;
    chan_item.hdr.symbol_first = chan_symbol_first;
    chan_item.hdr.symbol_last = chan_symbol_last;
    chan_item.group = chan_group;
    chan_item.layer = chan_layer;
    chan_item.layer_last = chan_layer_last;
    for (int a = 0; a < ANTENNAS_MAX; a++) begin
      chan_item.h[a].re = chan_h_re[a];
      chan_item.h[a].im = chan_h_im[a];
    end
    re_item = '0;
    re_item.hdr.marker = re_marker;
    re_item.hdr.status = status_e'(re_status);
    re_item.hdr.ctx = re_ctx;
    re_item.hdr.symbol = re_symbol;
    re_item.hdr.symbol_first = re_symbol_first;
    re_item.hdr.symbol_last = re_symbol_last;
    re_item.subcarrier = re_subcarrier;
    for (int a = 0; a < ANTENNAS_MAX; a++) begin
      re_item.y[a].re = re_y_re[a];
      re_item.y[a].im = re_y_im[a];
    end
  end

  // unpack the output item
  always_comb begin
    rot_marker = rot_item.hdr.marker;
    rot_status = rot_item.hdr.status;
    rot_field = rot_item.hdr.field;
    rot_ctx = rot_item.hdr.ctx;
    rot_symbol = rot_item.hdr.symbol;
    rot_symbol_first = rot_item.hdr.symbol_first;
    rot_symbol_last = rot_item.hdr.symbol_last;
    rot_subcarrier = rot_item.subcarrier;
    for (int i = 0; i < LAYERS_MAX; i++) begin
      rot_perm[i] = rot_item.perm[i];
      rot_y_re[i] = rot_item.y_rot[i].re;
      rot_y_im[i] = rot_item.y_rot[i].im;
      rot_r_diag[i] = rot_item.r_diag[i];
      rot_r_diag_inv[i] = rot_item.r_diag_inv[i];
    end
    for (int i = 0; i < OFF_DIAG_MAX; i++) begin
      rot_r_off_re[i] = rot_item.r_off[i].re;
      rot_r_off_im[i] = rot_item.r_off[i].im;
    end
  end

  aly_qr #(
      .NUM_LAYERS  (NUM_LAYERS),
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_qr (
      .clk             (clk),
      .rst_n           (rst_n),
      .gate_open       (gate_open),
      .busy            (busy),
      .cfg_all_job     (cfg_all_job),
      .rd_qr_chan_valid(chan_valid),
      .rd_qr_chan_ready(chan_ready),
      .rd_qr_chan_item (chan_item),
      .rd_qr_re_valid  (re_valid),
      .rd_qr_re_ready  (re_ready),
      .rd_qr_re_item   (re_item),
      .qr_disp_valid   (rot_valid),
      .qr_disp_ready   (rot_ready),
      .qr_disp_item    (rot_item)
  );

endmodule
