// aly_white internal formats

package aly_white_pkg;

  import aly_pkg::*;

  // group sums, mean and covariance, 24 fraction bits
  localparam int unsigned SUM_DIAG_W = 36;
  localparam int unsigned SUM_OFF_W = 37;
  localparam int unsigned COV_W = 26;
  localparam int unsigned COV_FRAC = GINV_FRAC;
  localparam logic [GINV_DIAG_W-1:0] UNIT_DIAG = GINV_DIAG_W'(1 << COV_FRAC);

  // inverse factor and negated inverse sums, 16 fraction bits
  localparam int unsigned FACTOR_W = 30;
  localparam int unsigned FACTOR_FRAC = 16;

  // scaled time sample, 16 fraction bits
  localparam int unsigned SCALED_W = 20;
  localparam int unsigned SCALED_FRAC = 16;

  localparam int unsigned COUNT_W = GROUP_W + 1;

  // solver products and accumulator
  localparam int unsigned OP_A_W = 38;
  localparam int unsigned OP_B_W = 31;
  localparam int unsigned ACC_W = OP_A_W + OP_B_W + 3;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned INDEX_W = 3;

  typedef logic signed [OP_A_W-1:0] op_a_t;
  typedef logic signed [OP_B_W-1:0] op_b_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic [INDEX_W-1:0] index_t;

  typedef enum logic [2:0] {
    PH_MEAN,
    PH_COV,
    PH_VOFF,
    PH_ROW,
    PH_SCHUR,
    PH_NUPD,
    PH_CHAN
  } phase_e;

  // component cursor, entry (i, j) and its real or imaginary part
  typedef struct packed {
    logic   valid;
    index_t i;
    index_t j;
    logic   comp;
  } cursor_t;

  // one real product of a component
  typedef struct packed {
    op_a_t a;
    op_b_t b;
    logic  negate;
  } term_t;

  typedef logic [SUM_DIAG_W-1:0] sum_diag_t;
  typedef logic signed [SUM_OFF_W-1:0] sum_off_t;
  typedef logic signed [COV_W-1:0] cov_t;
  typedef logic signed [FACTOR_W-1:0] factor_t;
  typedef logic signed [SCALED_W-1:0] scaled_t;

  typedef struct packed {
    sum_off_t re;
    sum_off_t im;
  } sum_cplx_t;

  typedef struct packed {
    cov_t re;
    cov_t im;
  } cov_cplx_t;

  typedef struct packed {
    factor_t re;
    factor_t im;
  } factor_cplx_t;

  typedef struct packed {
    scaled_t re;
    scaled_t im;
  } scaled_cplx_t;

  // one solved symbol, read by the apply stage
  typedef struct packed {
    ctx_t ctx;
    symbol_t symbol;
    logic whiten;
    logic lin_payload;
    layer_count_t layers;
    factor_t [LAYERS_MAX-1:0] v_diag;
    factor_cplx_t [OFF_DIAG_MAX-1:0] v_off;
    bias_t [LAYERS_MAX-1:0] bias;
    gain_t [LAYERS_MAX-1:0] gain;
    logic [RSQRT_MANT_W-1:0] root_mant;
    logic signed [ARITH_EXP_W-1:0] root_exp;
  } slot_t;

  // a Cholesky sub-step with no component
  function automatic logic phase_empty(phase_e phase, index_t step, index_t top);
    case (phase)
      PH_VOFF: return step == '0;
      PH_ROW, PH_SCHUR, PH_NUPD: return step == top;
      default: return 1'b0;
    endcase
  endfunction

endpackage
