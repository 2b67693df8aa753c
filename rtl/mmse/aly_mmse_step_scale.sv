// Cholesky step root scaling

module aly_mmse_step_scale
  import aly_pkg::*;
  import aly_mmse_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned STEP = 0,
    parameter int unsigned LAST_PHASE = GROUP_INTERVAL,
    parameter int unsigned SCALE_MULTS = 2,
    parameter int unsigned SCALE_SLOTS = 3,
    parameter int unsigned SOURCE_DEPTH = 6
) (
    input  logic                            clk,
    input  logic                            scale_load,
    input  logic         [    LAST_PHASE:0] phase,
    input  layer_count_t                    layers_lead,
    input  layer_count_t                    layers_phase,
    input  chol_state_t                     state_in,
    input  logic         [RSQRT_MANT_W-1:0] rsqrt_mant,
    input  logic signed  [ ARITH_EXP_W-1:0] rsqrt_exp,
    output logic         [SOURCE_DEPTH-1:0] source_load,
    output logic         [SOURCE_DEPTH-1:0] source_shift,
    output logic         [ SCALE_MULTS-1:0] product_load,
    output logic         [  LAYERS_MAX-1:0] row_load,
    output logic                            inverse_load,
    output chol_cplx_t   [  LAYERS_MAX-1:0] row_q,
    output vinv_cplx_t   [  LAYERS_MAX-1:0] vinv_col_q
);

  localparam int unsigned ROW_PRODUCT_W = GRAM_W + RSQRT_MANT_W + 1;
  localparam int unsigned INV_PRODUCT_W = NACC_W + RSQRT_MANT_W + 1;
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

  // scaling schedule, one entry (or one half of it) per cycle
  localparam int unsigned TRAIL = NUM_LAYERS - 1 - STEP;
  localparam int unsigned ENTRIES = NUM_LAYERS - 1;
  localparam int unsigned SCALE_VALUES = 2 * ENTRIES;
  localparam int unsigned SOURCE_W = (TRAIL > 0) ? GRAM_W : NACC_W;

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
  typedef logic signed [ROW_PRODUCT_W-ROW_ALIGN-1:0] row_aligned_t;
  typedef logic signed [INV_PRODUCT_W-INV_ALIGN-1:0] inv_aligned_t;
  typedef logic signed [SOURCE_W-1:0] source_t;

  logic signed [RSQRT_MANT_W:0] mant_signed;
  logic [OFFSET_W-1:0] exp_offset;
  logic [SHIFT_W-1:0] diag_shift_right;
  layer_count_t phase_layers[LAST_PHASE+1];

  source_t source_q[SOURCE_DEPTH];
  source_t source_in[SOURCE_DEPTH];
  logic [SLOT_DEPTH-1:0][SCALE_MULTS-1:0] value_write;
  row_product_t [SCALE_MULTS-1:0] scale_product_q;
  vinv_t [SCALE_MULTS-1:0] scale_rounded;
  logic [SCALE_MULTS-1:0] scale_inverse;
  logic pivot_write;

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

  assign mant_signed = {1'b0, rsqrt_mant};
  assign exp_offset = OFFSET_W'(int'(rsqrt_exp) - EXP_MIN);
  assign diag_shift_right = SHIFT_W'(int'(rsqrt_exp) - DIAG_SHIFT_BASE);

  // rebuild the layer count of each phase
  always_comb begin
    phase_layers[0] = layers_lead;
    for (int p = 1; p <= int'(LAST_PHASE); p++) begin
      phase_layers[p] = layers_phase;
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
      source_load[k] = scale_load && value_present(k, layers_lead);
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

endmodule
