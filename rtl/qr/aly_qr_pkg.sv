// QR decomposition internal types

package aly_qr_pkg;

  import aly_pkg::*;

  // working column entries and unit vectors
  localparam int unsigned WORK_W = 24;
  localparam int unsigned WORK_FRAC = 12;
  localparam int unsigned QVEC_W = 18;
  localparam int unsigned QVEC_FRAC = 16;

  // exact sums of products, 24 fraction bits
  localparam int unsigned PROD_W = 2 * WORK_W + 1;
  localparam int unsigned ACC_W = PROD_W + 4;

  // rounded Gram entries (12 fraction) and scaled projections (12 fraction)
  localparam int unsigned GRAM_W = ACC_W - 12;
  localparam int unsigned PROJ_W = WORK_W;

  // row beats
  localparam int unsigned BEAT_ROWS = 2;
  localparam int unsigned DECOMP_INTERVAL = 6;

  // A step whose rows fit in the decomposition interval forms its Gram
  // products one row per cycle, which adds cycles to its latency.
  function automatic logic gram_serial(int unsigned beats);
    return beats * BEAT_ROWS <= DECOMP_INTERVAL;
  endfunction

  function automatic int unsigned gram_delay(int unsigned beats);
    return gram_serial(beats) ? beats * (BEAT_ROWS - 1) : 0;
  endfunction

  typedef logic signed [WORK_W-1:0] work_t;
  typedef logic signed [QVEC_W-1:0] qvec_t;
  typedef logic signed [GRAM_W-1:0] gram_t;
  typedef logic signed [PROJ_W-1:0] proj_t;

  typedef struct packed {
    work_t re;
    work_t im;
  } work_cplx_t;

  typedef struct packed {
    qvec_t re;
    qvec_t im;
  } qvec_cplx_t;

  typedef struct packed {
    gram_t re;
    gram_t im;
  } gram_cplx_t;

  typedef struct packed {
    proj_t re;
    proj_t im;
  } proj_cplx_t;

  // two rows of the augmented matrix, one entry per column slot
  typedef struct packed {work_cplx_t [BEAT_ROWS-1:0][LAYERS_MAX-1:0] entry;} qr_beat_t;

  // per-decomposition state that travels with the beats
  typedef struct packed {
    item_hdr_t hdr;
    layer_count_t layers;
    logic [LAYERS_MAX-1:0][LAYER_W-1:0] slot_layer;
    logic [LAYERS_MAX-1:0][LAYER_W-1:0] perm;
    tri_t [LAYERS_MAX-1:0] r_diag;
    inv_t [LAYERS_MAX-1:0] r_diag_inv;
    tri_cplx_t [LAYERS_MAX-2:0][LAYERS_MAX-1:0] r_row;
  } qr_meta_t;

  // the triangle of one group, as the rotator attaches it to every RE
  typedef struct packed {
    item_hdr_t hdr;
    logic [LAYERS_MAX-1:0][LAYER_W-1:0] perm;
    tri_t [LAYERS_MAX-1:0] r_diag;
    inv_t [LAYERS_MAX-1:0] r_diag_inv;
    tri_cplx_t [OFF_DIAG_MAX-1:0] r_off;
  } qr_tri_t;

  // one finished group: triangle and the top rows of Q
  typedef struct packed {
    qr_tri_t triangle;
    qvec_cplx_t [LAYERS_MAX-1:0][ANTENNAS_MAX-1:0] q;
  } qr_result_t;

  // wide signed intermediate for rounding and saturation
  localparam int unsigned WIDE_W = 64;
  typedef logic signed [WIDE_W-1:0] wide_t;

  // rnd_s of the numerical specification, for a variable s
  function automatic wide_t round_shift(wide_t value, int unsigned shift);
    wide_t half;
    half = (shift == 0) ? '0 : wide_t'(1) <<< (shift - 1);
    return (value + half) >>> shift;
  endfunction

  // sat_w of the numerical specification, signed
  function automatic wide_t saturate(wide_t value, int unsigned width);
    wide_t limit;
    limit = (wide_t'(1) <<< (width - 1)) - 1;
    if (value > limit) begin
      return limit;
    end else if (value < -limit) begin
      return -limit;
    end
    return value;
  endfunction

  // Square of a working entry, adding each cross product once at twice its
  // weight. A negative value is folded to its one's complement f, and 2f + 1
  // completes its square, so no negation carry chain is needed.
  function automatic logic [2*WORK_W-1:0] entry_square(work_t value);
    logic [  WORK_W-2:0] folded;
    logic [2*WORK_W-1:0] sum;
    folded = value[WORK_W-2:0] ^ {(WORK_W - 1) {value[WORK_W-1]}};
    sum = value[WORK_W-1] ? (2 * WORK_W)'({folded, 1'b1}) : '0;
    for (int unsigned index = 0; index < WORK_W - 1; index++) begin
      sum = sum + ({(2 * WORK_W) {folded[index]}}
          & ((((2 * WORK_W)'(folded) >> (index + 1)) << (2 * index + 2))
          | ((2 * WORK_W)'(1) << (2 * index))));
    end
    return sum;
  endfunction

  // jobs that need a decomposition
  function automatic logic job_needs_qr(job_t job);
    return !job.det_linear && (job.layers != layer_count_t'(1));
  endfunction

endpackage
