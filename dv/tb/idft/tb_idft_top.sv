// aly_idft testbench top

module tb_idft_top
  import aly_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    gate_open,
    output logic                    busy,
    // context table fields that the unit reads
    input  logic        [      2:0] ctx_layers       [   NUM_CTX],
    input  logic        [PRB_W-1:0] ctx_num_prb      [   NUM_CTX],
    // eq stream
    input  logic                    eq_valid,
    output logic                    eq_ready,
    input  logic                    eq_marker,
    input  logic        [      2:0] eq_status,
    input  logic        [      7:0] eq_field,
    input  logic        [      2:0] eq_ctx,
    input  logic        [      3:0] eq_symbol,
    input  logic                    eq_symbol_first,
    input  logic                    eq_symbol_last,
    input  logic        [     11:0] eq_subcarrier,
    input  logic signed [     17:0] eq_x_re          [LAYERS_MAX],
    input  logic signed [     17:0] eq_x_im          [LAYERS_MAX],
    input  logic        [     17:0] eq_bias          [LAYERS_MAX],
    input  logic        [     17:0] eq_gain          [LAYERS_MAX],
    // time-sample stream
    output logic                    time_valid,
    input  logic                    time_ready,
    output logic                    time_marker,
    output logic        [      2:0] time_status,
    output logic        [      7:0] time_field,
    output logic        [      2:0] time_ctx,
    output logic        [      3:0] time_symbol,
    output logic                    time_symbol_first,
    output logic                    time_symbol_last,
    output logic        [     11:0] time_sample,
    output logic signed [     17:0] time_z_re        [LAYERS_MAX],
    output logic signed [     17:0] time_z_im        [LAYERS_MAX],
    output logic        [      4:0] time_exponent    [LAYERS_MAX]
);

  job_t [NUM_CTX-1:0] cfg_all_job;
  eq_item_t eq_item;
  idft_item_t time_item;

  // fill the context table
  always_comb begin
    cfg_all_job = '0;
    for (int c = 0; c < NUM_CTX; c++) begin
      cfg_all_job[c].mode_dfts = 1'b1;
      cfg_all_job[c].layers = layer_count_t'(ctx_layers[c]);
      cfg_all_job[c].num_prb = ctx_num_prb[c];
      cfg_all_job[c].num_symbols = symbol_t'(SYMBOLS_MAX);
      cfg_all_job[c].kbest = KBEST_8;
      cfg_all_job[c].gran = GRAN_12;
    end
  end

  // pack the input item
  always_comb begin
    eq_item = '0;
    eq_item.hdr.marker = eq_marker;
    eq_item.hdr.status = status_e'(eq_status);
    eq_item.hdr.field = field_e'(eq_field);
    eq_item.hdr.ctx = eq_ctx;
    eq_item.hdr.symbol = eq_symbol;
    eq_item.hdr.symbol_first = eq_symbol_first;
    eq_item.hdr.symbol_last = eq_symbol_last;
    eq_item.subcarrier = eq_subcarrier;
    for (int l = 0; l < LAYERS_MAX; l++) begin
      eq_item.x_eq[l].re = eq_x_re[l];
      eq_item.x_eq[l].im = eq_x_im[l];
      eq_item.bias[l] = eq_bias[l];
      eq_item.gain[l] = eq_gain[l];
    end
  end

  // unpack the output item
  always_comb begin
    time_marker = time_item.hdr.marker;
    time_status = time_item.hdr.status;
    time_field = time_item.hdr.field;
    time_ctx = time_item.hdr.ctx;
    time_symbol = time_item.hdr.symbol;
    time_symbol_first = time_item.hdr.symbol_first;
    time_symbol_last = time_item.hdr.symbol_last;
    time_sample = time_item.sample;
    for (int l = 0; l < LAYERS_MAX; l++) begin
      time_z_re[l] = time_item.z[l].re;
      time_z_im[l] = time_item.z[l].im;
      time_exponent[l] = time_item.exponent[l];
    end
  end

  aly_idft #(
      .NUM_LAYERS(LAYERS_MAX)
  ) u_idft (
      .clk             (clk),
      .rst_n           (rst_n),
      .gate_open       (gate_open),
      .busy            (busy),
      .cfg_all_job     (cfg_all_job),
      .mmse_idft_valid (eq_valid),
      .mmse_idft_ready (eq_ready),
      .mmse_idft_item  (eq_item),
      .idft_white_valid(time_valid),
      .idft_white_ready(time_ready),
      .idft_white_item (time_item)
  );

endmodule
