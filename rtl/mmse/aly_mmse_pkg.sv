// Linear MMSE types

package aly_mmse_pkg;

  import aly_pkg::*;

  // internal formats
  localparam int unsigned GRAM_W = 41;
  localparam int unsigned GRAM_FRAC = 18;
  localparam int unsigned CHOL_W = 25;
  localparam int unsigned CHOL_FRAC = 14;
  localparam int unsigned NACC_W = 25;
  localparam int unsigned VINV_W = 26;
  localparam int unsigned VINV_FRAC = 24;
  localparam int unsigned WEIGHT_W = 24;
  localparam int unsigned WEIGHT_FRAC = 22;
  localparam int unsigned PROJ_W = 26;
  localparam int unsigned PROJ_FRAC = 14;
  localparam int unsigned DIAG_W = RECIP_IN_W;
  localparam int unsigned TRI_ENTRIES = LAYERS_MAX * (LAYERS_MAX + 1) / 2;
  localparam logic [RSQRT_IN_W-1:0] GRAM_ONE = RSQRT_IN_W'(1) << GRAM_FRAC;

  // Cholesky step timing; a step holds a group for this many cycles
  localparam int unsigned STEP_LATENCY = 12;
  localparam int unsigned FINISH_LATENCY_MIN = 8;
  localparam int unsigned GROUP_INTERVAL = 6;

  // Cholesky step update ops and their lane slots
  localparam int unsigned STEP_LANE_LIMIT = 16;
  localparam int unsigned STEP_SLOT_W = $clog2(GROUP_INTERVAL + 1);
  localparam int unsigned STEP_LANE_W = $clog2(STEP_LANE_LIMIT + 1);

  typedef enum logic [2:0] {
    OP_DIAG,
    OP_OFF_RE,
    OP_OFF_IM,
    OP_NACC_RE,
    OP_NACC_IM,
    OP_PIVOT
  } step_op_kind_e;

  typedef struct packed {
    step_op_kind_e kind;
    logic [LAYER_W-1:0] row;
    logic [LAYER_W-1:0] col;
  } step_op_t;

  typedef struct packed {
    logic placed;
    logic [STEP_SLOT_W-1:0] slot;
    logic [STEP_LANE_W-1:0] lane;
  } step_place_t;

  typedef logic signed [GRAM_W-1:0] gram_t;
  typedef logic signed [CHOL_W-1:0] chol_t;
  typedef logic signed [NACC_W-1:0] nacc_t;
  typedef logic signed [VINV_W-1:0] vinv_t;
  typedef logic signed [WEIGHT_W-1:0] weight_t;
  typedef logic signed [PROJ_W-1:0] proj_t;

  typedef logic signed [VINV_W+CHOL_W-1:0] lane_product_t;

  typedef struct packed {
    gram_t re;
    gram_t im;
  } gram_cplx_t;

  typedef struct packed {
    chol_t re;
    chol_t im;
  } chol_cplx_t;

  typedef struct packed {
    nacc_t re;
    nacc_t im;
  } nacc_cplx_t;

  typedef struct packed {
    vinv_t re;
    vinv_t im;
  } vinv_cplx_t;

  typedef struct packed {
    weight_t re;
    weight_t im;
  } weight_cplx_t;

  typedef struct packed {
    proj_t re;
    proj_t im;
  } proj_cplx_t;

  // matrix state between Cholesky steps, upper triangle only
  typedef struct packed {
    gram_cplx_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0] s;
    nacc_cplx_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0] n;
    vinv_cplx_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0] v;
  } chol_state_t;

  // channel columns of one group, kept until the weights are formed
  typedef struct packed {
    layer_count_t layers;
    sample_cplx_t [LAYERS_MAX-1:0][ANTENNAS_MAX-1:0] h;
  } columns_t;

  // finished group result, the inverse factor packed row by row
  typedef struct packed {
    logic marker;
    ctx_t ctx;
    layer_count_t layers;
    weight_cplx_t [ANTENNAS_MAX-1:0][LAYERS_MAX-1:0] b;
    vinv_cplx_t [TRI_ENTRIES-1:0] v;
    bias_t [LAYERS_MAX-1:0] bias;
    gain_t [LAYERS_MAX-1:0] gain;
  } group_result_t;

  // per-group context used by the RE pipeline
  typedef struct packed {
    layer_count_t layers;
    vinv_cplx_t [TRI_ENTRIES-1:0] v;
    bias_t [LAYERS_MAX-1:0] bias;
    gain_t [LAYERS_MAX-1:0] gain;
  } group_context_t;

  // position of entry (row, col), row <= col, in the packed upper triangle
  function automatic int unsigned tri_index(int unsigned row, int unsigned col);
    return row * LAYERS_MAX - row * (row - 1) / 2 + col - row;
  endfunction

  // The finish stage feeds one reciprocal a layer per cycle from one cycle
  // after its start, so the gain of layer 0 is ready 5 + L cycles after it.
  function automatic int unsigned finish_latency(int unsigned num_layers);
    return (num_layers + 5 > FINISH_LATENCY_MIN) ? num_layers + 5 : FINISH_LATENCY_MIN;
  endfunction

  // K-best jobs of two or more layers without the seed skip the MMSE
  function automatic logic job_needs_mmse(logic det_linear, layer_count_t layers, logic seed_en);
    return det_linear || (layers == layer_count_t'(1)) || seed_en;
  endfunction

endpackage
