// Max-log LLR unit

module aly_llr
  import aly_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     gate_open,
    output logic                     busy,
    input  job_t       [NUM_CTX-1:0] cfg_all_job,
    input  logic       [  LLR_W-2:0] cfg_llr_clip,
    input  logic                     array_llr_valid,
    output logic                     array_llr_ready,
    input  list_item_t               array_llr_item,
    output logic                     llr_wr_valid,
    input  logic                     llr_wr_ready,
    output llr_item_t                llr_wr_item
);

  localparam int unsigned LANES = 5;
  localparam int unsigned CHUNKS = 4;
  localparam int unsigned CHUNK_W = $clog2(CHUNKS);
  localparam int unsigned SLOTS = LAYERS_MAX * QM_MAX;
  localparam int unsigned DIM_BITS = QM_MAX / 2;
  localparam int unsigned ENERGY_W = 10;
  localparam int unsigned METRIC_W = DIST_W + 1;
  localparam int unsigned DIFF_W = METRIC_W + 1;
  localparam int unsigned CLAMP_W = 19;
  localparam int unsigned PRODUCT_W = CLAMP_W + SCALE_W;
  localparam int unsigned ROUND_SHIFT = DIST_FRAC + SCALE_FRAC;
  localparam int unsigned ROUNDED_W = PRODUCT_W - ROUND_SHIFT + 1;
  localparam int unsigned BYPASS_DEPTH = 8;
  localparam int unsigned LLR_BITS = LAYERS_MAX * QM_MAX * LLR_W;
  localparam logic signed [CLAMP_W-1:0] CLAMP_MAX = {1'b0, {(CLAMP_W - 1) {1'b1}}};
  localparam logic signed [ROUNDED_W-1:0] LLR_MAX = ROUNDED_W'(127);

  typedef logic signed [METRIC_W-1:0] metric_t;
  typedef logic [ENERGY_W-1:0] energy_t;
  typedef logic [LEVELS_MAX-1:0][DIM_BITS-1:0] level_bits_t;

  typedef struct packed {
    item_hdr_t hdr;
    subcarrier_t subcarrier;
    logic bypass;
    layer_count_t layers;
    logic [LAYERS_MAX-1:0][LAYER_W-1:0] perm;
    mod_e [LAYERS_MAX-1:0] mod_sorted;
  } meta_t;

  typedef struct packed {
    dist_t distance;
    energy_t [1:0] energy;
    level_bits_t bits;
  } lane_t;

  // bit minimum, ok clear where no entry has the bit value
  typedef struct packed {
    logic ok;
    metric_t metric;
  } cand_t;

  typedef struct packed {
    logic clip_pos;
    logic clip_neg;
    logic both;
  } kind_t;

  // invert the PAM mapping of 3GPP TS 38.211 Section 5.1
  function automatic logic [DIM_BITS-1:0] pam_bits(mod_e modulation, pam_t value);
    logic signed [PAM_W:0] residual;
    logic signed [PAM_W:0] magnitude;
    logic [DIM_BITS-1:0] bits;
    bits = '0;
    residual = (PAM_W + 1)'(value);
    for (int j = 0; j < DIM_BITS; j++) begin
      if (j <= int'(modulation)) begin
        if (j > 0) begin
          magnitude = residual[PAM_W] ? -residual : residual;
          residual  = (PAM_W + 1)'(1 << (int'(modulation) + 1 - j)) - magnitude;
        end
        bits[j] = residual[PAM_W];
      end
    end
    return bits;
  endfunction

  // look up rnd(64 a^2 c^2) in dist_t units
  function automatic energy_t pam_energy(mod_e modulation, pam_t value);
    pam_t folded;
    logic [2:0] index;
    folded = value[PAM_W-1] ? ~value : value;
    index  = 3'(folded >> 1);
    case (modulation)
      MOD_QPSK: return energy_t'(32);
      MOD_16QAM: return index[0] ? energy_t'(58) : energy_t'(6);
      MOD_64QAM:
      case (index[1:0])
        2'd0: return energy_t'(2);
        2'd1: return energy_t'(14);
        2'd2: return energy_t'(38);
        default: return energy_t'(75);
      endcase
      default:
      case (index)
        3'd0: return energy_t'(0);
        3'd1: return energy_t'(3);
        3'd2: return energy_t'(9);
        3'd3: return energy_t'(18);
        3'd4: return energy_t'(30);
        3'd5: return energy_t'(46);
        3'd6: return energy_t'(64);
        default: return energy_t'(85);
      endcase
    endcase
  endfunction

  // map a chunk lane to its entry, with the seed in chunk 0
  function automatic int unsigned lane_entry(int unsigned chunk, int unsigned lane);
    if (chunk == 0) begin
      return (lane == LANES - 1) ? LIST_MAX - 1 : lane;
    end
    return LANES * chunk - 1 + lane;
  endfunction

  function automatic cand_t cand_min(cand_t a, cand_t b);
    if (!a.ok) begin
      return b;
    end
    if (!b.ok) begin
      return a;
    end
    return (b.metric < a.metric) ? b : a;
  endfunction

  function automatic logic [SLOTS-1:0] slot_bits(level_bits_t bits, layer_count_t layers);
    logic [SLOTS-1:0] result;
    int level;
    result = '0;
    for (int p = 0; p < LAYERS_MAX; p++) begin
      level = 2 * (int'(layers) - 1 - p);
      if (level >= 0) begin
        for (int b = 0; b < QM_MAX; b++) begin
          result[p*QM_MAX+b] = bits[level+b%2][b/2];
        end
      end
    end
    return result;
  endfunction

  // slots of sorted positions below the layer count
  function automatic logic [SLOTS-1:0] slot_used(layer_count_t layers);
    logic [SLOTS-1:0] result;
    for (int slot = 0; slot < SLOTS; slot++) begin
      result[slot] = (slot / QM_MAX) < int'(layers) && (slot / QM_MAX) < NUM_LAYERS;
    end
    return result;
  endfunction

  function automatic logic signed [CLAMP_W-1:0] clamp_diff(logic signed [DIFF_W-1:0] diff);
    logic [DIFF_W-CLAMP_W:0] upper;
    upper = diff[DIFF_W-1:CLAMP_W-1];
    if (upper == '0 || upper == '1) begin
      return CLAMP_W'(diff);
    end
    return diff[DIFF_W-1] ? -CLAMP_MAX : CLAMP_MAX;
  endfunction

  logic skid_open;
  logic skid_issue_valid;
  logic skid_issue_ready;
  list_item_t skid_issue_item;
  logic busy_next;
  logic live_q;
  logic advance;
  logic gate_issue;
  logic in_pass;
  logic in_final;
  logic issue;
  logic issue_list;
  logic [CHUNK_W-1:0] chunk_q;
  logic [CHUNK_W-1:0] chunk_last;
  logic [LANES-1:0] chunk_lane_valid;
  kb_entry_t [LANES-1:0] chunk_entry;
  mod_e [LEVELS_MAX-1:0] in_level_mod;
  logic [LEVELS_MAX-1:0] in_level_used;
  energy_t [LANES-1:0][1:0] chunk_energy;
  level_bits_t [LANES-1:0] chunk_bits;
  cand_t [LANES-2:0][SLOTS-1:0][1:0] lane_cand;
  cand_t [SLOTS-1:0][1:0] quad_min;
  cand_t [SLOTS-1:0][1:0] tail_cand;
  cand_t [SLOTS-1:0][1:0] chunk_min;

  // stage valids and chunk flags
  logic valid_s1;
  logic valid_s2;
  logic valid_s3;
  logic valid_s4;
  logic valid_s5;
  logic valid_s6;
  logic pass_s1;
  logic pass_s2;
  logic pass_s3;
  logic pass_s4;
  logic pass_s5;
  logic pass_s6;
  logic first_s1;
  logic first_s2;
  logic first_s3;
  logic last_s1;
  logic last_s2;
  logic last_s3;
  logic done_s4;
  meta_t meta_s1;
  meta_t meta_s2;
  meta_t meta_s3;
  meta_t meta_s4;
  meta_t meta_s5;
  meta_t meta_s6;

  // slots of present layers in each stage
  logic [SLOTS-1:0] used_s1;
  logic [SLOTS-1:0] used_s2;
  logic [SLOTS-1:0] used_s3;
  logic [SLOTS-1:0] used_s4;
  logic [SLOTS-1:0] used_s5;
  logic [LANES-1:0][SLOTS-1:0] lane_bits_s1;

  // datapath registers
  logic [LANES-1:0] lane_ok_s1;
  lane_t [LANES-1:0] lane_s1;
  logic [LANES-1:0] lane_ok_s2;
  metric_t [LANES-1:0] lane_metric_s2;
  logic [LANES-1:0][SLOTS-1:0] lane_slot_bits_s2;
  cand_t [SLOTS-1:0][1:0] quad_min_s3;
  logic tail_ok_s3;
  metric_t tail_metric_s3;
  logic [SLOTS-1:0] tail_bits_s3;
  cand_t [SLOTS-1:0][1:0] acc_s4;
  logic signed [CLAMP_W-1:0] diff_s5[SLOTS];
  kind_t [SLOTS-1:0] kind_s5;
  scale_t scale_s5;
  logic signed [PRODUCT_W-1:0] product_s6[SLOTS];
  kind_t [SLOTS-1:0] kind_s6;

  logic bypass_push;
  logic bypass_pop;
  logic bypass_ready;
  logic bypass_valid;
  logic [LLR_BITS-1:0] bypass_llr;
  logic [$clog2(BYPASS_DEPTH+1)-1:0] bypass_count;
  llr_t [LAYERS_MAX-1:0][QM_MAX-1:0] out_llr;

  // The input ready is a flop, so it may rise only while the unit keeps its
  // gate open through the next edge: an offered item or busy does that.
  assign skid_open = gate_open && (array_llr_valid || busy);

  aly_skid #(
      .WIDTH($bits(list_item_t))
  ) u_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_open  (skid_open),
      .in_valid (array_llr_valid),
      .in_ready (array_llr_ready),
      .in_data  (array_llr_item),
      .out_valid(skid_issue_valid),
      .out_ready(skid_issue_ready),
      .out_data (skid_issue_item)
  );

  assign advance = !llr_wr_valid || llr_wr_ready;
  assign gate_issue = gate_open && live_q && advance;

  // keep ready low in reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // find the last chunk that holds a valid entry
  always_comb begin
    chunk_last = '0;
    for (int c = 1; c < CHUNKS; c++) begin
      for (int j = 0; j < LANES; j++) begin
        if (lane_entry(c, j) < LIST_MAX - 1 && skid_issue_item.entry[lane_entry(c, j)].valid) begin
          chunk_last = CHUNK_W'(c);
        end
      end
    end
  end

  // select the chunk lanes
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      chunk_entry[j] = '0;
      chunk_lane_valid[j] = 1'b0;
      for (int c = 0; c < CHUNKS; c++) begin
        if (chunk_q == CHUNK_W'(c) && lane_entry(c, j) < LIST_MAX) begin
          chunk_entry[j] = skid_issue_item.entry[lane_entry(c, j)];
          chunk_lane_valid[j] = skid_issue_item.entry[lane_entry(c, j)].valid;
        end
      end
    end
  end

  // map tree levels to modulations
  always_comb begin
    for (int level = 0; level < LEVELS_MAX; level++) begin
      in_level_used[level] = (level / 2) < int'(skid_issue_item.layers) && (level / 2) < NUM_LAYERS;
      in_level_mod[level] = MOD_QPSK;
      for (int p = 0; p < LAYERS_MAX; p++) begin
        if (p + level / 2 + 1 == int'(skid_issue_item.layers)) begin
          in_level_mod[level] = skid_issue_item.mod_sorted[p];
        end
      end
    end
  end

  // compute lane energies and bits
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      chunk_energy[j] = '0;
      for (int level = 0; level < LEVELS_MAX; level++) begin
        chunk_bits[j][level] = pam_bits(in_level_mod[level], chunk_entry[j].sym[level]);
        if (in_level_used[level]) begin
          chunk_energy[j][level/LAYERS_MAX] = chunk_energy[j][level/LAYERS_MAX] +
              pam_energy(in_level_mod[level], chunk_entry[j].sym[level]);
        end
      end
    end
  end

  // issue one chunk per cycle
  assign in_pass = skid_issue_item.hdr.marker || skid_issue_item.bypass;
  assign in_final = in_pass || chunk_q == chunk_last;
  assign skid_issue_ready = gate_issue && in_final;
  assign issue = skid_issue_valid && gate_issue;
  assign issue_list = issue && !in_pass;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_q <= '0;
    end else if (issue) begin
      chunk_q <= in_final ? '0 : chunk_q + 1'b1;
    end
  end

  // advance the stage valids
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      done_s4  <= 1'b0;
      valid_s5 <= 1'b0;
      valid_s6 <= 1'b0;
    end else if (advance) begin
      valid_s1 <= issue;
      valid_s2 <= valid_s1;
      valid_s3 <= valid_s2;
      valid_s4 <= valid_s3;
      done_s4  <= valid_s3 && last_s3;
      valid_s5 <= done_s4;
      valid_s6 <= valid_s5;
    end
  end

  // capture the chunk lanes
  always_ff @(posedge clk) begin
    if (issue) begin
      pass_s1  <= in_pass;
      first_s1 <= chunk_q == '0;
      last_s1  <= in_final;
    end
    if (issue && chunk_q == '0) begin
      meta_s1.hdr <= skid_issue_item.hdr;
      meta_s1.subcarrier <= skid_issue_item.subcarrier;
      meta_s1.bypass <= skid_issue_item.bypass;
      meta_s1.layers <= skid_issue_item.layers;
      meta_s1.perm <= skid_issue_item.perm;
      meta_s1.mod_sorted <= skid_issue_item.mod_sorted;
    end
    if (issue_list) begin
      lane_ok_s1 <= chunk_lane_valid;
    end
    for (int j = 0; j < LANES; j++) begin
      if (issue_list && chunk_lane_valid[j]) begin
        lane_s1[j].distance <= chunk_entry[j].distance;
        lane_s1[j].energy   <= chunk_energy[j];
      end
      for (int level = 0; level < LEVELS_MAX; level++) begin
        if (issue_list && chunk_lane_valid[j] && in_level_used[level]) begin
          lane_s1[j].bits[level] <= chunk_bits[j][level];
        end
      end
    end
  end

  // present-layer slots per stage
  assign used_s1 = slot_used(meta_s1.layers);
  assign used_s2 = slot_used(meta_s2.layers);
  assign used_s3 = slot_used(meta_s3.layers);
  assign used_s4 = slot_used(meta_s4.layers);
  assign used_s5 = slot_used(meta_s5.layers);

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      lane_bits_s1[j] = slot_bits(lane_s1[j].bits, meta_s1.layers);
    end
  end

  // subtract the symbol energy
  always_ff @(posedge clk) begin
    if (advance && valid_s1) begin
      pass_s2  <= pass_s1;
      first_s2 <= first_s1;
      last_s2  <= last_s1;
    end
    if (advance && valid_s1 && first_s1) begin
      meta_s2 <= meta_s1;
    end
    if (advance && valid_s1 && !pass_s1) begin
      lane_ok_s2 <= lane_ok_s1;
    end
    for (int j = 0; j < LANES; j++) begin
      if (advance && valid_s1 && !pass_s1 && lane_ok_s1[j]) begin
        lane_metric_s2[j] <= metric_t'({1'b0, lane_s1[j].distance}) -
            metric_t'({1'b0, lane_s1[j].energy[0]}) - metric_t'({1'b0, lane_s1[j].energy[1]});
      end
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (advance && valid_s1 && !pass_s1 && lane_ok_s1[j] && used_s1[slot]) begin
          lane_slot_bits_s2[j][slot] <= lane_bits_s1[j][slot];
        end
      end
    end
  end

  // reduce lanes 0 to 3 per bit value
  always_comb begin
    for (int j = 0; j < LANES - 1; j++) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        for (int v = 0; v < 2; v++) begin
          lane_cand[j][slot][v].ok = lane_ok_s2[j] && lane_slot_bits_s2[j][slot] == 1'(v);
          lane_cand[j][slot][v].metric = lane_metric_s2[j];
        end
      end
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int v = 0; v < 2; v++) begin
        quad_min[slot][v] = cand_min(
          cand_min(
            lane_cand[0][slot][v], lane_cand[1][slot][v]
          ),
          cand_min(
            lane_cand[2][slot][v], lane_cand[3][slot][v])
        );
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s2) begin
      pass_s3  <= pass_s2;
      first_s3 <= first_s2;
      last_s3  <= last_s2;
    end
    if (advance && valid_s2 && first_s2) begin
      meta_s3 <= meta_s2;
    end
    if (advance && valid_s2 && !pass_s2) begin
      tail_ok_s3 <= lane_ok_s2[LANES-1];
    end
    if (advance && valid_s2 && !pass_s2 && lane_ok_s2[LANES-1]) begin
      tail_metric_s3 <= lane_metric_s2[LANES-1];
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (advance && valid_s2 && !pass_s2 && used_s2[slot]) begin
        quad_min_s3[slot] <= quad_min[slot];
      end
      if (advance && valid_s2 && !pass_s2 && lane_ok_s2[LANES-1] && used_s2[slot]) begin
        tail_bits_s3[slot] <= lane_slot_bits_s2[LANES-1][slot];
      end
    end
  end

  // fold the chunk into the running minima
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int v = 0; v < 2; v++) begin
        tail_cand[slot][v].ok = tail_ok_s3 && tail_bits_s3[slot] == 1'(v);
        tail_cand[slot][v].metric = tail_metric_s3;
        chunk_min[slot][v] = cand_min(quad_min_s3[slot][v], tail_cand[slot][v]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s3) begin
      pass_s4 <= pass_s3;
    end
    if (advance && valid_s3 && first_s3) begin
      meta_s4 <= meta_s3;
    end
    for (int slot = 0; slot < SLOTS; slot++) begin
      for (int v = 0; v < 2; v++) begin
        if (advance && valid_s3 && !pass_s3 && used_s3[slot]) begin
          acc_s4[slot][v] <= first_s3 ? chunk_min[slot][v] :
              cand_min(acc_s4[slot][v], chunk_min[slot][v]);
        end
      end
    end
  end

  // subtract the minima and clamp, which never changes the result
  always_ff @(posedge clk) begin
    if (advance && done_s4) begin
      pass_s5 <= pass_s4;
      meta_s5 <= meta_s4;
    end
    if (advance && done_s4 && !pass_s4) begin
      scale_s5 <= cfg_all_job[meta_s4.hdr.ctx].llr_scale;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (advance && done_s4 && !pass_s4 && used_s4[s]) begin
        kind_s5[s].both <= acc_s4[s][0].ok && acc_s4[s][1].ok;
        kind_s5[s].clip_pos <= acc_s4[s][0].ok && !acc_s4[s][1].ok;
        kind_s5[s].clip_neg <= !acc_s4[s][0].ok && acc_s4[s][1].ok;
        diff_s5[s] <= clamp_diff(DIFF_W'(acc_s4[s][1].metric) - DIFF_W'(acc_s4[s][0].metric));
      end
    end
  end

  // apply the LLR scale
  always_ff @(posedge clk) begin
    if (advance && valid_s5) begin
      pass_s6 <= pass_s5;
      meta_s6 <= meta_s5;
    end
    for (int s = 0; s < SLOTS; s++) begin
      if (advance && valid_s5 && !pass_s5 && used_s5[s]) begin
        kind_s6[s] <= kind_s5[s];
        product_s6[s] <= PRODUCT_W'(diff_s5[s]) * PRODUCT_W'(signed'({1'b0, scale_s5}));
      end
    end
  end

  // round, saturate, clip and restore the natural layer order
  always_comb begin
    logic signed [ROUNDED_W-1:0] rounded;
    llr_t value;
    out_llr = '0;
    for (int p = 0; p < LAYERS_MAX; p++) begin
      for (int b = 0; b < QM_MAX; b++) begin
        rounded = ROUNDED_W'((product_s6[p*QM_MAX+b] + PRODUCT_W'(1 << (ROUND_SHIFT - 1))) >>> ROUND_SHIFT);
        if (kind_s6[p*QM_MAX+b].clip_pos) begin
          value = llr_t'({1'b0, cfg_llr_clip});
        end else if (kind_s6[p*QM_MAX+b].clip_neg) begin
          value = -llr_t'({1'b0, cfg_llr_clip});
        end else if (!kind_s6[p*QM_MAX+b].both) begin
          value = '0;
        end else if (rounded > LLR_MAX) begin
          value = llr_t'(LLR_MAX);
        end else if (rounded < -LLR_MAX) begin
          value = -llr_t'(LLR_MAX);
        end else begin
          value = llr_t'(rounded);
        end
        if (p < int'(meta_s6.layers) && p < NUM_LAYERS && b < int'(mod_bits(
                meta_s6.mod_sorted[p]
            ))) begin
          out_llr[meta_s6.perm[p]][b] = value;
        end
      end
    end
  end

  // park bypass LLRs beside the pipeline
  assign bypass_push = issue && skid_issue_item.bypass && !skid_issue_item.hdr.marker;
  assign bypass_pop  = advance && valid_s6 && meta_s6.bypass && !meta_s6.hdr.marker;

  aly_fifo #(
      .WIDTH(LLR_BITS),
      .DEPTH(BYPASS_DEPTH)
  ) u_bypass_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (bypass_push),
      .in_ready (bypass_ready),
      .in_data  (skid_issue_item.llr),
      .out_valid(bypass_valid),
      .out_ready(bypass_pop),
      .out_data (bypass_llr),
      .count    (bypass_count)
  );

  // load the output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_wr_valid <= 1'b0;
    end else if (advance) begin
      llr_wr_valid <= valid_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (advance && valid_s6) begin
      llr_wr_item.hdr <= meta_s6.hdr;
      llr_wr_item.subcarrier <= meta_s6.subcarrier;
    end
    if (advance && valid_s6 && !meta_s6.hdr.marker) begin
      llr_wr_item.llr <= pass_s6 ? bypass_llr : out_llr;
    end
    if (advance && valid_s6 && meta_s6.hdr.marker) begin
      llr_wr_item.llr <= '0;
    end
  end

  // Register busy. An offered item sets it too, so it covers the cycle in
  // which a taken item is not yet counted.
  assign busy_next = array_llr_valid || skid_issue_valid || chunk_q != '0 || valid_s1 ||
      valid_s2 || valid_s3 || valid_s4 || valid_s5 || valid_s6 || llr_wr_valid ||
      bypass_count != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (busy_next != busy) begin
      busy <= busy_next;
    end
  end

endmodule
