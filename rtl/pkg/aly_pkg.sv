// Aylsham-LSD shared types

package aly_pkg;

  // Widths are sized for the large build; the small build uses the same
  // structs and holds the lanes of absent layers and antennas at zero.

  // build limits
  localparam int unsigned LAYERS_MAX = 4;
  localparam int unsigned ANTENNAS_MAX = 8;
  localparam int unsigned ENGINES_MAX = 2;
  localparam int unsigned K_MAX = 16;
  localparam int unsigned LIST_MAX = K_MAX + 1;
  localparam int unsigned LEVELS_MAX = 2 * LAYERS_MAX;
  localparam int unsigned QM_MAX = 8;
  localparam int unsigned PRB_MAX = 273;
  localparam int unsigned SUBCARRIERS_MAX = 12 * PRB_MAX;
  localparam int unsigned SYMBOLS_MAX = 14;
  localparam int unsigned DFTS_SIZE_MAX = 3240;
  localparam int unsigned DFTS_LOAD_MAX = 4800;
  localparam int unsigned OFF_DIAG_MAX = LAYERS_MAX * (LAYERS_MAX - 1) / 2;

  // jobs and contexts
  localparam int unsigned NUM_CTX = 8;
  localparam int unsigned CTX_W = $clog2(NUM_CTX);
  localparam int unsigned RING_ENTRIES = 64;
  localparam int unsigned RING_IDX_W = $clog2(RING_ENTRIES);
  localparam int unsigned RING_PTR_W = RING_IDX_W + 1;
  localparam int unsigned RING_WORDS = 8 * RING_ENTRIES;
  localparam int unsigned COMP_ENTRIES = 64;
  localparam int unsigned COMP_PTR_W = $clog2(COMP_ENTRIES) + 1;
  localparam int unsigned DESC_WORDS = 8;
  localparam int unsigned RECORD_BYTES = 32;

  // field widths
  localparam int unsigned PRB_W = 9;
  localparam int unsigned SYMBOL_W = 4;
  localparam int unsigned SUBCARRIER_W = 12;
  localparam int unsigned GROUP_W = 11;
  localparam int unsigned LAYER_W = 2;
  localparam int unsigned LAYER_COUNT_W = 3;
  localparam int unsigned TAG_W = 16;
  localparam int unsigned SEQ_W = 32;
  localparam int unsigned CREDIT_W = 20;

  // AXI4 master
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_BURST_MAX = 16;
  localparam logic [AXI_ID_W-1:0] AXI_RD_ID = '0;
  localparam logic [AXI_ID_W-1:0] AXI_WR_ID = '0;
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_EXOKAY = 2'b01;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // AXI4-Lite slave
  localparam int unsigned AXIL_ADDR_W = 12;
  localparam int unsigned AXIL_DATA_W = 32;
  localparam int unsigned AXIL_STRB_W = AXIL_DATA_W / 8;

  // numeric formats, see the numerical specification
  localparam int unsigned SAMPLE_W = 18;
  localparam int unsigned SAMPLE_FRAC = 9;
  localparam int unsigned TRI_W = 20;
  localparam int unsigned TRI_FRAC = 9;
  localparam int unsigned INV_W = 18;
  localparam int unsigned INV_FRAC = 17;
  localparam int unsigned EQ_W = 18;
  localparam int unsigned EQ_FRAC = 14;
  localparam int unsigned BIAS_W = 18;
  localparam int unsigned BIAS_FRAC = 17;
  localparam int unsigned GAIN_W = 18;
  localparam int unsigned GAIN_FRAC = 8;
  localparam int unsigned DIST_W = 24;
  localparam int unsigned DIST_FRAC = 6;
  localparam int unsigned PAM_W = 5;
  localparam int unsigned LLR_W = 8;
  localparam int unsigned SCALE_W = 8;
  localparam int unsigned SCALE_FRAC = 4;
  localparam int unsigned IQ_W = 16;
  localparam int unsigned EXP_W = 8;
  localparam int unsigned MANT_W = 16;

  // shared arithmetic blocks, fully pipelined
  localparam int unsigned RSQRT_IN_W = 40;
  localparam int unsigned RSQRT_MANT_W = 17;
  localparam int unsigned RSQRT_LATENCY = 5;
  localparam int unsigned RECIP_IN_W = 32;
  localparam int unsigned RECIP_MANT_W = 18;
  localparam int unsigned RECIP_LATENCY = 4;
  localparam int unsigned ARITH_EXP_W = 7;

  // DFT-spread transform, see the numerical specification
  localparam int unsigned IDFT_W = 18;
  localparam int unsigned IDFT_EXP_W = 5;
  localparam int unsigned TWIDDLE_W = 17;
  localparam int unsigned TWIDDLE_FRAC = 15;
  localparam int unsigned TWIDDLE_TURN_W = 12;
  localparam int unsigned TWIDDLE_STEP_W = 32;
  localparam int unsigned DFTS_SIZES = 53;

  // DFT-spread whitening, see the numerical specification
  localparam int unsigned GINV_DIAG_W = 25;
  localparam int unsigned GINV_OFF_W = 26;
  localparam int unsigned GINV_FRAC = 24;

  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [SYMBOL_W-1:0] symbol_t;
  typedef logic [SUBCARRIER_W-1:0] subcarrier_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [LAYER_W-1:0] layer_t;
  typedef logic [LAYER_COUNT_W-1:0] layer_count_t;
  typedef logic signed [SAMPLE_W-1:0] sample_t;
  typedef logic signed [TRI_W-1:0] tri_t;
  typedef logic [INV_W-1:0] inv_t;
  typedef logic signed [EQ_W-1:0] eq_t;
  typedef logic [BIAS_W-1:0] bias_t;
  typedef logic [GAIN_W-1:0] gain_t;
  typedef logic [DIST_W-1:0] dist_t;
  typedef logic signed [PAM_W-1:0] pam_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic [SCALE_W-1:0] scale_t;
  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic signed [IDFT_W-1:0] idft_t;
  typedef logic [IDFT_EXP_W-1:0] idft_exp_t;
  typedef logic [GINV_DIAG_W-1:0] ginv_diag_t;
  typedef logic signed [GINV_OFF_W-1:0] ginv_off_t;

  typedef struct packed {
    sample_t re;
    sample_t im;
  } sample_cplx_t;

  typedef struct packed {
    tri_t re;
    tri_t im;
  } tri_cplx_t;

  typedef struct packed {
    eq_t re;
    eq_t im;
  } eq_cplx_t;

  typedef struct packed {
    idft_t re;
    idft_t im;
  } idft_cplx_t;

  typedef struct packed {
    ginv_off_t re;
    ginv_off_t im;
  } ginv_cplx_t;

  // descriptor encodings
  typedef enum logic [1:0] {
    MOD_QPSK   = 2'd0,
    MOD_16QAM  = 2'd1,
    MOD_64QAM  = 2'd2,
    MOD_256QAM = 2'd3
  } mod_e;

  typedef enum logic [1:0] {
    KBEST_4 = 2'd0,
    KBEST_8 = 2'd1,
    KBEST_16 = 2'd2,
    KBEST_RESERVED = 2'd3
  } kbest_e;

  typedef enum logic [1:0] {
    GRAN_2  = 2'd0,
    GRAN_4  = 2'd1,
    GRAN_6  = 2'd2,
    GRAN_12 = 2'd3
  } gran_e;

  // completion status, most severe wins
  typedef enum logic [2:0] {
    STATUS_OK = 3'd0,
    STATUS_INVALID = 3'd1,
    STATUS_READ_ERROR = 3'd2,
    STATUS_WRITE_ERROR = 3'd3,
    STATUS_ABORTED = 3'd4
  } status_e;

  // INVALID field codes, lowest failing code reported
  typedef enum logic [7:0] {
    FIELD_NONE = 8'd0,
    FIELD_MODE = 8'd1,
    FIELD_LAYERS = 8'd2,
    FIELD_KBEST = 8'd3,
    FIELD_CODEWORDS = 8'd4,
    FIELD_PRB = 8'd5,
    FIELD_SYMBOLS = 8'd6,
    FIELD_DFTS_SIZE = 8'd7,
    FIELD_DFTS_LOAD = 8'd8,
    FIELD_ALIGN = 8'd9,
    FIELD_RESERVED = 8'd10
  } field_e;

  // descriptor word 0 bit positions
  localparam int unsigned D0_MODE = 0;
  localparam int unsigned D0_LINEAR = 1;
  localparam int unsigned D0_SEED = 2;
  localparam int unsigned D0_TWO_CW = 3;
  localparam int unsigned D0_PACED = 4;
  localparam int unsigned D0_LAYERS_LSB = 8;
  localparam int unsigned D0_KBEST_LSB = 12;
  localparam int unsigned D0_GRAN_LSB = 14;
  localparam int unsigned D0_MOD0_LSB = 16;
  localparam int unsigned D0_MOD1_LSB = 18;
  localparam int unsigned D0_SCALE_LSB = 24;
  localparam logic [31:0] D0_RESERVED_MASK = 32'h00F0_08E0;
  localparam int unsigned D1_PRB_LSB = 0;
  localparam int unsigned D1_SYMBOLS_LSB = 12;
  localparam int unsigned D1_TAG_LSB = 16;
  localparam logic [31:0] D1_RESERVED_MASK = 32'h0000_0E00;

  // job context, copied from the ring at job start
  typedef struct packed {
    logic mode_dfts;
    logic det_linear;
    logic seed_en;
    logic two_cw;
    logic paced;
    layer_count_t layers;
    kbest_e kbest;
    gran_e gran;
    mod_e mod0;
    mod_e mod1;
    scale_t llr_scale;
    logic [PRB_W-1:0] num_prb;
    symbol_t num_symbols;
    logic [TAG_W-1:0] job_tag;
    addr_t re_base;
    addr_t re_stride;
    addr_t ch_base;
    addr_t ch_stride;
    addr_t llr_base0;
    addr_t llr_base1;
    logic [SEQ_W-1:0] seq;
    logic [RING_IDX_W-1:0] slot;
    logic invalid;
    field_e field;
  } job_t;

  // every stream item starts with this header; a marker has no payload
  typedef struct packed {
    logic marker;
    status_e status;
    field_e field;
    ctx_t ctx;
    symbol_t symbol;
    logic symbol_first;
    logic symbol_last;
  } item_hdr_t;

  // aly_rd to aly_qr and aly_mmse: one layer column of a channel group
  typedef struct packed {
    item_hdr_t hdr;
    group_t group;
    layer_t layer;
    logic layer_last;
    sample_cplx_t [ANTENNAS_MAX-1:0] h;
  } chan_item_t;

  // aly_rd to aly_qr and aly_mmse: one resource element
  typedef struct packed {
    item_hdr_t hdr;
    subcarrier_t subcarrier;
    sample_cplx_t [ANTENNAS_MAX-1:0] y;
  } re_item_t;

  // aly_qr to the dispatcher: rotated RE with its group's triangle
  typedef struct packed {
    item_hdr_t hdr;
    subcarrier_t subcarrier;
    logic [LAYERS_MAX-1:0][LAYER_W-1:0] perm;
    tri_cplx_t [LAYERS_MAX-1:0] y_rot;
    tri_t [LAYERS_MAX-1:0] r_diag;
    inv_t [LAYERS_MAX-1:0] r_diag_inv;
    tri_cplx_t [OFF_DIAG_MAX-1:0] r_off;
  } rot_item_t;

  // aly_mmse to aly_lin: equalized RE in natural layer order
  typedef struct packed {
    item_hdr_t hdr;
    subcarrier_t subcarrier;
    eq_cplx_t [LAYERS_MAX-1:0] x_eq;
    bias_t [LAYERS_MAX-1:0] bias;
    gain_t [LAYERS_MAX-1:0] gain;
  } eq_item_t;

  // aly_idft to aly_white: one time sample of every layer, mantissas with
  // the block exponent of each layer
  typedef struct packed {
    item_hdr_t hdr;
    subcarrier_t sample;
    idft_cplx_t [LAYERS_MAX-1:0] z;
    idft_exp_t [LAYERS_MAX-1:0] exponent;
  } idft_item_t;

  // aly_mmse to aly_white: inverse of one group's regularized Gram matrix,
  // entries above the diagonal in the order of off_index
  typedef struct packed {
    item_hdr_t hdr;
    group_t group;
    ginv_diag_t [LAYERS_MAX-1:0] diag;
    ginv_cplx_t [OFF_DIAG_MAX-1:0] off;
  } ginv_item_t;

  // aly_lin to the dispatcher: seed (natural order) or linear LLRs
  typedef struct packed {
    item_hdr_t hdr;
    subcarrier_t subcarrier;
    pam_t [LAYERS_MAX-1:0] seed_re;
    pam_t [LAYERS_MAX-1:0] seed_im;
    llr_t [LAYERS_MAX-1:0][QM_MAX-1:0] llr;
  } lin_item_t;

  // dispatcher to one engine; levels are in tree order, level 0 first
  typedef struct packed {
    ctx_t ctx;
    kbest_e kbest;
    layer_count_t layers;
    mod_e [LAYERS_MAX-1:0] mod_sorted;
    tri_cplx_t [LAYERS_MAX-1:0] y_rot;
    tri_t [LAYERS_MAX-1:0] r_diag;
    inv_t [LAYERS_MAX-1:0] r_diag_inv;
    tri_cplx_t [OFF_DIAG_MAX-1:0] r_off;
    logic seed_valid;
    pam_t [LEVELS_MAX-1:0] seed;
  } kb_vector_t;

  typedef struct packed {
    logic valid;
    dist_t distance;
    pam_t [LEVELS_MAX-1:0] sym;
  } kb_entry_t;

  // one engine's result; entry LIST_MAX-1 is the seed path
  typedef struct packed {
    ctx_t ctx;
    kb_entry_t [LIST_MAX-1:0] entry;
  } kb_list_t;

  // collector to aly_llr
  typedef struct packed {
    item_hdr_t hdr;
    subcarrier_t subcarrier;
    logic bypass;
    layer_count_t layers;
    logic [LAYERS_MAX-1:0][LAYER_W-1:0] perm;
    mod_e [LAYERS_MAX-1:0] mod_sorted;
    kb_entry_t [LIST_MAX-1:0] entry;
    llr_t [LAYERS_MAX-1:0][QM_MAX-1:0] llr;
  } list_item_t;

  // aly_llr to aly_wr: LLRs of one RE in natural layer order, bit 0 first
  typedef struct packed {
    item_hdr_t hdr;
    subcarrier_t subcarrier;
    llr_t [LAYERS_MAX-1:0][QM_MAX-1:0] llr;
  } llr_item_t;

  // one merge decision: a symbol or the marker of a job from source a or b
  typedef struct packed {
    logic source_b;
    ctx_t ctx;
    symbol_t symbol;
    logic marker;
  } mix_entry_t;

  // aly_wr to aly_cfg: a job's record is written and acknowledged
  typedef struct packed {
    ctx_t ctx;
    status_e status;
  } done_t;

  // clock-gated units, one gate each
  typedef enum logic [3:0] {
    UNIT_RD = 4'd0,
    UNIT_MMSE = 4'd1,
    UNIT_QR = 4'd2,
    UNIT_LIN = 4'd3,
    UNIT_KB0 = 4'd4,
    UNIT_KB1 = 4'd5,
    UNIT_LLR = 4'd6,
    UNIT_WR = 4'd7,
    UNIT_IDFT = 4'd8,
    UNIT_WHITE = 4'd9
  } unit_e;

  localparam int unsigned NUM_GATED = 10;

  // Qm of a modulation code
  function automatic logic [3:0] mod_bits(mod_e modulation);
    return {1'b0, modulation, 1'b0} + 4'd2;
  endfunction

  // PAM points per real dimension
  function automatic logic [4:0] mod_pam_points(mod_e modulation);
    return 5'd2 << modulation;
  endfunction

  // position of R entry (row, col), col above row, in r_off:
  // (0,1), (0,2), (0,3), (1,2), (1,3), (2,3)
  function automatic int unsigned off_index(int unsigned row, int unsigned col);
    return row * (2 * LAYERS_MAX - row - 1) / 2 + col - row - 1;
  endfunction

  function automatic logic [4:0] kbest_size(kbest_e kbest);
    return 5'd4 << kbest;
  endfunction

  function automatic logic [3:0] gran_size(gran_e gran);
    case (gran)
      GRAN_2:  return 4'd2;
      GRAN_4:  return 4'd4;
      GRAN_6:  return 4'd6;
      default: return 4'd12;
    endcase
  endfunction

  // An INVALID job is only a marker, so it takes the CP-OFDM path.
  function automatic logic takes_dfts_path(job_t job);
    return job.mode_dfts && !job.invalid;
  endfunction

endpackage
