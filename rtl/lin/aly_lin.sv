// Linear soft demapper and seed slicer

module aly_lin
  import aly_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    gate_open,
    output logic                    busy,
    input  job_t      [NUM_CTX-1:0] cfg_all_job,
    input  logic                    mmse_lin_valid,
    output logic                    mmse_lin_ready,
    input  eq_item_t                mmse_lin_item,
    output logic                    lin_disp_valid,
    input  logic                    lin_disp_ready,
    output lin_item_t               lin_disp_item
);

  localparam int unsigned STAGES = 7;
  localparam int unsigned OUT_DEPTH = 9;
  localparam int unsigned COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned INFLIGHT_W = $clog2(STAGES + 1);
  localparam int unsigned DIMS = 2;
  localparam int unsigned DIM_BITS = QM_MAX / 2;
  localparam int unsigned CONST_W = 16;
  localparam int unsigned MC_W = BIAS_W + CONST_W;
  localparam int unsigned GC_W = GAIN_W + CONST_W;
  localparam int unsigned GCS_SHIFT = 16;
  localparam int unsigned GCS_W = GC_W + SCALE_W - GCS_SHIFT;
  localparam int unsigned COMPARE_W = MC_W + 5;
  localparam int unsigned X_SHIFT = 19;
  localparam int unsigned TERM_W = MC_W + 7;
  localparam int unsigned DIFF_W = 6;
  localparam int unsigned Z_SHIFT = 19;
  localparam int unsigned Z_W = 26;
  localparam int unsigned PRODUCT_W = GCS_W + Z_W + 1;
  localparam int unsigned LLR_SHIFT = 26;
  localparam int unsigned ROM_ENTRIES = 512;
  localparam int unsigned THRESHOLDS_MAX = 8;
  localparam int FAR_DISTANCE = 1 << PAM_W;
  localparam int LLR_MAX = 127;

  typedef logic [MC_W-1:0] mc_t;
  typedef logic [GC_W-1:0] gc_t;
  typedef logic [GCS_W-1:0] gcs_t;
  typedef logic signed [COMPARE_W-1:0] compare_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [Z_W-1:0] z_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [TERM_W+DIFF_W-1:0] wide_t;

  typedef struct packed {
    logic valid;
    logic linear;
    logic seed;
    logic split;
    logic single;
    item_hdr_t hdr;
    subcarrier_t subcarrier;
    logic [LAYERS_MAX-1:0] present;
    mod_e [LAYERS_MAX-1:0] modulation;
    logic [LAYERS_MAX-1:0] lanes;
    mod_e [LAYERS_MAX-1:0] lane_modulation;
  } tag_t;

  // lane controls of one item
  typedef struct packed {
    logic valid;
    logic linear;
    logic [LAYERS_MAX-1:0] present;
    mod_e [LAYERS_MAX-1:0] modulation;
  } lane_tag_t;

  // C_m = round(2^16 c_m) per modulation
  function automatic logic [CONST_W-1:0] mod_const(mod_e modulation);
    case (modulation)
      MOD_QPSK:  return CONST_W'(46341);
      MOD_16QAM: return CONST_W'(20724);
      MOD_64QAM: return CONST_W'(10112);
      default:   return CONST_W'(5026);
    endcase
  endfunction

  // PAM value of a dimension's bit pattern, 3GPP TS 38.211 Section 5.1
  function automatic int pam_value(int modulation, int pattern);
    int t;
    int sign;
    t = 1;
    for (int k = modulation; k >= 1; k--) begin
      sign = 1 - 2 * ((pattern >> k) & 1);
      t = (1 << (modulation + 1 - k)) - sign * t;
    end
    sign = 1 - 2 * (pattern & 1);
    return sign * t;
  endfunction

  // Nearest point with bit value 0 and with 1 for every hard decision,
  // indexed by {modulation, dimension bit, decision}
  function automatic logic [ROM_ENTRIES-1:0][2*PAM_W-1:0] build_pair_rom();
    logic [ROM_ENTRIES-1:0][2*PAM_W-1:0] rom;
    rom = '0;
    for (int modulation = 0; modulation < 4; modulation++) begin
      for (int dim_bit = 0; dim_bit <= modulation; dim_bit++) begin
        for (
            int decision = -(2 << modulation) + 1; decision < (2 << modulation); decision += 2
        ) begin
          int best[2];
          int best_distance[2];
          best_distance[0] = FAR_DISTANCE;
          best_distance[1] = FAR_DISTANCE;
          best[0] = 0;
          best[1] = 0;
          for (int pattern = 0; pattern < (2 << modulation); pattern++) begin
            int   value;
            int   distance;
            logic bit_value;
            value = pam_value(modulation, pattern);
            distance = (value > decision) ? value - decision : decision - value;
            bit_value = 1'((pattern >> dim_bit) & 1);
            if (distance < best_distance[bit_value]
                || (distance == best_distance[bit_value] && value < best[bit_value])) begin
              best_distance[bit_value] = distance;
              best[bit_value] = value;
            end
          end
          rom[modulation*128+dim_bit*32+(decision&31)] = {PAM_W'(best[0]), PAM_W'(best[1])};
        end
      end
    end
    return rom;
  endfunction

  localparam logic [ROM_ENTRIES-1:0][2*PAM_W-1:0] PAIR_ROM = build_pair_rom();

  job_t in_job;
  logic in_linear;
  logic in_seed;
  logic in_data;
  logic in_split;
  logic in_single;
  logic [LAYERS_MAX-1:0] in_present;
  mod_e [LAYERS_MAX-1:0] in_modulation;
  logic [LAYERS_MAX-1:0] in_lanes;
  mod_e [LAYERS_MAX-1:0] in_lane_modulation;
  logic accept;
  logic [INFLIGHT_W-1:0] inflight;
  logic [COUNT_W-1:0] out_count;
  logic out_ready;
  lin_item_t out_item;

  tag_t tag_q[STAGES];
  scale_t scale_s0_q;
  eq_cplx_t [LAYERS_MAX-1:0] x_s0_q;
  bias_t [LAYERS_MAX-1:0] bias_s0_q;
  gain_t [LAYERS_MAX-1:0] gain_s0_q;
  scale_t scale_s1_q;
  eq_cplx_t [LAYERS_MAX-1:0] x_s1_q;
  mc_t [LAYERS_MAX-1:0] mc_s1_q;
  gc_t [LAYERS_MAX-1:0] gc_s1_q;
  eq_cplx_t [LAYERS_MAX-1:0] x_s2_q;
  mc_t [LAYERS_MAX-1:0] mc_s2_q;
  gcs_t [LAYERS_MAX-1:0] gcs_s2_q;
  pam_t [LAYERS_MAX-1:0][DIMS-1:0] decision_s2_q;
  pam_t [LAYERS_MAX-1:0][DIMS-1:0] decision_s3_q;
  pam_t [LAYERS_MAX-1:0][DIMS-1:0] decision_s4_q;
  pam_t [LAYERS_MAX-1:0][DIMS-1:0] decision_s5_q;
  pam_t [LAYERS_MAX-1:0][DIMS-1:0] decision_s6_q;
  gcs_t [LAYERS_MAX-1:0] gcs_s3_q;
  gcs_t [LAYERS_MAX-1:0] gcs_s4_q;
  logic term_dim;
  logic term_single;
  logic product_single;
  lane_tag_t term_tag;
  lane_tag_t z_tag;
  lane_tag_t product_tag;
  diff_t [LAYERS_MAX-1:0][DIM_BITS-1:0] diff_s3_q;
  term_t [LAYERS_MAX-1:0][DIM_BITS-1:0] term_s3_q;
  z_t [LAYERS_MAX-1:0][DIM_BITS-1:0] z_s4_q;
  product_t [LAYERS_MAX-1:0][DIM_BITS-1:0] product_s5_q;
  llr_t [LAYERS_MAX-1:0][DIM_BITS-1:0] llr_re_s6_q;
  logic ready_q;
  logic credit_next;
  logic fifo_skid_valid;
  logic fifo_skid_ready;
  lin_item_t fifo_skid_item;
  logic fifo_pop;
  logic busy_next;

  function automatic lane_tag_t lane_tag(logic valid, logic linear, logic [LAYERS_MAX-1:0] lanes,
                                         mod_e [LAYERS_MAX-1:0] modulation);
    return '{valid: valid, linear: linear, present: lanes, modulation: modulation};
  endfunction

  // a single-layer item runs its imaginary dimension on the lanes of layer 1
  function automatic int source_layer(logic single, int lane);
    return (single && lane == 1) ? 0 : lane;
  endfunction

  function automatic logic lane_dim(logic single, logic dim, int lane);
    return single ? (lane == 1) : dim;
  endfunction

  function automatic logic lane_on(logic linear, logic present, mod_e modulation, int dim_bit);
    return linear && present && (dim_bit <= int'(modulation));
  endfunction

  // job of the incoming item
  assign in_job = cfg_all_job[mmse_lin_item.hdr.ctx];
  assign in_linear = in_job.det_linear || (in_job.layers == layer_count_t'(1));
  assign in_seed = !in_linear && in_job.seed_en;
  assign in_data = !mmse_lin_item.hdr.marker && (in_linear || in_seed);
  assign in_single = in_data && in_linear && (in_job.layers == layer_count_t'(1));
  assign in_split = in_data && in_linear && !in_single;

  // codeword 0 takes the first floor(L/2) layers of a two-codeword job
  always_comb begin
    for (int l = 0; l < LAYERS_MAX; l++) begin
      in_present[l] = in_data && (l < NUM_LAYERS) && (l < int'(in_job.layers));
      if (in_job.two_cw && (l >= (int'(in_job.layers) >> 1))) begin
        in_modulation[l] = in_job.mod1;
      end else begin
        in_modulation[l] = in_job.mod0;
      end
    end
    in_lanes = in_present;
    in_lane_modulation = in_modulation;
    if (in_single) begin
      in_lanes[1] = 1'b1;
      in_lane_modulation[1] = in_modulation[0];
    end
  end

  // accept while the output FIFO can take every item in flight
  always_comb begin
    inflight = '0;
    for (int stage = 0; stage < STAGES; stage++) begin
      inflight = inflight + INFLIGHT_W'(tag_q[stage].valid);
    end
  end

  // The input ready is a flop, loaded with the credit after this edge. It may
  // rise only while the unit keeps its gate open through the next edge, which
  // an offered item or busy does. A multi-layer linear item holds the LLR
  // lanes for two cycles, every other item for one.
  assign fifo_pop = fifo_skid_valid && fifo_skid_ready;
  assign credit_next = (32'(out_count) + 32'(inflight) + 32'(accept) - 32'(fifo_pop)) < OUT_DEPTH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= gate_open && (mmse_lin_valid || busy) && credit_next && !(accept && in_split);
    end
  end

  assign mmse_lin_ready = ready_q;
  assign accept = mmse_lin_valid && mmse_lin_ready;

  // item tags
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        tag_q[stage] <= '0;
      end
    end else begin
      tag_q[0].valid <= accept;
      if (accept) begin
        tag_q[0].linear <= in_data && in_linear;
        tag_q[0].seed <= in_data && in_seed;
        tag_q[0].split <= in_split;
        tag_q[0].single <= in_single;
        tag_q[0].hdr <= mmse_lin_item.hdr;
        tag_q[0].subcarrier <= mmse_lin_item.subcarrier;
        tag_q[0].present <= in_present;
        tag_q[0].modulation <= in_modulation;
        tag_q[0].lanes <= in_lanes;
        tag_q[0].lane_modulation <= in_lane_modulation;
      end
      for (int stage = 1; stage < STAGES; stage++) begin
        tag_q[stage].valid <= tag_q[stage-1].valid;
        if (tag_q[stage-1].valid) begin
          tag_q[stage].linear <= tag_q[stage-1].linear;
          tag_q[stage].seed <= tag_q[stage-1].seed;
          tag_q[stage].split <= tag_q[stage-1].split;
          tag_q[stage].single <= tag_q[stage-1].single;
          tag_q[stage].hdr <= tag_q[stage-1].hdr;
          tag_q[stage].subcarrier <= tag_q[stage-1].subcarrier;
          tag_q[stage].present <= tag_q[stage-1].present;
          tag_q[stage].modulation <= tag_q[stage-1].modulation;
          tag_q[stage].lanes <= tag_q[stage-1].lanes;
          tag_q[stage].lane_modulation <= tag_q[stage-1].lane_modulation;
        end
      end
    end
  end

  // operands of present layers
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (accept && in_present[l]) begin
        x_s0_q[l] <= mmse_lin_item.x_eq[l];
        bias_s0_q[l] <= mmse_lin_item.bias[l];
        gain_s0_q[l] <= mmse_lin_item.gain[l];
      end
    end
    if (accept && in_data && in_linear) begin
      scale_s0_q <= in_job.llr_scale;
    end
  end

  // scale bias and gain by the constellation constant
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (tag_q[0].valid && tag_q[0].present[l]) begin
        mc_s1_q[l] <= mc_t'(bias_s0_q[l]) * mc_t'(mod_const(tag_q[0].modulation[l]));
        x_s1_q[l]  <= x_s0_q[l];
      end
      if (tag_q[0].valid && tag_q[0].present[l] && tag_q[0].linear) begin
        gc_s1_q[l] <= gc_t'(gain_s0_q[l]) * gc_t'(mod_const(tag_q[0].modulation[l]));
      end
    end
    if (tag_q[0].valid && tag_q[0].linear) begin
      scale_s1_q <= scale_s0_q;
    end
  end

  // slice against bias times the even thresholds
  function automatic pam_t slice(eq_t value, mc_t mc, mod_e modulation);
    compare_t scaled;
    compare_t threshold;
    int count;
    scaled = compare_t'(value) <<< X_SHIFT;
    count  = (scaled > 0) ? 1 : 0;
    for (int k = 1; k < THRESHOLDS_MAX; k++) begin
      if (k < (1 << int'(modulation))) begin
        threshold = compare_t'(mc) * compare_t'(2 * k);
        count = count + ((scaled > threshold) ? 1 : 0) + ((scaled > -threshold) ? 1 : 0);
      end
    end
    return pam_t'(2 * count + 1 - (2 << int'(modulation)));
  endfunction

  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (tag_q[1].valid && tag_q[1].present[l]) begin
        decision_s2_q[l][0] <= slice(x_s1_q[l].re, mc_s1_q[l], tag_q[1].modulation[l]);
        decision_s2_q[l][1] <= slice(x_s1_q[l].im, mc_s1_q[l], tag_q[1].modulation[l]);
      end
      if (tag_q[1].valid && tag_q[1].present[l] && tag_q[1].linear) begin
        gcs_s2_q[l] <= gcs_t'(((GC_W + SCALE_W)'(gc_s1_q[l]) * (GC_W + SCALE_W)'(scale_s1_q)
            + (GC_W + SCALE_W)'(1 << (GCS_SHIFT - 1))) >> GCS_SHIFT);
        mc_s2_q[l] <= mc_s1_q[l];
        x_s2_q[l] <= x_s1_q[l];
      end
    end
  end

  // The lanes serve the real dimension of a multi-layer item while it is in
  // stage 2 and the imaginary one a cycle later, and no item follows it in
  // that cycle. A single-layer item does both dimensions in stage 2.
  assign term_dim = tag_q[3].valid && tag_q[3].split;
  assign term_single = !term_dim && tag_q[2].valid && tag_q[2].single;
  assign product_single = !(tag_q[5].valid && tag_q[5].split) && tag_q[4].valid && tag_q[4].single;
  assign term_tag = term_dim ? lane_tag(
      tag_q[3].valid, tag_q[3].linear, tag_q[3].lanes, tag_q[3].lane_modulation
  ) : lane_tag(
      tag_q[2].valid, tag_q[2].linear, tag_q[2].lanes, tag_q[2].lane_modulation
  );
  assign z_tag = (tag_q[4].valid && tag_q[4].split) ? lane_tag(
      tag_q[4].valid, tag_q[4].linear, tag_q[4].lanes, tag_q[4].lane_modulation
  ) : lane_tag(
      tag_q[3].valid, tag_q[3].linear, tag_q[3].lanes, tag_q[3].lane_modulation
  );
  assign product_tag = (tag_q[5].valid && tag_q[5].split) ? lane_tag(
      tag_q[5].valid, tag_q[5].linear, tag_q[5].lanes, tag_q[5].lane_modulation
  ) : lane_tag(
      tag_q[4].valid, tag_q[4].linear, tag_q[4].lanes, tag_q[4].lane_modulation
  );

  // Carry the gain through stage 3, because single-layer items can follow
  // each other on consecutive cycles.
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (tag_q[2].valid && tag_q[2].present[l] && tag_q[2].linear) begin
        gcs_s3_q[l] <= gcs_s2_q[l];
      end
    end
  end

  // metric difference of the nearest points with each bit value
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      for (int dim_bit = 0; dim_bit < DIM_BITS; dim_bit++) begin
        if (term_tag.valid && lane_on(
                term_tag.linear, term_tag.present[l], term_tag.modulation[l], dim_bit
            )) begin
          logic [2*PAM_W-1:0] pair;
          pam_t point0;
          pam_t point1;
          eq_t value;
          int source;
          logic dim;
          source = source_layer(term_single, l);
          dim = lane_dim(term_single, term_dim, l);
          pair = PAIR_ROM[{term_tag.modulation[l], 2'(dim_bit), decision_s2_q[source][dim]}];
          point0 = pair[2*PAM_W-1:PAM_W];
          point1 = pair[PAM_W-1:0];
          value = dim ? x_s2_q[source].im : x_s2_q[source].re;
          diff_s3_q[l][dim_bit] <= diff_t'(point1) - diff_t'(point0);
          term_s3_q[l][dim_bit] <= term_t'(mc_s2_q[source]) * (term_t'(point1) + term_t'(point0))
              - (term_t'(value) <<< (X_SHIFT + 1));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      for (int dim_bit = 0; dim_bit < DIM_BITS; dim_bit++) begin
        if (z_tag.valid && lane_on(
                z_tag.linear, z_tag.present[l], z_tag.modulation[l], dim_bit
            )) begin
          z_s4_q[l][dim_bit] <= z_t'((wide_t'(diff_s3_q[l][dim_bit]) * wide_t'(term_s3_q[l][dim_bit])
              + wide_t'(1 << (Z_SHIFT - 1))) >>> Z_SHIFT);
        end
      end
      if (tag_q[3].valid && tag_q[3].present[l] && tag_q[3].linear) begin
        gcs_s4_q[l] <= gcs_s3_q[l];
      end
    end
  end

  // apply gain, constellation constant and LLR scale
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      for (int dim_bit = 0; dim_bit < DIM_BITS; dim_bit++) begin
        if (product_tag.valid && lane_on(
                product_tag.linear, product_tag.present[l], product_tag.modulation[l], dim_bit
            )) begin
          gcs_t gain_scale;
          gain_scale = gcs_s4_q[source_layer(product_single, l)];
          product_s5_q[l][dim_bit] <= product_t'({1'b0, gain_scale}) * product_t'(z_s4_q[l][dim_bit]);
        end
      end
    end
  end

  function automatic llr_t round_llr(product_t product);
    product_t rounded;
    rounded = (product + product_t'(1 << (LLR_SHIFT - 1))) >>> LLR_SHIFT;
    if (rounded > product_t'(LLR_MAX)) begin
      return llr_t'(LLR_MAX);
    end
    if (rounded < -product_t'(LLR_MAX)) begin
      return llr_t'(-LLR_MAX);
    end
    return llr_t'(rounded);
  endfunction

  // hold the real dimension's LLRs until the imaginary ones are done
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      for (int dim_bit = 0; dim_bit < DIM_BITS; dim_bit++) begin
        if (tag_q[5].valid && lane_on(
                tag_q[5].linear, tag_q[5].lanes[l], tag_q[5].lane_modulation[l], dim_bit
            )) begin
          llr_re_s6_q[l][dim_bit] <= round_llr(product_s5_q[l][dim_bit]);
        end
      end
    end
  end

  // carry the decisions to the output
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (tag_q[2].valid && tag_q[2].present[l]) begin
        decision_s3_q[l] <= decision_s2_q[l];
      end
      if (tag_q[3].valid && tag_q[3].present[l]) begin
        decision_s4_q[l] <= decision_s3_q[l];
      end
      if (tag_q[4].valid && tag_q[4].present[l]) begin
        decision_s5_q[l] <= decision_s4_q[l];
      end
      if (tag_q[5].valid && tag_q[5].present[l]) begin
        decision_s6_q[l] <= decision_s5_q[l];
      end
    end
  end

  // bit b2i is real, b2i+1 imaginary
  always_comb begin
    out_item = '0;
    out_item.hdr = tag_q[STAGES-1].hdr;
    out_item.subcarrier = tag_q[STAGES-1].subcarrier;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (tag_q[STAGES-1].seed && tag_q[STAGES-1].present[l]) begin
        out_item.seed_re[l] = decision_s6_q[l][0];
        out_item.seed_im[l] = decision_s6_q[l][1];
      end
      for (int dim_bit = 0; dim_bit < DIM_BITS; dim_bit++) begin
        if (lane_on(
                tag_q[STAGES-1].linear,
                tag_q[STAGES-1].present[l],
                tag_q[STAGES-1].modulation[l],
                dim_bit
            )) begin
          out_item.llr[l][2*dim_bit] = llr_re_s6_q[l][dim_bit];
          if (tag_q[STAGES-1].single) begin
            out_item.llr[l][2*dim_bit+1] = llr_re_s6_q[1][dim_bit];
          end else begin
            out_item.llr[l][2*dim_bit+1] = round_llr(product_s5_q[l][dim_bit]);
          end
        end
      end
    end
  end

  aly_fifo #(
      .WIDTH($bits(lin_item_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (tag_q[STAGES-1].valid),
      .in_ready (out_ready),
      .in_data  (out_item),
      .out_valid(fifo_skid_valid),
      .out_ready(fifo_skid_ready),
      .out_data (fifo_skid_item),
      .count    (out_count)
  );

  // register the output
  aly_skid #(
      .WIDTH($bits(lin_item_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_open  (1'b1),
      .in_valid (fifo_skid_valid),
      .in_ready (fifo_skid_ready),
      .in_data  (fifo_skid_item),
      .out_valid(lin_disp_valid),
      .out_ready(lin_disp_ready),
      .out_data (lin_disp_item)
  );

  // Register busy. An offered item sets it too, so it covers the cycle in
  // which a taken item is not yet counted.
  assign busy_next = mmse_lin_valid || (inflight != '0) || (out_count != '0) || lin_disp_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (busy_next != busy) begin
      busy <= busy_next;
    end
  end

endmodule
