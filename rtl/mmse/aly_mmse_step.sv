// Cholesky step

module aly_mmse_step
  import aly_pkg::*;
  import aly_mmse_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned STEP = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         start,
    input  layer_count_t layers_in,
    input  chol_state_t  state_in,
    output logic         done,
    output layer_count_t layers_out,
    output chol_state_t  state_out
);

  localparam int unsigned ROW_PRODUCT_W = GRAM_W + RSQRT_MANT_W + 1;
  localparam int unsigned INV_PRODUCT_W = NACC_W + RSQRT_MANT_W + 1;
  localparam int unsigned SCHUR_PRODUCT_W = 2 * CHOL_W;
  localparam int unsigned NACC_PRODUCT_W = VINV_W + CHOL_W;
  localparam int unsigned SCHUR_SHIFT = 2 * CHOL_FRAC - GRAM_FRAC;
  localparam int unsigned NACC_SHIFT = VINV_FRAC;
  // the root of X with 18 fraction bits is Y * 2^(-7-E)
  localparam int unsigned ROOT_SHIFT = 16 - GRAM_FRAC / 2;
  localparam int unsigned ROW_SHIFT_BASE = GRAM_FRAC + ROOT_SHIFT - CHOL_FRAC;
  localparam int unsigned INV_SHIFT_OFFSET = VINV_FRAC - ROOT_SHIFT - CHOL_FRAC;
  localparam int unsigned DIAG_SHIFT_BASE = VINV_FRAC - ROOT_SHIFT;
  localparam int unsigned SHIFT_W = 6;
  // the pivot is at least 2^18, so E is at least 9
  localparam int unsigned EXP_MIN = 9;
  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned ROW_ALIGN = ROW_SHIFT_BASE + EXP_MIN - 1;
  localparam int unsigned INV_ALIGN = EXP_MIN - INV_SHIFT_OFFSET - 1;
  localparam int PIVOT = STEP;

  // Cycles are counted from the root's arrival in phase 0. The sources are
  // captured one cycle earlier, the last products are formed in phase 5 and
  // the step ends in phase 6, so no register holds a group for more than the
  // group interval.
  localparam int unsigned LEAD_STAGES = RSQRT_LATENCY;
  localparam int unsigned LAST_PHASE = GROUP_INTERVAL;
  localparam int unsigned FIRST_SLOT = 2;
  localparam int unsigned LAST_SLOT = GROUP_INTERVAL - 1;

  // scaling schedule, one entry (or one half of it) per cycle
  localparam int unsigned TRAIL = NUM_LAYERS - 1 - STEP;
  localparam int unsigned ENTRIES = NUM_LAYERS - 1;
  localparam int unsigned SCALE_VALUES = 2 * ENTRIES;
  localparam int unsigned SCALE_MULTS = (ENTRIES >= 2) ? 2 : 1;
  localparam int unsigned SCALE_SLOTS = (SCALE_VALUES + SCALE_MULTS - 1) / SCALE_MULTS;
  localparam int unsigned SOURCE_DEPTH = (SCALE_VALUES > 0) ? SCALE_VALUES : 1;
  localparam int unsigned SOURCE_W = (TRAIL > 0) ? GRAM_W : NACC_W;

  // update schedule
  localparam int unsigned LANE_LIMIT = 16;
  localparam int unsigned SLOT_W = $clog2(LAST_PHASE + 1);
  localparam int unsigned LANE_W = $clog2(LANE_LIMIT + 1);

  typedef enum logic [2:0] {
    OP_DIAG,
    OP_OFF_RE,
    OP_OFF_IM,
    OP_NACC_RE,
    OP_NACC_IM,
    OP_PIVOT
  } op_kind_e;

  typedef struct packed {
    op_kind_e kind;
    logic [LAYER_W-1:0] row;
    logic [LAYER_W-1:0] col;
  } op_t;

  typedef struct packed {
    logic placed;
    logic [SLOT_W-1:0] slot;
    logic [LANE_W-1:0] lane;
  } place_t;

  localparam int unsigned OP_COUNT = op_count();
  localparam int unsigned OP_DEPTH = (OP_COUNT > 0) ? OP_COUNT : 1;

  typedef op_t [OP_DEPTH-1:0] op_list_t;
  typedef place_t [OP_DEPTH-1:0] place_list_t;

  localparam op_list_t OPS = op_list();
  localparam int unsigned LANES = lanes_needed();
  localparam int unsigned LANE_DEPTH = (LANES > 0) ? LANES : 1;
  localparam place_list_t PLACES = schedule(LANES);

  typedef logic [LAST_PHASE:0] phase_mask_t;
  typedef phase_mask_t [OP_DEPTH-1:0] phase_list_t;

  localparam phase_list_t OP_ISSUE = op_phases(1'b0);
  localparam phase_list_t OP_WRITE = op_phases(1'b1);
  localparam logic [OP_DEPTH-1:0] OP_FINAL = op_final();

  // destination of each scaled value
  localparam int unsigned SLOT_DEPTH = (SCALE_SLOTS > 0) ? SCALE_SLOTS : 1;

  typedef logic [SLOT_DEPTH-1:0][SCALE_MULTS-1:0] value_flags_t;
  typedef logic [SLOT_DEPTH-1:0][SCALE_MULTS-1:0][LAYER_W-1:0] value_index_t;

  localparam value_flags_t VALUE_ROW = value_flags(2'd0);
  localparam value_flags_t VALUE_INV = value_flags(2'd1);
  localparam value_flags_t VALUE_IMAG = value_flags(2'd2);
  localparam value_index_t VALUE_INDEX = value_index();

  typedef logic signed [ROW_PRODUCT_W-1:0] row_product_t;
  typedef logic signed [INV_PRODUCT_W-1:0] inv_product_t;
  typedef logic signed [NACC_PRODUCT_W-1:0] nacc_product_t;
  typedef logic signed [NACC_W+1:0] nacc_wide_t;
  typedef logic signed [ROW_PRODUCT_W-ROW_ALIGN-1:0] row_aligned_t;
  typedef logic signed [INV_PRODUCT_W-INV_ALIGN-1:0] inv_aligned_t;
  typedef logic signed [SOURCE_W-1:0] source_t;

  logic rsqrt_valid;
  logic [RSQRT_MANT_W-1:0] rsqrt_mant;
  logic signed [ARITH_EXP_W-1:0] rsqrt_exp;
  logic [RSQRT_IN_W-1:0] diag_clamped;
  logic signed [RSQRT_MANT_W:0] mant_signed;
  logic [OFFSET_W-1:0] exp_offset;
  logic [SHIFT_W-1:0] diag_shift_right;

  logic pivot_start;
  logic [LEAD_STAGES-1:0] lead_q;
  logic [LAST_PHASE:1] phase_q;
  logic [LAST_PHASE:0] phase;
  logic done_q;
  layer_count_t layers_lead_q;
  layer_count_t layers_q;
  layer_count_t layers_out_q;
  layer_count_t phase_layers[LAST_PHASE+1];

  source_t source_q[SOURCE_DEPTH];
  source_t source_in[SOURCE_DEPTH];
  logic [SOURCE_DEPTH-1:0] source_load;
  logic [SOURCE_DEPTH-1:0] source_shift;
  logic [SCALE_MULTS-1:0] product_load;
  logic [SLOT_DEPTH-1:0][SCALE_MULTS-1:0] value_write;
  row_product_t [SCALE_MULTS-1:0] scale_product_q;
  vinv_t [SCALE_MULTS-1:0] scale_rounded;
  logic [SCALE_MULTS-1:0] scale_inverse;
  logic scale_load;
  chol_cplx_t [LAYERS_MAX-1:0] row_q;
  vinv_cplx_t [LAYERS_MAX-1:0] vinv_col_q;
  logic [LAYERS_MAX-1:0] row_load;
  logic pivot_write;
  logic inverse_load;

  vinv_t [LANE_DEPTH-1:0][1:0] lane_a;
  chol_t [LANE_DEPTH-1:0][1:0] lane_b;
  logic [LANE_DEPTH-1:0] lane_load;
  nacc_product_t [LANE_DEPTH-1:0][1:0] lane_product_q;

  chol_state_t carry_q;
  logic [OP_DEPTH-1:0] op_issue;
  logic [OP_DEPTH-1:0] op_write;
  logic [LAYERS_MAX-1:0] carry_take;
  logic [LAYERS_MAX-1:0] carry_load;
  gram_cplx_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0] s_update;
  nacc_cplx_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0] n_update;
  chol_state_t state_next;
  logic [LAYERS_MAX-1:0] out_load;

  // Round as ((p >>> (s - 1)) + 1) >>> 1, which equals rnd_s(p). The fixed
  // part of the shift is free, so only the exponent offset needs a shifter.
  function automatic chol_t round_row(row_product_t product, logic [OFFSET_W-1:0] offset);
    row_aligned_t aligned;
    aligned = row_aligned_t'(product >>> ROW_ALIGN) >>> offset;
    aligned = (aligned + 1) >>> 1;
    if (aligned > row_aligned_t'({1'b0, {(CHOL_W - 1) {1'b1}}})) begin
      return {1'b0, {(CHOL_W - 1) {1'b1}}};
    end
    if (aligned < -row_aligned_t'({1'b0, {(CHOL_W - 1) {1'b1}}})) begin
      return {1'b1, {(CHOL_W - 2) {1'b0}}, 1'b1};
    end
    return chol_t'(aligned);
  endfunction

  function automatic vinv_t round_inv(inv_product_t product, logic [OFFSET_W-1:0] offset);
    inv_aligned_t aligned;
    aligned = inv_aligned_t'(product >>> INV_ALIGN) >>> offset;
    aligned = (aligned + 1) >>> 1;
    if (aligned > inv_aligned_t'({1'b0, {(VINV_W - 1) {1'b1}}})) begin
      return {1'b0, {(VINV_W - 1) {1'b1}}};
    end
    if (aligned < -inv_aligned_t'({1'b0, {(VINV_W - 1) {1'b1}}})) begin
      return {1'b1, {(VINV_W - 2) {1'b0}}, 1'b1};
    end
    return vinv_t'(aligned);
  endfunction

  function automatic nacc_t sat_nacc(nacc_wide_t value);
    if (value > nacc_wide_t'({1'b0, {(NACC_W - 1) {1'b1}}})) begin
      return {1'b0, {(NACC_W - 1) {1'b1}}};
    end
    if (value < -nacc_wide_t'({1'b0, {(NACC_W - 1) {1'b1}}})) begin
      return {1'b1, {(NACC_W - 2) {1'b0}}, 1'b1};
    end
    return nacc_t'(value);
  endfunction

  // first phase in which a scaled entry can be read
  function automatic int entry_ready(int entry);
    return (2 * entry + 1) / int'(SCALE_MULTS) + 2;
  endfunction

  function automatic int row_ready(int row);
    return entry_ready(row - PIVOT - 1);
  endfunction

  function automatic int inv_ready(int row);
    return (row == PIVOT) ? 2 : entry_ready(int'(TRAIL) + row);
  endfunction

  function automatic int max_of(int left, int right);
    return (left > right) ? left : right;
  endfunction

  function automatic int op_ready(op_t op);
    case (op.kind)
      OP_DIAG: return row_ready(int'(op.row));
      OP_OFF_RE, OP_OFF_IM: return max_of(row_ready(int'(op.row)), row_ready(int'(op.col)));
      default: return max_of(inv_ready(int'(op.row)), row_ready(int'(op.col)));
    endcase
  endfunction

  // Schur updates, then inverse updates, then the new row of the inverse
  function automatic op_list_t op_list();
    op_list_t list;
    int count;
    list  = '0;
    count = 0;
    for (int i = PIVOT + 1; i < int'(NUM_LAYERS); i++) begin
      for (int j = i; j < int'(NUM_LAYERS); j++) begin
        if (j == i) begin
          list[count] = '{kind: OP_DIAG, row: LAYER_W'(i), col: LAYER_W'(j)};
          count += 1;
        end else begin
          list[count]   = '{kind: OP_OFF_RE, row: LAYER_W'(i), col: LAYER_W'(j)};
          list[count+1] = '{kind: OP_OFF_IM, row: LAYER_W'(i), col: LAYER_W'(j)};
          count += 2;
        end
      end
    end
    for (int i = 0; i < PIVOT; i++) begin
      for (int j = PIVOT + 1; j < int'(NUM_LAYERS); j++) begin
        list[count]   = '{kind: OP_NACC_RE, row: LAYER_W'(i), col: LAYER_W'(j)};
        list[count+1] = '{kind: OP_NACC_IM, row: LAYER_W'(i), col: LAYER_W'(j)};
        count += 2;
      end
    end
    for (int j = PIVOT + 1; j < int'(NUM_LAYERS); j++) begin
      list[count] = '{kind: OP_PIVOT, row: LAYER_W'(PIVOT), col: LAYER_W'(j)};
      count += 1;
    end
    return list;
  endfunction

  function automatic int unsigned op_count();
    int unsigned trail;
    trail = NUM_LAYERS - 1 - STEP;
    return trail * trail + trail + 2 * STEP * trail;
  endfunction

  // place each op in the first slot with a free lane once its operands are ready
  function automatic place_list_t schedule(int unsigned lanes);
    place_list_t places;
    op_list_t list;
    int used;
    places = '0;
    list   = op_list();
    for (int slot = FIRST_SLOT; slot <= LAST_SLOT; slot++) begin
      used = 0;
      for (int index = 0; index < int'(OP_COUNT); index++) begin
        if (!places[index].placed && op_ready(list[index]) <= slot && used < int'(lanes)) begin
          places[index] = '{placed: 1'b1, slot: SLOT_W'(slot), lane: LANE_W'(used)};
          used += 1;
        end
      end
    end
    return places;
  endfunction

  function automatic int unsigned lanes_needed();
    place_list_t places;
    int unsigned lanes;
    logic complete;
    lanes = 0;
    complete = (OP_COUNT == 0);
    while (!complete && lanes < LANE_LIMIT) begin
      lanes += 1;
      places   = schedule(lanes);
      complete = 1'b1;
      for (int index = 0; index < int'(OP_COUNT); index++) begin
        complete &= places[index].placed;
      end
    end
    return lanes;
  endfunction

  // phase in which each op issues, or in which its result is written back
  function automatic phase_list_t op_phases(logic write);
    phase_list_t masks;
    int slot;
    masks = '0;
    for (int index = 0; index < int'(OP_COUNT); index++) begin
      slot = int'(PLACES[index].slot);
      if (!write) begin
        masks[index][slot] = 1'b1;
      end else if (slot < int'(LAST_SLOT)) begin
        masks[index][slot+1] = 1'b1;
      end
    end
    return masks;
  endfunction

  function automatic logic [OP_DEPTH-1:0] op_final();
    logic [OP_DEPTH-1:0] flags;
    flags = '0;
    for (int index = 0; index < int'(OP_COUNT); index++) begin
      flags[index] = (int'(PLACES[index].slot) == int'(LAST_SLOT));
    end
    return flags;
  endfunction

  // flag 0 marks row values, 1 inverse values, 2 imaginary parts
  function automatic value_flags_t value_flags(logic [1:0] flag);
    value_flags_t flags;
    int value;
    flags = '0;
    for (int slot = 0; slot < int'(SCALE_SLOTS); slot++) begin
      for (int m = 0; m < int'(SCALE_MULTS); m++) begin
        value = slot * int'(SCALE_MULTS) + m;
        if (value < int'(SCALE_VALUES)) begin
          case (flag)
            2'd0: flags[slot][m] = (value / 2 < int'(TRAIL));
            2'd1: flags[slot][m] = (value / 2 >= int'(TRAIL));
            default: flags[slot][m] = (value % 2 == 1);
          endcase
        end
      end
    end
    return flags;
  endfunction

  function automatic value_index_t value_index();
    value_index_t indices;
    int entry;
    indices = '0;
    for (int slot = 0; slot < int'(SCALE_SLOTS); slot++) begin
      for (int m = 0; m < int'(SCALE_MULTS); m++) begin
        entry = (slot * int'(SCALE_MULTS) + m) / 2;
        if (entry < int'(TRAIL)) begin
          indices[slot][m] = LAYER_W'(PIVOT + 1 + entry);
        end else if (entry < int'(ENTRIES)) begin
          indices[slot][m] = LAYER_W'(entry - int'(TRAIL));
        end
      end
    end
    return indices;
  endfunction

  // Row values belong to their column and inverse values to the pivot's.
  function automatic logic value_present(int value, layer_count_t layers);
    if (value / 2 < int'(TRAIL)) begin
      return PIVOT + 1 + value / 2 < int'(layers);
    end
    return PIVOT < int'(layers);
  endfunction

  // carry only what later steps read
  function automatic logic keeps_s(int i, int j);
    return i > PIVOT && j >= i;
  endfunction

  function automatic logic keeps_n(int i, int j);
    return i < PIVOT && j > PIVOT;
  endfunction

  function automatic logic keeps_v(int i, int j);
    return j < PIVOT && i <= j;
  endfunction

  // a pivot row written before the last phase has no carried copy
  function automatic logic pivot_early(int col);
    logic early;
    early = 1'b0;
    for (int index = 0; index < int'(OP_COUNT); index++) begin
      if (OPS[index].kind == OP_PIVOT && int'(OPS[index].col) == col
          && int'(PLACES[index].slot) < int'(LAST_SLOT)) begin
        early = 1'b1;
      end
    end
    return early;
  endfunction

  // clamp the pivot to at least one
  always_comb begin
    if (state_in.s[STEP][STEP].re < gram_t'(GRAM_ONE)) begin
      diag_clamped = GRAM_ONE;
    end else begin
      diag_clamped = RSQRT_IN_W'(state_in.s[STEP][STEP].re);
    end
  end

  // A step whose pivot is beyond the group's layers only passes the group on.
  assign pivot_start = start && (PIVOT < int'(layers_in));

  aly_rsqrt u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pivot_start),
      .in_value (diag_clamped),
      .out_valid(rsqrt_valid),
      .out_mant (rsqrt_mant),
      .out_exp  (rsqrt_exp)
  );

  assign mant_signed = {1'b0, rsqrt_mant};
  assign exp_offset = OFFSET_W'(int'(rsqrt_exp) - EXP_MIN);
  assign diag_shift_right = SHIFT_W'(int'(rsqrt_exp) - DIAG_SHIFT_BASE);

  // Step tokens run beside the root, so the phases keep their timing when
  // the root is not started.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q  <= '0;
      phase_q <= '0;
      done_q  <= 1'b0;
    end else begin
      lead_q  <= {lead_q[LEAD_STAGES-2:0], start};
      phase_q <= {phase_q[LAST_PHASE-1:1], phase[0]};
      done_q  <= phase_q[LAST_PHASE];
    end
  end

  assign phase = {phase_q, lead_q[LEAD_STAGES-1]};
  assign scale_load = lead_q[LEAD_STAGES-2];
  assign done = done_q;

  // Keep the layer count of the group in the lead stages, of the group in
  // phases 1 to 6, and of the group at the output. The last phase of one
  // group meets phase 0 of the next.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layers_lead_q <= '0;
      layers_q      <= '0;
      layers_out_q  <= '0;
    end else begin
      if (start) begin
        layers_lead_q <= layers_in;
      end
      if (phase[0]) begin
        layers_q <= layers_lead_q;
      end
      if (phase[LAST_PHASE]) begin
        layers_out_q <= layers_q;
      end
    end
  end

  assign layers_out = layers_out_q;

  always_comb begin
    phase_layers[0] = layers_lead_q;
    for (int p = 1; p <= int'(LAST_PHASE); p++) begin
      phase_layers[p] = layers_q;
    end
  end

  // gather the pivot row and the inverse column, two values per entry
  always_comb begin
    for (int k = 0; k < int'(SOURCE_DEPTH); k++) begin
      source_in[k] = '0;
    end
    for (int e = 0; e < int'(ENTRIES); e++) begin
      if (e < int'(TRAIL)) begin
        source_in[2*e]   = source_t'(state_in.s[STEP][PIVOT+1+e].re);
        source_in[2*e+1] = source_t'(state_in.s[STEP][PIVOT+1+e].im);
      end else begin
        source_in[2*e]   = source_t'(state_in.n[e-int'(TRAIL)][STEP].re);
        source_in[2*e+1] = source_t'(state_in.n[e-int'(TRAIL)][STEP].im);
      end
    end
  end

  // Shift a position only while a later value remains for it. Values of
  // absent layers are neither loaded nor shifted.
  always_comb begin
    source_load  = '0;
    source_shift = '0;
    for (int k = 0; k < int'(SCALE_VALUES); k++) begin
      source_load[k] = scale_load && value_present(k, layers_lead_q);
      for (int slot = 0; slot + 1 < int'(SCALE_SLOTS); slot++) begin
        if (k + int'(SCALE_MULTS) * (slot + 1) < int'(SCALE_VALUES)) begin
          source_shift[k] |= phase[slot] &&
              value_present(k + int'(SCALE_MULTS) * (slot + 1), phase_layers[slot]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < int'(SCALE_VALUES); k++) begin
      if (source_load[k]) begin
        source_q[k] <= source_in[k];
      end else if (source_shift[k] && k + int'(SCALE_MULTS) < int'(SCALE_VALUES)) begin
        source_q[k] <= source_q[k+int'(SCALE_MULTS)];
      end
    end
  end

  // scale by the root
  always_comb begin
    product_load = '0;
    for (int slot = 0; slot < int'(SCALE_SLOTS); slot++) begin
      for (int m = 0; m < int'(SCALE_MULTS); m++) begin
        if (slot * int'(SCALE_MULTS) + m < int'(SCALE_VALUES)) begin
          product_load[m] |= phase[slot] &&
              value_present(slot * int'(SCALE_MULTS) + m, phase_layers[slot]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int m = 0; m < int'(SCALE_MULTS); m++) begin
      if (product_load[m]) begin
        scale_product_q[m] <= row_product_t'(source_q[m]) * row_product_t'(mant_signed);
      end
    end
  end

  // round each product as a row or an inverse value
  always_comb begin
    scale_inverse = '0;
    for (int slot = 0; slot < int'(SCALE_SLOTS); slot++) begin
      for (int m = 0; m < int'(SCALE_MULTS); m++) begin
        scale_inverse[m] |= phase[slot+1] & VALUE_INV[slot][m];
      end
    end
    for (int m = 0; m < int'(SCALE_MULTS); m++) begin
      if (scale_inverse[m]) begin
        scale_rounded[m] = round_inv(inv_product_t'(scale_product_q[m]), exp_offset);
      end else begin
        scale_rounded[m] = vinv_t'(round_row(scale_product_q[m], exp_offset));
      end
    end
  end

  // write each scaled value of a present layer into its entry
  always_comb begin
    value_write = '0;
    row_load = '0;
    for (int slot = 0; slot < int'(SCALE_SLOTS); slot++) begin
      for (int m = 0; m < int'(SCALE_MULTS); m++) begin
        if (slot * int'(SCALE_MULTS) + m < int'(SCALE_VALUES)) begin
          value_write[slot][m] = phase[slot+1] &&
              value_present(slot * int'(SCALE_MULTS) + m, phase_layers[slot+1]);
        end
        if (value_write[slot][m] && VALUE_ROW[slot][m]) begin
          row_load[VALUE_INDEX[slot][m]] = 1'b1;
        end
      end
    end
  end

  assign pivot_write  = phase[1] && (PIVOT < int'(phase_layers[1]));
  assign inverse_load = pivot_write || |(value_write & VALUE_INV);

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < int'(SCALE_SLOTS); slot++) begin
      for (int m = 0; m < int'(SCALE_MULTS); m++) begin
        if (value_write[slot][m] && VALUE_ROW[slot][m]) begin
          if (VALUE_IMAG[slot][m]) begin
            row_q[VALUE_INDEX[slot][m]].im <= chol_t'(scale_rounded[m]);
          end else begin
            row_q[VALUE_INDEX[slot][m]].re <= chol_t'(scale_rounded[m]);
          end
        end
        if (value_write[slot][m] && VALUE_INV[slot][m]) begin
          if (VALUE_IMAG[slot][m]) begin
            vinv_col_q[VALUE_INDEX[slot][m]].im <= scale_rounded[m];
          end else begin
            vinv_col_q[VALUE_INDEX[slot][m]].re <= scale_rounded[m];
          end
        end
      end
    end
    if (pivot_write) begin
      if (int'(rsqrt_exp) <= DIAG_SHIFT_BASE) begin
        vinv_col_q[STEP].re <= vinv_t'(rsqrt_mant) <<< (DIAG_SHIFT_BASE - int'(rsqrt_exp));
      end else begin
        vinv_col_q[STEP].re <= vinv_t'((VINV_W'(rsqrt_mant) + (VINV_W'(1) << (diag_shift_right - 1'b1))) >> diag_shift_right);
      end
      vinv_col_q[STEP].im <= '0;
    end
  end

  // Issue and write back only the ops whose column is present. An op of an
  // absent column leaves its lane and its entry unchanged.
  always_comb begin
    op_issue = '0;
    op_write = '0;
    for (int index = 0; index < int'(OP_COUNT); index++) begin
      for (int p = 0; p <= int'(LAST_PHASE); p++) begin
        op_issue[index] |= phase[p] && OP_ISSUE[index][p] && (int'(OPS[index].col) < int'(phase_layers[p]));
        op_write[index] |= phase[p] && OP_WRITE[index][p] && (int'(OPS[index].col) < int'(phase_layers[p]));
      end
    end
  end

  // select the operands of each lane for its slot
  always_comb begin
    op_t op;
    int lane;
    vinv_t a_mask;
    chol_t b_mask;
    lane_a = '0;
    lane_b = '0;
    lane_load = '0;
    for (int index = 0; index < int'(OP_COUNT); index++) begin
      op = OPS[index];
      lane = int'(PLACES[index].lane);
      a_mask = {VINV_W{op_issue[index]}};
      b_mask = {CHOL_W{op_issue[index]}};
      lane_load[lane] |= op_issue[index];
      case (op.kind)
        OP_DIAG: begin
          lane_a[lane][0] |= a_mask & vinv_t'(row_q[op.row].re);
          lane_b[lane][0] |= b_mask & row_q[op.row].re;
          lane_a[lane][1] |= a_mask & vinv_t'(row_q[op.row].im);
          lane_b[lane][1] |= b_mask & row_q[op.row].im;
        end
        OP_OFF_RE: begin
          lane_a[lane][0] |= a_mask & vinv_t'(row_q[op.row].re);
          lane_b[lane][0] |= b_mask & row_q[op.col].re;
          lane_a[lane][1] |= a_mask & vinv_t'(row_q[op.row].im);
          lane_b[lane][1] |= b_mask & row_q[op.col].im;
        end
        OP_OFF_IM: begin
          lane_a[lane][0] |= a_mask & vinv_t'(row_q[op.row].re);
          lane_b[lane][0] |= b_mask & row_q[op.col].im;
          lane_a[lane][1] |= a_mask & vinv_t'(row_q[op.row].im);
          lane_b[lane][1] |= b_mask & row_q[op.col].re;
        end
        OP_NACC_RE: begin
          lane_a[lane][0] |= a_mask & vinv_col_q[op.row].re;
          lane_b[lane][0] |= b_mask & row_q[op.col].re;
          lane_a[lane][1] |= a_mask & vinv_col_q[op.row].im;
          lane_b[lane][1] |= b_mask & row_q[op.col].im;
        end
        OP_NACC_IM: begin
          lane_a[lane][0] |= a_mask & vinv_col_q[op.row].re;
          lane_b[lane][0] |= b_mask & row_q[op.col].im;
          lane_a[lane][1] |= a_mask & vinv_col_q[op.row].im;
          lane_b[lane][1] |= b_mask & row_q[op.col].re;
        end
        default: begin
          lane_a[lane][0] |= a_mask & vinv_col_q[STEP].re;
          lane_b[lane][0] |= b_mask & row_q[op.col].re;
          lane_a[lane][1] |= a_mask & vinv_col_q[STEP].re;
          lane_b[lane][1] |= b_mask & row_q[op.col].im;
        end
      endcase
    end
  end

  // Schur and inverse products
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < int'(LANES); lane++) begin
      if (lane_load[lane]) begin
        for (int k = 0; k < 2; k++) begin
          lane_product_q[lane][k] <= nacc_product_t'(lane_a[lane][k]) * nacc_product_t'(lane_b[lane][k]);
        end
      end
    end
  end

  // update the trailing matrix and the inverse accumulators
  always_comb begin
    logic signed [SCHUR_PRODUCT_W:0] schur_sum;
    logic signed [NACC_PRODUCT_W:0] nacc_sum;
    nacc_product_t first;
    nacc_product_t second;
    op_t op;
    s_update = carry_q.s;
    n_update = carry_q.n;
    for (int index = 0; index < int'(OP_COUNT); index++) begin
      op = OPS[index];
      first = lane_product_q[PLACES[index].lane][0];
      second = lane_product_q[PLACES[index].lane][1];
      case (op.kind)
        OP_DIAG, OP_OFF_RE: begin
          schur_sum = (SCHUR_PRODUCT_W + 1)'(first) + (SCHUR_PRODUCT_W + 1)'(second)
              + (SCHUR_PRODUCT_W + 1)'(1 << (SCHUR_SHIFT - 1));
          s_update[op.row][op.col].re =
              carry_q.s[op.row][op.col].re - gram_t'(schur_sum >>> SCHUR_SHIFT);
        end
        OP_OFF_IM: begin
          schur_sum = (SCHUR_PRODUCT_W + 1)'(first) - (SCHUR_PRODUCT_W + 1)'(second)
              + (SCHUR_PRODUCT_W + 1)'(1 << (SCHUR_SHIFT - 1));
          s_update[op.row][op.col].im =
              carry_q.s[op.row][op.col].im - gram_t'(schur_sum >>> SCHUR_SHIFT);
        end
        OP_NACC_RE: begin
          nacc_sum = (NACC_PRODUCT_W + 1)'(first) - (NACC_PRODUCT_W + 1)'(second)
              + (NACC_PRODUCT_W + 1)'(1 << (NACC_SHIFT - 1));
          n_update[op.row][op.col].re = sat_nacc(
              nacc_wide_t'(carry_q.n[op.row][op.col].re) - nacc_wide_t'(nacc_sum >>> NACC_SHIFT));
        end
        OP_NACC_IM: begin
          nacc_sum = (NACC_PRODUCT_W + 1)'(first) + (NACC_PRODUCT_W + 1)'(second)
              + (NACC_PRODUCT_W + 1)'(1 << (NACC_SHIFT - 1));
          n_update[op.row][op.col].im = sat_nacc(
              nacc_wide_t'(carry_q.n[op.row][op.col].im) - nacc_wide_t'(nacc_sum >>> NACC_SHIFT));
        end
        default: begin
          // the imaginary part of the new diagonal entry of V is zero
          nacc_sum = (NACC_PRODUCT_W + 1)'(first) + (NACC_PRODUCT_W + 1)'(1 << (NACC_SHIFT - 1));
          n_update[STEP][op.col].re = sat_nacc(-nacc_wide_t'(nacc_sum >>> NACC_SHIFT));
          nacc_sum = (NACC_PRODUCT_W + 1)'(second) + (NACC_PRODUCT_W + 1)'(1 << (NACC_SHIFT - 1));
          n_update[STEP][op.col].im = sat_nacc(-nacc_wide_t'(nacc_sum >>> NACC_SHIFT));
        end
      endcase
    end
  end

  // Load the carried state in phase 0 and write each result in place in the
  // phase after its products. Results of the last slot go straight to the
  // output instead. Entries are held for columns the group lacks.
  always_comb begin
    carry_take = '0;
    carry_load = '0;
    for (int j = 0; j < NUM_LAYERS; j++) begin
      carry_take[j] = phase[0] && (j < int'(phase_layers[0]));
      for (int i = 0; i <= j; i++) begin
        if (keeps_s(i, j) || keeps_n(i, j) || keeps_v(i, j)) begin
          carry_load[j] |= carry_take[j];
        end
      end
    end
    for (int index = 0; index < int'(OP_COUNT); index++) begin
      carry_load[OPS[index].col] |= op_write[index];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_LAYERS; i++) begin
      for (int j = 0; j < NUM_LAYERS; j++) begin
        if (carry_take[j] && keeps_s(i, j)) begin
          carry_q.s[i][j] <= state_in.s[i][j];
        end
        if (carry_take[j] && keeps_n(i, j)) begin
          carry_q.n[i][j] <= state_in.n[i][j];
        end
        if (carry_take[j] && keeps_v(i, j)) begin
          carry_q.v[i][j] <= state_in.v[i][j];
        end
      end
    end
    for (int index = 0; index < int'(OP_COUNT); index++) begin
      if (op_write[index]) begin
        case (OPS[index].kind)
          OP_DIAG, OP_OFF_RE: begin
            carry_q.s[OPS[index].row][OPS[index].col].re <= s_update[OPS[index].row][OPS[index].col].re;
          end
          OP_OFF_IM: begin
            carry_q.s[OPS[index].row][OPS[index].col].im <= s_update[OPS[index].row][OPS[index].col].im;
          end
          OP_NACC_RE: begin
            carry_q.n[OPS[index].row][OPS[index].col].re <= n_update[OPS[index].row][OPS[index].col].re;
          end
          OP_NACC_IM: begin
            carry_q.n[OPS[index].row][OPS[index].col].im <= n_update[OPS[index].row][OPS[index].col].im;
          end
          default: begin
            carry_q.n[STEP][OPS[index].col] <= n_update[STEP][OPS[index].col];
          end
        endcase
      end
    end
  end

  // assemble the output state
  always_comb begin
    op_t op;
    state_next = '0;
    for (int i = 0; i < NUM_LAYERS; i++) begin
      for (int j = 0; j < NUM_LAYERS; j++) begin
        if (keeps_s(i, j)) begin
          state_next.s[i][j] = carry_q.s[i][j];
        end
        if (keeps_n(i, j) || (i == PIVOT && j > PIVOT && pivot_early(j))) begin
          state_next.n[i][j] = carry_q.n[i][j];
        end
        if (keeps_v(i, j)) begin
          state_next.v[i][j] = carry_q.v[i][j];
        end
      end
    end
    for (int index = 0; index < int'(OP_COUNT); index++) begin
      op = OPS[index];
      if (OP_FINAL[index]) begin
        case (op.kind)
          OP_DIAG, OP_OFF_RE: state_next.s[op.row][op.col].re = s_update[op.row][op.col].re;
          OP_OFF_IM: state_next.s[op.row][op.col].im = s_update[op.row][op.col].im;
          OP_NACC_RE: state_next.n[op.row][op.col].re = n_update[op.row][op.col].re;
          OP_NACC_IM: state_next.n[op.row][op.col].im = n_update[op.row][op.col].im;
          default: state_next.n[STEP][op.col] = n_update[STEP][op.col];
        endcase
      end
    end
    for (int i = 0; i <= PIVOT; i++) begin
      state_next.v[i][STEP] = vinv_col_q[i];
    end
  end

  // load the output columns of the group's layers
  always_comb begin
    for (int j = 0; j < LAYERS_MAX; j++) begin
      out_load[j] = phase[LAST_PHASE] && (j < int'(phase_layers[LAST_PHASE])) && (j < NUM_LAYERS);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_LAYERS; i++) begin
      for (int j = 0; j < NUM_LAYERS; j++) begin
        if (out_load[j]) begin
          state_out.s[i][j] <= state_next.s[i][j];
          state_out.n[i][j] <= state_next.n[i][j];
          state_out.v[i][j] <= state_next.v[i][j];
        end
      end
    end
  end

endmodule
