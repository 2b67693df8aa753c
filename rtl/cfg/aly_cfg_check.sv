// Descriptor decode and validation

module aly_cfg_check
  import aly_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = 4,
    parameter int unsigned KBEST_MAX = 16,
    parameter int unsigned PRB_LIMIT = 273,
    parameter bit DFTS_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic                                   ring_check_desc_valid,
    input logic [DESC_WORDS-1:0][AXIL_DATA_W-1:0] ring_check_desc,
    input logic [RING_IDX_W-1:0]                  ring_check_slot,
    input ctx_t                                   ring_check_ctx,
    input logic                                   jobs_check_cancel,

    output logic check_jobs_valid,
    output ctx_t check_jobs_ctx,
    output job_t check_jobs_job
);

  // DFT-spread load limit in resource blocks
  localparam int unsigned DFTS_LOAD_PRB = DFTS_LOAD_MAX / 12;
  localparam int unsigned PRB_CMP_W = PRB_W + 1;
  localparam int unsigned LAYER_CODES = 2 ** LAYER_COUNT_W;
  localparam int unsigned ALIGN_BITS = $clog2(RECORD_BYTES);

  // descriptor word indices
  localparam int unsigned W_RE_BASE = 2;
  localparam int unsigned W_RE_STRIDE = 3;
  localparam int unsigned W_CH_BASE = 4;
  localparam int unsigned W_CH_STRIDE = 5;
  localparam int unsigned W_LLR_BASE0 = 6;
  localparam int unsigned W_LLR_BASE1 = 7;

  logic valid_q;
  ctx_t ctx_q;
  job_t job_q;

  logic [AXIL_DATA_W-1:0] word0;
  logic [AXIL_DATA_W-1:0] word1;
  job_t job;
  logic kbest_detected;
  logic dfts_prb_ok;
  logic dfts_load_over;
  logic align_fail;
  logic [FIELD_RESERVED:FIELD_MODE] fail;
  field_e field;

  // The 53 allocations whose M = 12 PRB is 12 * 2^a * 3^b * 5^c up to 3,240
  function automatic logic prb_smooth(logic [PRB_W-1:0] prb);
    case (prb)
      9'd1, 9'd2, 9'd3, 9'd4, 9'd5, 9'd6, 9'd8, 9'd9, 9'd10, 9'd12, 9'd15, 9'd16, 9'd18, 9'd20,
      9'd24, 9'd25, 9'd27, 9'd30, 9'd32, 9'd36, 9'd40, 9'd45, 9'd48, 9'd50, 9'd54, 9'd60,
      9'd64, 9'd72, 9'd75, 9'd80, 9'd81, 9'd90, 9'd96, 9'd100, 9'd108, 9'd120, 9'd125,
      9'd128, 9'd135, 9'd144, 9'd150, 9'd160, 9'd162, 9'd180, 9'd192, 9'd200, 9'd216,
      9'd225, 9'd240, 9'd243, 9'd250, 9'd256, 9'd270:
      prb_smooth = 1'b1;
      default: prb_smooth = 1'b0;
    endcase
  endfunction

  assign word0 = ring_check_desc[0];
  assign word1 = ring_check_desc[1];

  // decode the fields
  always_comb begin
    job.mode_dfts = word0[D0_MODE];
    job.det_linear = word0[D0_LINEAR];
    job.seed_en = word0[D0_SEED];
    job.two_cw = word0[D0_TWO_CW];
    job.paced = word0[D0_PACED];
    job.layers = word0[D0_LAYERS_LSB+:LAYER_COUNT_W];
    job.kbest = kbest_e'(word0[D0_KBEST_LSB+:2]);
    job.gran = gran_e'(word0[D0_GRAN_LSB+:2]);
    job.mod0 = mod_e'(word0[D0_MOD0_LSB+:2]);
    job.mod1 = mod_e'(word0[D0_MOD1_LSB+:2]);
    job.llr_scale = word0[D0_SCALE_LSB+:SCALE_W];
    job.num_prb = word1[D1_PRB_LSB+:PRB_W];
    job.num_symbols = word1[D1_SYMBOLS_LSB+:SYMBOL_W];
    job.job_tag = word1[D1_TAG_LSB+:TAG_W];
    job.re_base = ring_check_desc[W_RE_BASE];
    job.re_stride = ring_check_desc[W_RE_STRIDE];
    job.ch_base = ring_check_desc[W_CH_BASE];
    job.ch_stride = ring_check_desc[W_CH_STRIDE];
    job.llr_base0 = ring_check_desc[W_LLR_BASE0];
    job.llr_base1 = ring_check_desc[W_LLR_BASE1];
    job.seq = '0;
    job.slot = ring_check_slot;
    job.invalid = |fail;
    job.field = field;
  end

  // DFT-spread size and load
  assign dfts_prb_ok = prb_smooth(job.num_prb);

  // Compare PRB with the load limit divided by the layer count, a constant
  // per layer count, to avoid a multiplier.
  always_comb begin
    dfts_load_over = 1'b0;
    for (int n = 1; n < LAYER_CODES; n++) begin
      if (job.layers == LAYER_COUNT_W'(n)) begin
        dfts_load_over = PRB_CMP_W'(job.num_prb) > PRB_CMP_W'(DFTS_LOAD_PRB / n);
      end
    end
  end

  assign align_fail = |job.re_base[ALIGN_BITS-1:0] || |job.re_stride[ALIGN_BITS-1:0] ||
      |job.ch_base[ALIGN_BITS-1:0] || |job.ch_stride[ALIGN_BITS-1:0] ||
      |job.llr_base0[ALIGN_BITS-1:0] || (job.two_cw && |job.llr_base1[ALIGN_BITS-1:0]);

  // field checks
  assign kbest_detected = !job.det_linear && (job.layers != LAYER_COUNT_W'(1));

  always_comb begin
    fail = '0;
    fail[FIELD_MODE] = job.mode_dfts && !DFTS_EN;
    fail[FIELD_LAYERS] = (job.layers == '0) || (job.layers > LAYER_COUNT_W'(NUM_LAYERS));
    fail[FIELD_KBEST] = kbest_detected &&
        ((job.kbest == KBEST_RESERVED) || (kbest_size(job.kbest) > 5'(KBEST_MAX)));
    fail[FIELD_CODEWORDS] = job.two_cw && (job.layers < LAYER_COUNT_W'(2));
    fail[FIELD_PRB] = (job.num_prb == '0) || (PRB_CMP_W'(job.num_prb) > PRB_CMP_W'(PRB_LIMIT));
    fail[FIELD_SYMBOLS] = (job.num_symbols == '0) || (job.num_symbols > SYMBOL_W'(SYMBOLS_MAX));
    fail[FIELD_DFTS_SIZE] = job.mode_dfts && !dfts_prb_ok;
    fail[FIELD_DFTS_LOAD] = job.mode_dfts && dfts_load_over;
    fail[FIELD_ALIGN] = align_fail;
    fail[FIELD_RESERVED] = |(word0 & D0_RESERVED_MASK) || |(word1 & D1_RESERVED_MASK);
  end

  // lowest failing code
  always_comb begin
    field = FIELD_NONE;
    for (int code = int'(FIELD_RESERVED); code >= int'(FIELD_MODE); code--) begin
      if (fail[code]) begin
        field = field_e'(code);
      end
    end
  end

  // result register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= ring_check_desc_valid && !jobs_check_cancel;
    end
  end

  always_ff @(posedge clk) begin
    if (ring_check_desc_valid) begin
      ctx_q <= ring_check_ctx;
      job_q <= job;
    end
  end

  assign check_jobs_valid = valid_q;
  assign check_jobs_ctx   = ctx_q;
  assign check_jobs_job   = job_q;

endmodule
