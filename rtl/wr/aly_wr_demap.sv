// Layer-to-codeword demapping

module aly_wr_demap
  import aly_pkg::*;
  import aly_wr_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    gate_open,
    input  job_t      [NUM_CTX-1:0] cfg_all_job,
    input  logic                    llr_wr_valid,
    output logic                    llr_wr_ready,
    input  llr_item_t               llr_wr_item,
    output logic                    demap_pack_valid,
    input  logic                    demap_pack_ready,
    output demap_t                  demap_pack_item
);

  logic two_cw;
  layer_count_t job_layers;
  mod_e mod0;
  mod_e mod1;
  layer_count_t layers;
  layer_count_t layers0;
  logic [CW_COUNT_W-1:0] count0;
  logic [CW_COUNT_W-1:0] count1;
  llr_t [CW0_BYTES_MAX-1:0] bytes0;
  llr_t [CW1_BYTES_MAX-1:0] bytes1;
  logic live_q;
  logic take;
  logic take_data;

  assign two_cw = cfg_all_job[llr_wr_item.hdr.ctx].two_cw;
  assign job_layers = cfg_all_job[llr_wr_item.hdr.ctx].layers;
  assign mod0 = cfg_all_job[llr_wr_item.hdr.ctx].mod0;
  assign mod1 = cfg_all_job[llr_wr_item.hdr.ctx].mod1;
  assign layers = (job_layers > layer_count_t'(NUM_LAYERS)) ? layer_count_t'(NUM_LAYERS) : job_layers;
  assign layers0 = two_cw ? layers >> 1 : layers;

  // count bytes per codeword
  always_comb begin
    count0 = CW_COUNT_W'(layers0) * CW_COUNT_W'(mod_bits(mod0));
    count1 = '0;
    if (two_cw) begin
      count1 = CW_COUNT_W'(layers - layers0) * CW_COUNT_W'(mod_bits(mod1));
    end
  end

  // gather codeword 0 from layer 0 up
  always_comb begin
    bytes0 = '0;
    for (int m = 0; m < 4; m++) begin
      if (mod0 == mod_e'(m)) begin
        for (int j = 0; j < CW0_BYTES_MAX; j++) begin
          if (j / (2 * m + 2) < NUM_LAYERS) begin
            bytes0[j] = llr_wr_item.llr[j/(2*m+2)][j%(2*m+2)];
          end
        end
      end
    end
  end

  // gather codeword 1 from the first layer after codeword 0
  always_comb begin
    bytes1 = '0;
    for (int first = 1; first <= LAYERS_MAX / 2; first++) begin
      for (int m = 0; m < 4; m++) begin
        if (layers0 == layer_count_t'(first) && mod1 == mod_e'(m)) begin
          for (int j = 0; j < CW1_BYTES_MAX; j++) begin
            if (first + j / (2 * m + 2) < NUM_LAYERS) begin
              bytes1[j] = llr_wr_item.llr[first+j/(2*m+2)][j%(2*m+2)];
            end
          end
        end
      end
    end
  end

  // Hold ready low until the first edge after reset, so no transfer is taken
  // while the unit is in reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // register the input
  assign llr_wr_ready = gate_open && live_q && (!demap_pack_valid || demap_pack_ready);
  assign take = llr_wr_valid && llr_wr_ready;
  assign take_data = take && !llr_wr_item.hdr.marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      demap_pack_valid <= 1'b0;
    end else if (take) begin
      demap_pack_valid <= 1'b1;
    end else if (demap_pack_ready) begin
      demap_pack_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      demap_pack_item.marker <= llr_wr_item.hdr.marker;
      demap_pack_item.symbol_last <= llr_wr_item.hdr.symbol_last && !llr_wr_item.hdr.marker;
      demap_pack_item.ctx <= llr_wr_item.hdr.ctx;
      demap_pack_item.status <= llr_wr_item.hdr.status;
      demap_pack_item.field <= llr_wr_item.hdr.field;
    end
    if (take_data) begin
      demap_pack_item.count0 <= count0;
      demap_pack_item.count1 <= count1;
      demap_pack_item.bytes0 <= bytes0;
      demap_pack_item.bytes1 <= bytes1;
    end
  end

endmodule
