// K-best engine types and arithmetic

package aly_kb_pkg;

  import aly_pkg::*;

  // interleave depth of a level stage, equal to its selection loop length
  localparam int unsigned SLOTS = 5;
  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned STORES = 2;
  localparam int unsigned STORES_FIRST = 4;
  localparam int unsigned RANK_W = $clog2(K_MAX);
  localparam int unsigned COUNT_W = $clog2(K_MAX + 1);

  // scaled R entries and residuals
  localparam int unsigned CONST_W = 16;
  localparam int unsigned SCALE_SHIFT = 13;
  localparam int unsigned ROW_W = 24;
  localparam int unsigned ROW_FRAC = 12;
  localparam int unsigned RESID_W = 32;
  localparam int unsigned MAG_W = 21;
  localparam int unsigned SQUARE_W = 2 * MAG_W;
  localparam int unsigned SQUARE_SHIFT = 2 * ROW_FRAC - DIST_FRAC;
  localparam int unsigned STEP_W = 6;
  localparam int unsigned MIDPOINTS = 7;

  localparam dist_t DIST_SAT = '1;

  // vectors in flight per engine; each keeps a row per level and a list head
  localparam int unsigned VECTOR_IDS = 128;
  localparam int unsigned VECTOR_ID_W = $clog2(VECTOR_IDS);
  localparam int unsigned UPPER_MAX = LAYERS_MAX - 1;

  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [VECTOR_ID_W-1:0] vector_id_t;
  typedef logic [RANK_W-1:0] rank_t;
  typedef logic [COUNT_W-1:0] count_t;
  typedef logic signed [ROW_W-1:0] row_t;
  typedef logic signed [RESID_W-1:0] resid_t;
  typedef logic [SQUARE_W-1:0] square_t;
  typedef logic signed [STEP_W-1:0] step_t;

  typedef pam_t [LEVELS_MAX-1:0] sym_t;

  typedef struct packed {
    row_t re;
    row_t im;
  } row_cplx_t;

  // vector as held inside the engine, R scaled by its column constant
  typedef struct packed {
    ctx_t ctx;
    kbest_e kbest;
    layer_count_t layers;
    mod_e [LAYERS_MAX-1:0] mod_sorted;
    tri_cplx_t [LAYERS_MAX-1:0] y_rot;
    row_t [LAYERS_MAX-1:0] rs_diag;
    row_cplx_t [OFF_DIAG_MAX-1:0] rs_off;
    logic seed_valid;
    pam_t [LEVELS_MAX-1:0] seed;
    dist_t seed_distance;
  } kb_work_t;

  // One level's share of a vector. off[k] is S(p, p + 1 + k), and the
  // entries a level does not use sit on top, so a RAM stores the low bits.
  typedef struct packed {
    row_cplx_t [UPPER_MAX-1:0] off;
    row_t diag;
    tri_t y;
    logic [4:0] points;
    kbest_e kbest;
  } kb_row_t;

  // what the list stage needs of a vector
  typedef struct packed {
    ctx_t ctx;
    layer_count_t layers;
    logic seed_valid;
    pam_t [LEVELS_MAX-1:0] seed;
    dist_t seed_distance;
  } kb_head_t;

  // one child of a parent, ready for selection
  typedef struct packed {
    logic  valid;
    dist_t distance;
    pam_t  symbol;
  } kb_child_t;

  // Schnorr-Euchner enumeration state of one parent
  typedef struct packed {
    step_t up_next;
    step_t down_next;
    logic  up_first;
  } kb_zigzag_t;

  // selection state of a parent, the part the top-two tree reads
  typedef struct packed {
    kb_child_t  first;
    kb_child_t  second;
    kb_zigzag_t zigzag;
  } kb_select_t;

  // Rest of a parent, read only for a winner. Symbols are indexed by
  // hardware level and the upper ones sit on top.
  typedef struct packed {
    pam_t [LEVELS_MAX-1:0] sym;
    resid_t resid;
    dist_t distance;
  } kb_path_t;

  // survivor passed from one level to the next
  typedef struct packed {
    dist_t distance;
    pam_t [LEVELS_MAX-1:0] sym;
  } kb_survivor_t;

  // bits of a level's row and of its parents' paths
  function automatic int unsigned row_width(int unsigned level);
    return $bits(kb_row_t) - $bits(row_cplx_t) * (UPPER_MAX - level / 2);
  endfunction

  function automatic int unsigned path_width(int unsigned level);
    return $bits(kb_path_t) - PAM_W * (LEVELS_MAX - level);
  endfunction

  // candidate inside the top-two tree
  typedef struct packed {
    logic valid;
    dist_t distance;
    logic [RANK_W-1:0] parent;
    logic second;
    pam_t symbol;
  } kb_cand_t;

  typedef struct packed {
    kb_cand_t first;
    kb_cand_t second;
  } kb_pair_t;

  // what the collector does with the next item in dispatch order
  typedef enum logic [1:0] {
    ROUTE_ENGINE = 2'd0,
    ROUTE_BYPASS = 2'd1,
    ROUTE_MARKER = 2'd2
  } kb_route_e;

  // dispatch-order record, one per item
  typedef struct packed {
    kb_route_e route;
    logic engine;
    item_hdr_t hdr;
    subcarrier_t subcarrier;
    layer_count_t layers;
    logic [LAYERS_MAX-1:0][LAYER_W-1:0] perm;
    mod_e [LAYERS_MAX-1:0] mod_sorted;
  } kb_order_t;

  // modulation of a natural layer; two codewords split the layers as TS 36.211 does
  function automatic mod_e layer_mod(job_t job, layer_t layer);
    if (job.two_cw && 32'(layer) >= 32'(job.layers) / 2) begin
      return job.mod1;
    end
    return job.mod0;
  endfunction

  // round-to-nearest modulation constant C_m, 16 fraction bits
  function automatic logic [CONST_W-1:0] mod_const(mod_e modulation);
    case (modulation)
      MOD_QPSK:  return 16'd46341;
      MOD_16QAM: return 16'd20724;
      MOD_64QAM: return 16'd10112;
      default:   return 16'd5026;
    endcase
  endfunction

  // index of R(i, j), i < j, in the packed upper triangle
  // scale one R entry by C_m
  function automatic row_t scale_entry(tri_t value, logic [CONST_W-1:0] constant);
    logic signed [TRI_W+CONST_W:0] product;
    product = value * $signed({1'b0, constant});
    product = product + (TRI_W + CONST_W + 1)'(1 << (SCALE_SHIFT - 1));
    return row_t'(product >>> SCALE_SHIFT);
  endfunction

  // magnitude clamp ahead of the squarer
  function automatic logic [MAG_W:0] resid_magnitude(resid_t value);
    resid_t magnitude;
    magnitude = (value < 0) ? -value : value;
    if (magnitude >= resid_t'(1 << MAG_W)) begin
      return {1'b1, MAG_W'(0)};
    end
    return {1'b0, magnitude[MAG_W-1:0]};
  endfunction

  // Square of a magnitude from the partial products on and above the
  // diagonal, with each cross product taken once at twice its weight. It
  // needs about half the adders of a full multiplier.
  function automatic square_t magnitude_square(logic [MAG_W-1:0] value);
    square_t sum;
    sum = '0;
    for (int unsigned i = 0; i < MAG_W; i++) begin
      sum = sum + ({SQUARE_W{value[i]}}
          & (((square_t'(value) >> (i + 1)) << (2 * i + 2)) | (square_t'(1) << (2 * i))));
    end
    return sum;
  endfunction

  // rounded, saturated square in distance units
  function automatic dist_t square_to_dist(logic big, square_t square);
    logic [SQUARE_W:0] rounded;
    if (big) begin
      return DIST_SAT;
    end
    rounded = ({1'b0, square} + (SQUARE_W + 1)'(1 << (SQUARE_SHIFT - 1))) >> SQUARE_SHIFT;
    return (rounded > (SQUARE_W + 1)'(DIST_SAT)) ? DIST_SAT : dist_t'(rounded);
  endfunction

  function automatic dist_t dist_add(dist_t parent, dist_t delta);
    logic [DIST_W:0] sum;
    sum = {1'b0, parent} + {1'b0, delta};
    return sum[DIST_W] ? DIST_SAT : sum[DIST_W-1:0];
  endfunction

  // next point of the zigzag, or none when both sides are spent
  function automatic logic zigzag_step(kb_zigzag_t state, logic [4:0] points, output pam_t symbol,
                                       output kb_zigzag_t next);
    step_t limit;
    logic  up_ok;
    logic  down_ok;
    limit = step_t'(points) - step_t'(1);
    up_ok = state.up_next <= limit;
    down_ok = state.down_next >= -limit;
    next = state;
    symbol = '0;
    if (up_ok && (state.up_first || !down_ok)) begin
      symbol = pam_t'(state.up_next);
      next.up_next = state.up_next + step_t'(2);
      next.up_first = 1'b0;
      return 1'b1;
    end
    if (down_ok) begin
      symbol = pam_t'(state.down_next);
      next.down_next = state.down_next - step_t'(2);
      next.up_first = 1'b1;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // the left candidate wins ties, it has the lower parent rank
  function automatic logic cand_better(kb_cand_t left, kb_cand_t right);
    return left.valid && (!right.valid || left.distance <= right.distance);
  endfunction

  function automatic kb_pair_t pair_merge(kb_pair_t left, kb_pair_t right);
    kb_pair_t merged;
    if (cand_better(left.first, right.first)) begin
      merged.first  = left.first;
      merged.second = cand_better(left.second, right.first) ? left.second : right.first;
    end else begin
      merged.first  = right.first;
      merged.second = cand_better(left.first, right.second) ? left.first : right.second;
    end
    return merged;
  endfunction

  localparam int unsigned TERMS = 2 * LAYERS_MAX - 1;

  typedef resid_t [TERMS-1:0] terms_t;

  // Summands of the residual b at one hardware level: the rotated component
  // in residual units, then the interference of every chosen upper symbol.
  function automatic terms_t row_terms(kb_row_t row, sym_t sym, int unsigned level,
                                       int unsigned num_layers);
    int unsigned position;
    int unsigned upper_level;
    terms_t terms;
    position = num_layers - 1 - level / 2;
    terms = '0;
    terms[0] = resid_t'(row.y) <<< (ROW_FRAC - TRI_FRAC);
    for (int unsigned k = 0; k < UPPER_MAX; k++) begin
      if (position + 1 + k < num_layers) begin
        upper_level = 2 * (num_layers - 2 - position - k);
        if (level % 2 == 0) begin
          terms[2*k+1] = -(resid_t'(row.off[k].re) * resid_t'(sym[upper_level]));
          terms[2*k+2] = resid_t'(row.off[k].im) * resid_t'(sym[upper_level+1]);
        end else begin
          terms[2*k+1] = -(resid_t'(row.off[k].re) * resid_t'(sym[upper_level+1]));
          terms[2*k+2] = -(resid_t'(row.off[k].im) * resid_t'(sym[upper_level]));
        end
      end
    end
    return terms;
  endfunction

  function automatic resid_t child_resid(resid_t resid, row_t diag, pam_t symbol);
    return resid - resid_t'(diag) * resid_t'(symbol);
  endfunction

  // PAM points of one hardware level for a vector, one when the layer is absent
  function automatic logic [4:0] level_points(kb_work_t work, int unsigned level,
                                              int unsigned num_layers);
    int unsigned position;
    position = num_layers - 1 - level / 2;
    if (position >= 32'(work.layers)) begin
      return 5'd1;
    end
    return mod_pam_points(work.mod_sorted[position]);
  endfunction

  // row of one hardware level, taken from the scaled vector
  function automatic kb_row_t level_row(kb_work_t work, int unsigned level,
                                        int unsigned num_layers);
    int unsigned position;
    kb_row_t row;
    position = num_layers - 1 - level / 2;
    row = '0;
    row.y = (level % 2 == 0) ? work.y_rot[position].re : work.y_rot[position].im;
    row.diag = work.rs_diag[position];
    for (int unsigned k = 0; k < UPPER_MAX; k++) begin
      if (position + 1 + k < num_layers) begin
        row.off[k] = work.rs_off[off_index(position, position+1+k)];
      end
    end
    row.points = level_points(work, level, num_layers);
    row.kbest  = work.kbest;
    return row;
  endfunction

  // Nearest point of a level, from the midpoints 2k diag that the residual
  // lies strictly above, so a residual on a midpoint takes the smaller point.
  function automatic pam_t nearest_point(logic [4:0] points, logic [MIDPOINTS-1:0] above_neg,
                                         logic above_zero, logic [MIDPOINTS-1:0] above_pos);
    int count;
    count = int'(above_zero);
    for (int k = 0; k < MIDPOINTS; k++) begin
      if (2 * (k + 1) <= int'(points) - 2) begin
        count = count + int'(above_pos[k]) + int'(above_neg[k]);
      end
    end
    return pam_t'(2 * count - (int'(points) - 1));
  endfunction

  // seed symbols moved from tree levels to hardware levels
  function automatic sym_t hardware_seed(kb_work_t work, int unsigned num_layers);
    sym_t sym;
    int unsigned offset;
    offset = 2 * (num_layers - 32'(work.layers));
    sym = '0;
    for (int unsigned level = 0; level < LEVELS_MAX; level++) begin
      if (level >= offset && level < 2 * num_layers) begin
        sym[level] = work.seed[level-offset];
      end
    end
    return sym;
  endfunction

endpackage
