// Whitening solver registers

module aly_white_store
  import aly_pkg::*;
  import aly_white_pkg::*;
(
    input  logic                            clk,
    input  phase_e                          phase,
    input  cursor_t                         cursor,
    input  index_t                          step,
    input  index_t                          term_index,
    input  logic                            term_part,
    input  index_t                          last_layer,
    input  logic         [RECIP_MANT_W-1:0] count_mant,
    input  logic         [RSQRT_MANT_W-1:0] pivot_mant,
    input  logic         [ ARITH_EXP_W-1:0] pivot_exp,
    input  sum_diag_t    [  LAYERS_MAX-1:0] sum_diag,
    input  sum_cplx_t    [OFF_DIAG_MAX-1:0] sum_off,
    output term_t                           term,
    input  logic                            factor_clear,
    input  logic                            diag_write,
    input  logic                            write_valid,
    input  phase_e                          write_phase,
    input  index_t                          write_row,
    input  index_t                          write_column,
    input  logic                            write_comp,
    input  acc_t                            rounded,
    output logic         [  RSQRT_IN_W-1:0] pivot_value,
    input  index_t                          gain_issue,
    output ginv_diag_t                      gain_divisor,
    input  logic                            gain_valid,
    input  index_t                          gain_collect,
    input  logic         [RECIP_MANT_W-1:0] recip_out_mant,
    input  logic signed  [ ARITH_EXP_W-1:0] recip_out_exp,
    output sample_cplx_t [  LAYERS_MAX-1:0] column,
    output bias_t        [  LAYERS_MAX-1:0] bias,
    output gain_t        [  LAYERS_MAX-1:0] gain,
    output factor_t      [  LAYERS_MAX-1:0] v_diag,
    output factor_cplx_t [OFF_DIAG_MAX-1:0] v_off
);

  localparam int unsigned FACTOR_EXP = 12;
  localparam int unsigned GAIN_EXP = 15;
  localparam int unsigned BIAS_SHIFT = 7;
  localparam int unsigned OFF_W = $clog2(OFF_DIAG_MAX);
  localparam int unsigned LANE_W = $clog2(LAYERS_MAX);

  typedef struct packed {
    logic signed [OP_A_W-1:0] re;
    logic signed [OP_A_W-1:0] im;
  } wide_cplx_t;

  ginv_diag_t [LAYERS_MAX-1:0] d_diag_q;
  cov_cplx_t [OFF_DIAG_MAX-1:0] d_off_q;
  cov_t [LAYERS_MAX-1:0] s_diag_q;
  cov_cplx_t [OFF_DIAG_MAX-1:0] s_off_q;
  factor_t [LAYERS_MAX-1:0] v_diag_q;
  factor_cplx_t [OFF_DIAG_MAX-1:0] v_off_q;
  sample_cplx_t [LAYERS_MAX-1:0] column_q;
  bias_t [LAYERS_MAX-1:0] bias_q;
  gain_t [LAYERS_MAX-1:0] gain_q;

  // write-back targets and values
  logic [OFF_W-1:0] write_index;
  logic [LAYERS_MAX-1:0] d_diag_load;
  logic [LAYERS_MAX-1:0] s_diag_load;
  logic [LAYERS_MAX-1:0] v_diag_load;
  logic [1:0][OFF_DIAG_MAX-1:0] d_off_load;
  logic [1:0][OFF_DIAG_MAX-1:0] s_off_load;
  logic [1:0][OFF_DIAG_MAX-1:0] v_off_load;
  logic [1:0][LAYERS_MAX-1:0] column_load;
  logic [LAYERS_MAX-1:0] gain_load;
  ginv_diag_t d_diag_value;
  cov_t d_off_value;
  cov_t s_diag_value;
  cov_t s_off_value;
  factor_t v_diag_value;
  factor_t v_off_value;
  sample_t column_value;
  gain_t gain_value;
  bias_t bias_value;

  // small helpers
  function automatic int unsigned off(index_t row, index_t col);
    return off_index(int'(row), int'(col));
  endfunction

  function automatic op_a_t sat_signed(acc_t value, int unsigned width);
    acc_t limit;
    limit = (acc_t'(1) <<< (width - 1)) - 1;
    if (value > limit) begin
      return op_a_t'(limit);
    end
    if (value < -limit) begin
      return op_a_t'(-limit);
    end
    return op_a_t'(value);
  endfunction

  // entries of D, S, V and Phi as wide complex values
  function automatic wide_cplx_t d_entry(index_t row, index_t col);
    wide_cplx_t entry;
    entry = '0;
    if (row == col) begin
      entry.re = op_a_t'({1'b0, d_diag_q[row]});
    end else if (row < col) begin
      entry.re = op_a_t'(d_off_q[off(row, col)].re);
      entry.im = op_a_t'(d_off_q[off(row, col)].im);
    end else begin
      entry.re = op_a_t'(d_off_q[off(col, row)].re);
      entry.im = -op_a_t'(d_off_q[off(col, row)].im);
    end
    return entry;
  endfunction

  function automatic wide_cplx_t phi_entry(index_t row, index_t col);
    wide_cplx_t entry;
    entry = d_entry(row, col);
    if (row == col) begin
      entry.re = op_a_t'(UNIT_DIAG) - entry.re;
    end else begin
      entry.re = -entry.re;
      entry.im = -entry.im;
    end
    return entry;
  endfunction

  function automatic wide_cplx_t r_entry(index_t row, index_t col);
    wide_cplx_t entry;
    entry.re = op_a_t'(s_off_q[off(row, col)].re);
    entry.im = op_a_t'(s_off_q[off(row, col)].im);
    return entry;
  endfunction

  function automatic wide_cplx_t v_entry(index_t row, index_t col);
    wide_cplx_t entry;
    entry = '0;
    if (row == col) begin
      entry.re = op_a_t'(v_diag_q[row]);
    end else begin
      entry.re = op_a_t'(v_off_q[off(row, col)].re);
      entry.im = op_a_t'(v_off_q[off(row, col)].im);
    end
    return entry;
  endfunction

  // one real product of x y or conj(x) y
  function automatic term_t complex_term(wide_cplx_t x, wide_cplx_t y, logic conjugate, logic comp,
                                         logic part);
    term_t result;
    if (!comp) begin
      result.a = part ? x.im : x.re;
      result.b = op_b_t'(part ? y.im : y.re);
      result.negate = part && !conjugate;
    end else begin
      result.a = part ? x.im : x.re;
      result.b = op_b_t'(part ? y.re : y.im);
      result.negate = part && conjugate;
    end
    return result;
  endfunction

  // operands of the current product
  always_comb begin
    logic signed [OP_B_W-1:0] count_scale;
    logic signed [OP_B_W-1:0] pivot_scale;
    count_scale = op_b_t'({1'b0, count_mant});
    pivot_scale = op_b_t'({1'b0, pivot_mant});
    term = '0;
    case (phase)
      PH_MEAN: begin
        term.b = count_scale;
        if (cursor.i == cursor.j) begin
          term.a = op_a_t'({1'b0, sum_diag[cursor.i]});
        end else begin
          term.a = cursor.comp ? op_a_t'(sum_off[off(cursor.i, cursor.j)].im) :
              op_a_t'(sum_off[off(cursor.i, cursor.j)].re);
        end
      end
      PH_COV: begin
        if (cursor.i == cursor.j) begin
          term = complex_term(
            d_entry(
              cursor.i, term_index
            ),
            d_entry(
              cursor.i, term_index
            ),
            1'b1,
            cursor.comp,
            term_part
          );
        end else begin
          term = complex_term(
            d_entry(
              cursor.i, term_index
            ),
            d_entry(
              term_index, cursor.j
            ),
            1'b0,
            cursor.comp,
            term_part
          );
        end
      end
      PH_VOFF: begin
        term.b = pivot_scale;
        term.a = cursor.comp ? v_entry(cursor.i, step).im : v_entry(cursor.i, step).re;
      end
      PH_ROW: begin
        term.b = pivot_scale;
        term.a = cursor.comp ? op_a_t'(s_off_q[off(step, cursor.j)].im) :
            op_a_t'(s_off_q[off(step, cursor.j)].re);
      end
      PH_SCHUR: begin
        term = complex_term(r_entry(step, cursor.i), r_entry(step, cursor.j), 1'b1, cursor.comp,
                            term_part);
      end
      PH_NUPD: begin
        term = complex_term(v_entry(cursor.i, step), r_entry(step, cursor.j), 1'b0, cursor.comp,
                            term_part);
      end
      default: begin
        term = complex_term(
          v_entry(
            term_index, cursor.j
          ),
          phi_entry(
            term_index, cursor.i
          ),
          1'b1,
          cursor.comp,
          term_part
        );
      end
    endcase
  end

  // bias and gain of every layer
  always_comb begin
    logic [RECIP_MANT_W+GAIN_EXP-1:0] gain_wide;
    ginv_diag_t diag;
    diag = d_diag_q[gain_collect];
    if (recip_out_exp <= ARITH_EXP_W'(GAIN_EXP)) begin
      gain_wide = (RECIP_MANT_W + GAIN_EXP)'(recip_out_mant)
          << (ARITH_EXP_W'(GAIN_EXP) - recip_out_exp);
    end else begin
      gain_wide = ((RECIP_MANT_W + GAIN_EXP)'(recip_out_mant)
          + ((RECIP_MANT_W + GAIN_EXP)'(1) << (recip_out_exp - ARITH_EXP_W'(GAIN_EXP + 1))))
          >> (recip_out_exp - ARITH_EXP_W'(GAIN_EXP));
    end
    gain_value = (gain_wide > (RECIP_MANT_W + GAIN_EXP)'({GAIN_W{1'b1}}))
        ? {GAIN_W{1'b1}} : GAIN_W'(gain_wide);
    if (diag >= UNIT_DIAG) begin
      bias_value = '0;
    end else begin
      bias_value = BIAS_W'((32'(UNIT_DIAG) - 32'(diag) + 32'(1 << (BIAS_SHIFT - 1))) >> BIAS_SHIFT);
    end
    for (int l = 0; l < LAYERS_MAX; l++) begin
      gain_load[l] = gain_valid && gain_collect == index_t'(l);
    end
  end

  always_ff @(posedge clk) begin
    for (int l = 0; l < LAYERS_MAX; l++) begin
      if (gain_load[l]) begin
        gain_q[l] <= gain_value;
        bias_q[l] <= bias_value;
      end
    end
  end

  // The clear of V covers only the lanes below the layer count, because the
  // lanes of absent layers never load.
  always_comb begin
    if (write_phase == PH_VOFF) begin
      write_index = OFF_W'(off(write_row, step));
    end else if (write_phase == PH_ROW) begin
      write_index = OFF_W'(off(step, write_column));
    end else begin
      write_index = OFF_W'(off(write_row, write_column));
    end

    d_diag_load = '0;
    s_diag_load = '0;
    v_diag_load = '0;
    d_off_load  = '0;
    s_off_load  = '0;
    v_off_load  = '0;
    column_load = '0;
    for (int l = 0; l < LAYERS_MAX; l++) begin
      v_diag_load[l] = factor_clear && index_t'(l) <= last_layer;
    end
    for (int row = 0; row < LAYERS_MAX; row++) begin
      for (int col = row + 1; col < LAYERS_MAX; col++) begin
        v_off_load[0][off_index(row, col)] = factor_clear && index_t'(col) <= last_layer;
        v_off_load[1][off_index(row, col)] = factor_clear && index_t'(col) <= last_layer;
      end
    end
    if (diag_write) begin
      v_diag_load[LANE_W'(step)] = 1'b1;
    end
    if (write_valid) begin
      case (write_phase)
        PH_MEAN: begin
          if (write_row == write_column) begin
            d_diag_load[LANE_W'(write_row)] = 1'b1;
          end else begin
            d_off_load[write_comp][write_index] = 1'b1;
          end
        end
        PH_COV, PH_SCHUR: begin
          if (write_row == write_column) begin
            s_diag_load[LANE_W'(write_row)] = 1'b1;
          end else begin
            s_off_load[write_comp][write_index] = 1'b1;
          end
        end
        PH_ROW: begin
          s_off_load[write_comp][write_index] = 1'b1;
        end
        PH_VOFF, PH_NUPD: begin
          v_off_load[write_comp][write_index] = 1'b1;
        end
        PH_CHAN: begin
          column_load[write_comp][LANE_W'(write_column)] = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // values of the write-back
  always_comb begin
    acc_t diag_left;
    cov_t d_off_old;
    cov_t s_off_old;
    factor_t v_off_old;
    d_off_old = write_comp ? d_off_q[write_index].im : d_off_q[write_index].re;
    s_off_old = write_comp ? s_off_q[write_index].im : s_off_q[write_index].re;
    v_off_old = write_comp ? v_off_q[write_index].im : v_off_q[write_index].re;

    d_diag_value = (rounded > acc_t'(UNIT_DIAG)) ? UNIT_DIAG : GINV_DIAG_W'(rounded);
    d_off_value = cov_t'(sat_signed(rounded, COV_W));

    diag_left = acc_t'({1'b0, d_diag_q[write_row]}) - rounded;
    diag_left = ((diag_left > 0) ? diag_left : acc_t'(0)) + acc_t'(1);
    if (write_phase == PH_COV) begin
      s_diag_value = cov_t'(sat_signed(diag_left, COV_W));
    end else begin
      s_diag_value = cov_t'(sat_signed(acc_t'(s_diag_q[write_row]) - rounded, COV_W));
    end

    case (write_phase)
      PH_COV:  s_off_value = cov_t'(sat_signed(acc_t'(d_off_old) - rounded, COV_W));
      PH_ROW:  s_off_value = cov_t'(sat_signed(rounded, COV_W));
      default: s_off_value = cov_t'(sat_signed(acc_t'(s_off_old) - rounded, COV_W));
    endcase

    if (diag_write) begin
      v_diag_value = factor_t'(FACTOR_W'(pivot_mant) << (ARITH_EXP_W'(FACTOR_EXP) - pivot_exp));
    end else begin
      v_diag_value = '0;
    end

    if (write_valid && write_phase == PH_VOFF) begin
      v_off_value = factor_t'(sat_signed(rounded, FACTOR_W));
    end else if (write_valid && write_phase == PH_NUPD) begin
      v_off_value = factor_t'(sat_signed(acc_t'(v_off_old) - rounded, FACTOR_W));
    end else begin
      v_off_value = '0;
    end

    column_value = sample_t'(sat_signed(rounded, SAMPLE_W));
  end

  // write the component back
  always_ff @(posedge clk) begin
    for (int l = 0; l < LAYERS_MAX; l++) begin
      if (d_diag_load[l]) begin
        d_diag_q[l] <= d_diag_value;
      end
      if (s_diag_load[l]) begin
        s_diag_q[l] <= s_diag_value;
      end
      if (v_diag_load[l]) begin
        v_diag_q[l] <= v_diag_value;
      end
      if (column_load[0][l]) begin
        column_q[l].re <= column_value;
      end
      if (column_load[1][l]) begin
        column_q[l].im <= column_value;
      end
    end
    for (int e = 0; e < OFF_DIAG_MAX; e++) begin
      if (d_off_load[0][e]) begin
        d_off_q[e].re <= d_off_value;
      end
      if (d_off_load[1][e]) begin
        d_off_q[e].im <= d_off_value;
      end
      if (s_off_load[0][e]) begin
        s_off_q[e].re <= s_off_value;
      end
      if (s_off_load[1][e]) begin
        s_off_q[e].im <= s_off_value;
      end
      if (v_off_load[0][e]) begin
        v_off_q[e].re <= v_off_value;
      end
      if (v_off_load[1][e]) begin
        v_off_q[e].im <= v_off_value;
      end
    end
  end

  // operands of the shared arithmetic
  assign pivot_value = RSQRT_IN_W'((s_diag_q[step] > cov_t'(1)) ? s_diag_q[step] : cov_t'(1));
  assign gain_divisor = d_diag_q[gain_issue];

  // results of the symbol
  assign column = column_q;
  assign bias = bias_q;
  assign gain = gain_q;
  assign v_diag = v_diag_q;
  assign v_off = v_off_q;

endmodule
