// Whitening solver

module aly_white_solve
  import aly_pkg::*;
  import aly_white_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            start,
    input  ctx_t                            start_ctx,
    input  symbol_t                         start_symbol,
    input  layer_count_t                    start_layers,
    input  logic                            start_whiten,
    input  logic                            start_lin_payload,
    input  logic         [SUBCARRIER_W-1:0] start_size,
    input  logic         [     COUNT_W-1:0] start_groups,
    input  sum_diag_t    [  LAYERS_MAX-1:0] sum_diag,
    input  sum_cplx_t    [OFF_DIAG_MAX-1:0] sum_off,
    output logic                            sums_release,
    output logic                            busy,
    output ctx_t                            busy_ctx,
    output logic                            pivot_valid,
    output logic         [  RSQRT_IN_W-1:0] pivot_value,
    output logic                            chan_valid,
    input  logic                            chan_ready,
    output chan_item_t                      chan_item,
    output logic                            done,
    output slot_t                           done_slot
);

  localparam int unsigned DRAIN = 2;
  localparam int unsigned WRITE_DELAY = 4;
  localparam int unsigned ROUND_STAGE = WRITE_DELAY - 2;
  localparam int unsigned COV_SHIFT = 24;
  localparam int unsigned MEAN_SHIFT = 17;
  localparam int unsigned PIVOT_SHIFT = 4;
  localparam int unsigned CHAN_SHIFT = 31;
  localparam int unsigned FACTOR_EXP = 12;
  localparam int unsigned GAIN_EXP = 15;
  localparam int unsigned BIAS_SHIFT = 7;
  localparam int unsigned OFF_W = $clog2(OFF_DIAG_MAX);
  localparam int unsigned LANE_W = $clog2(LAYERS_MAX);

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_ARITH,
    ST_ISSUE,
    ST_DRAIN,
    ST_ROUND,
    ST_WRITE,
    ST_GAIN,
    ST_PIVOT,
    ST_PIVOT_WAIT,
    ST_DIAG,
    ST_PUSH,
    ST_DONE
  } state_e;

  typedef struct packed {
    logic signed [OP_A_W-1:0] re;
    logic signed [OP_A_W-1:0] im;
  } wide_cplx_t;

  // component on its way from the last product to its write-back
  typedef struct packed {
    phase_e  phase;
    cursor_t cursor;
  } pending_t;

  state_e state_q;
  phase_e phase_q;
  cursor_t cursor_q;
  cursor_t cursor_next;
  cursor_t cursor_first;
  phase_e phase_after;
  logic phase_after_valid;
  index_t step_q;
  index_t term_q;
  logic part_q;
  index_t term_last;
  logic term_parts;
  logic term_done;
  logic phase_chain;
  index_t term_first;
  index_t chain_term_first;
  logic [WRITE_DELAY-1:0] pending_valid_q;
  pending_t [WRITE_DELAY-1:0] pending_q;
  logic write_valid;
  pending_t write;
  logic [1:0] drain_q;
  index_t gain_issue_q;
  index_t gain_collect_q;

  ctx_t ctx_q;
  symbol_t symbol_q;
  layer_count_t layers_q;
  index_t last_layer;
  logic whiten_q;
  logic lin_payload_q;

  logic [RECIP_MANT_W-1:0] count_mant_q;
  logic [SHIFT_W-1:0] count_exp_q;
  logic count_ready_q;
  logic [RSQRT_MANT_W-1:0] root_mant_q;
  logic [ARITH_EXP_W-1:0] root_exp_q;
  logic root_ready_q;
  logic [RSQRT_MANT_W-1:0] pivot_mant_q;
  logic [ARITH_EXP_W-1:0] pivot_exp_q;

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
  logic factor_clear;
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

  term_t term;
  acc_t rounded_q;
  logic mac_issue;
  logic mac_first;
  logic [SHIFT_W-1:0] round_shift;

  logic root_in_valid;
  logic [RSQRT_IN_W-1:0] root_in_value;
  logic root_out_valid;
  logic [RSQRT_MANT_W-1:0] root_out_mant;
  logic signed [ARITH_EXP_W-1:0] root_out_exp;
  logic recip_in_valid;
  logic [RECIP_IN_W-1:0] recip_in_value;
  logic recip_out_valid;
  logic [RECIP_MANT_W-1:0] recip_out_mant;
  logic signed [ARITH_EXP_W-1:0] recip_out_exp;
  logic pivot_issue;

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

  assign last_layer = index_t'(layers_q) - 1'b1;

  aly_white_cursor u_cursor (
      .phase            (phase_q),
      .step             (step_q),
      .last_layer       (last_layer),
      .whiten           (whiten_q),
      .cursor           (cursor_q),
      .cursor_next      (cursor_next),
      .phase_after      (phase_after),
      .phase_after_valid(phase_after_valid),
      .cursor_first     (cursor_first),
      .term_last        (term_last),
      .term_parts       (term_parts)
  );

  // operands of the current product
  always_comb begin
    logic signed [OP_B_W-1:0] count_scale;
    logic signed [OP_B_W-1:0] pivot_scale;
    count_scale = op_b_t'({1'b0, count_mant_q});
    pivot_scale = op_b_t'({1'b0, pivot_mant_q});
    term = '0;
    case (phase_q)
      PH_MEAN: begin
        term.b = count_scale;
        if (cursor_q.i == cursor_q.j) begin
          term.a = op_a_t'({1'b0, sum_diag[cursor_q.i]});
        end else begin
          term.a = cursor_q.comp ? op_a_t'(sum_off[off(cursor_q.i, cursor_q.j)].im) :
              op_a_t'(sum_off[off(cursor_q.i, cursor_q.j)].re);
        end
      end
      PH_COV: begin
        if (cursor_q.i == cursor_q.j) begin
          term = complex_term(d_entry(cursor_q.i, term_q), d_entry(cursor_q.i, term_q), 1'b1,
                              cursor_q.comp, part_q);
        end else begin
          term = complex_term(d_entry(cursor_q.i, term_q), d_entry(term_q, cursor_q.j), 1'b0,
                              cursor_q.comp, part_q);
        end
      end
      PH_VOFF: begin
        term.b = pivot_scale;
        term.a = cursor_q.comp ? v_entry(cursor_q.i, step_q).im : v_entry(cursor_q.i, step_q).re;
      end
      PH_ROW: begin
        term.b = pivot_scale;
        term.a = cursor_q.comp ? op_a_t'(s_off_q[off(step_q, cursor_q.j)].im) :
            op_a_t'(s_off_q[off(step_q, cursor_q.j)].re);
      end
      PH_SCHUR: begin
        term = complex_term(r_entry(step_q, cursor_q.i), r_entry(step_q, cursor_q.j), 1'b1,
                            cursor_q.comp, part_q);
      end
      PH_NUPD: begin
        term = complex_term(v_entry(cursor_q.i, step_q), r_entry(step_q, cursor_q.j), 1'b0,
                            cursor_q.comp, part_q);
      end
      default: begin
        term = complex_term(v_entry(term_q, cursor_q.j), phi_entry(term_q, cursor_q.i), 1'b1,
                            cursor_q.comp, part_q);
      end
    endcase
  end

  // issue order within and between phases
  assign term_done = part_q == term_parts && term_q == term_last;
  assign term_first = (phase_q == PH_SCHUR || phase_q == PH_NUPD) ? step_q : '0;
  assign chain_term_first = (phase_after == PH_SCHUR || phase_after == PH_NUPD) ? step_q : '0;

  // A row of R follows the V column of its step, and the N update follows
  // the trailing update, without a drain, because neither reads what the
  // other writes.
  assign phase_chain = (phase_q == PH_VOFF || phase_q == PH_SCHUR) && phase_after_valid;

  // control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      phase_q <= PH_MEAN;
      cursor_q <= '0;
      step_q <= '0;
      term_q <= '0;
      part_q <= 1'b0;
      drain_q <= '0;
      gain_issue_q <= '0;
      gain_collect_q <= '0;
      count_ready_q <= 1'b0;
      root_ready_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q <= ST_ARITH;
            count_ready_q <= 1'b0;
            root_ready_q <= 1'b0;
          end
        end
        ST_ARITH: begin
          if (recip_out_valid) begin
            count_ready_q <= 1'b1;
          end
          if (root_out_valid) begin
            root_ready_q <= 1'b1;
          end
          if (count_ready_q && root_ready_q) begin
            state_q  <= ST_ISSUE;
            phase_q  <= PH_MEAN;
            cursor_q <= '{valid: 1'b1, i: '0, j: '0, comp: 1'b0};
            term_q   <= '0;
            part_q   <= 1'b0;
          end
        end
        ST_ISSUE: begin
          if (part_q != term_parts) begin
            part_q <= 1'b1;
          end else if (!term_done) begin
            part_q <= 1'b0;
            term_q <= term_q + 1'b1;
          end else if (cursor_next.valid && !(phase_q == PH_CHAN && cursor_next.i != cursor_q.i))
              begin
            cursor_q <= cursor_next;
            term_q   <= term_first;
            part_q   <= 1'b0;
          end else if (phase_chain) begin
            phase_q  <= phase_after;
            cursor_q <= cursor_first;
            term_q   <= chain_term_first;
            part_q   <= 1'b0;
          end else begin
            state_q <= ST_DRAIN;
            drain_q <= 2'(DRAIN - 1);
          end
        end
        ST_DRAIN: begin
          if (drain_q == '0) begin
            state_q <= ST_ROUND;
          end else begin
            drain_q <= drain_q - 1'b1;
          end
        end
        ST_ROUND: begin
          state_q <= ST_WRITE;
        end
        ST_WRITE: begin
          term_q <= (phase_q == PH_SCHUR || phase_q == PH_NUPD) ? step_q : '0;
          part_q <= 1'b0;
          if (phase_q == PH_CHAN) begin
            state_q <= ST_PUSH;
          end else begin
            case (phase_q)
              PH_MEAN: begin
                state_q <= ST_GAIN;
                gain_issue_q <= '0;
                gain_collect_q <= '0;
              end
              PH_COV: begin
                step_q  <= '0;
                state_q <= ST_PIVOT;
              end
              PH_NUPD: begin
                step_q  <= step_q + 1'b1;
                state_q <= ST_PIVOT;
              end
              default: begin
                if (phase_after_valid) begin
                  phase_q  <= phase_after;
                  cursor_q <= cursor_first;
                  term_q   <= (phase_after == PH_SCHUR || phase_after == PH_NUPD) ? step_q : '0;
                  state_q  <= ST_ISSUE;
                end else begin
                  phase_q  <= PH_CHAN;
                  cursor_q <= '{valid: 1'b1, i: '0, j: '0, comp: 1'b0};
                  term_q   <= '0;
                  state_q  <= ST_ISSUE;
                end
              end
            endcase
          end
        end
        ST_GAIN: begin
          if (gain_issue_q <= last_layer) begin
            gain_issue_q <= gain_issue_q + 1'b1;
          end
          if (recip_out_valid) begin
            gain_collect_q <= gain_collect_q + 1'b1;
            if (gain_collect_q == last_layer) begin
              if (whiten_q) begin
                phase_q  <= PH_COV;
                cursor_q <= '{valid: 1'b1, i: '0, j: '0, comp: 1'b0};
                term_q   <= '0;
                part_q   <= 1'b0;
                state_q  <= ST_ISSUE;
              end else begin
                state_q <= ST_DONE;
              end
            end
          end
        end
        ST_PIVOT: begin
          state_q <= ST_PIVOT_WAIT;
        end
        ST_PIVOT_WAIT: begin
          if (root_out_valid) begin
            state_q <= ST_DIAG;
          end
        end
        ST_DIAG: begin
          if (!phase_empty(PH_VOFF, step_q, last_layer)) begin
            phase_q  <= PH_VOFF;
            cursor_q <= '{valid: 1'b1, i: '0, j: step_q, comp: 1'b0};
            term_q   <= '0;
            part_q   <= 1'b0;
            state_q  <= ST_ISSUE;
          end else if (!phase_empty(PH_ROW, step_q, last_layer)) begin
            phase_q  <= PH_ROW;
            cursor_q <= '{valid: 1'b1, i: step_q, j: step_q + 1'b1, comp: 1'b0};
            term_q   <= '0;
            part_q   <= 1'b0;
            state_q  <= ST_ISSUE;
          end else begin
            phase_q  <= PH_CHAN;
            cursor_q <= '{valid: 1'b1, i: '0, j: '0, comp: 1'b0};
            term_q   <= '0;
            part_q   <= 1'b0;
            state_q  <= ST_ISSUE;
          end
        end
        ST_PUSH: begin
          if (chan_ready) begin
            if (cursor_next.valid) begin
              cursor_q <= cursor_next;
              state_q  <= ST_ISSUE;
            end else begin
              state_q <= ST_DONE;
            end
          end
        end
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // Components of one phase issue back to back, and each is written back
  // WRITE_DELAY cycles after its last product. A phase that reads an earlier
  // result starts only after the drain, so no hazard check is needed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < int'(WRITE_DELAY); stage++) begin
        pending_valid_q[stage] <= 1'b0;
      end
    end else begin
      pending_valid_q[0] <= state_q == ST_ISSUE && term_done;
      for (int stage = 1; stage < int'(WRITE_DELAY); stage++) begin
        pending_valid_q[stage] <= pending_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == ST_ISSUE && term_done) begin
      pending_q[0].phase  <= phase_q;
      pending_q[0].cursor <= cursor_q;
    end
    for (int stage = 1; stage < int'(WRITE_DELAY); stage++) begin
      if (pending_valid_q[stage-1]) begin
        pending_q[stage].phase  <= pending_q[stage-1].phase;
        pending_q[stage].cursor <= pending_q[stage-1].cursor;
      end
    end
  end

  assign write_valid = pending_valid_q[WRITE_DELAY-1];
  assign write = pending_q[WRITE_DELAY-1];

  // job of the symbol
  always_ff @(posedge clk) begin
    if (state_q == ST_IDLE && start) begin
      ctx_q <= start_ctx;
      symbol_q <= start_symbol;
      layers_q <= start_layers;
      whiten_q <= start_whiten;
      lin_payload_q <= start_lin_payload;
    end
  end

  // shared reciprocal square root, 1/sqrt(M) first and then the pivots
  assign pivot_issue   = state_q == ST_PIVOT;
  assign pivot_value   = RSQRT_IN_W'((s_diag_q[step_q] > cov_t'(1)) ? s_diag_q[step_q] : cov_t'(1));
  assign pivot_valid   = pivot_issue;
  assign root_in_valid = (state_q == ST_IDLE && start) || pivot_issue;
  assign root_in_value = pivot_issue ? pivot_value : RSQRT_IN_W'(start_size);

  aly_rsqrt u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (root_in_valid),
      .in_value (root_in_value),
      .out_valid(root_out_valid),
      .out_mant (root_out_mant),
      .out_exp  (root_out_exp)
  );

  // shared reciprocal, 1/N first and then 1/D_ll for the gains
  assign recip_in_valid = (state_q == ST_IDLE && start)
      || (state_q == ST_GAIN && gain_issue_q <= last_layer);
  assign recip_in_value = (state_q == ST_GAIN) ? RECIP_IN_W'(d_diag_q[gain_issue_q])
      : RECIP_IN_W'(start_groups);

  aly_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (recip_in_valid),
      .in_value (recip_in_value),
      .out_valid(recip_out_valid),
      .out_mant (recip_out_mant),
      .out_exp  (recip_out_exp)
  );

  always_ff @(posedge clk) begin
    if (state_q == ST_ARITH && recip_out_valid) begin
      count_mant_q <= recip_out_mant;
      count_exp_q  <= SHIFT_W'(recip_out_exp);
    end
    if (state_q == ST_ARITH && root_out_valid) begin
      root_mant_q <= root_out_mant;
      root_exp_q  <= root_out_exp;
    end
    if (state_q == ST_PIVOT_WAIT && root_out_valid) begin
      pivot_mant_q <= root_out_mant;
      pivot_exp_q  <= root_out_exp;
    end
  end

  // bias and gain of every layer
  always_comb begin
    logic [RECIP_MANT_W+GAIN_EXP-1:0] gain_wide;
    ginv_diag_t diag;
    diag = d_diag_q[gain_collect_q];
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
      gain_load[l] = state_q == ST_GAIN && recip_out_valid && gain_collect_q == index_t'(l);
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

  // multiply-accumulate of the component's products
  assign mac_issue = state_q == ST_ISSUE;
  assign mac_first = (term_q == ((phase_q == PH_SCHUR || phase_q == PH_NUPD) ? step_q : '0))
      && !part_q;

  aly_white_mac u_mac (
      .clk        (clk),
      .rst_n      (rst_n),
      .issue      (mac_issue),
      .issue_term (term),
      .issue_first(mac_first),
      .round      (pending_valid_q[ROUND_STAGE]),
      .round_shift(round_shift),
      .rounded    (rounded_q)
  );

  // rounding shift of the phase
  always_comb begin
    case (pending_q[ROUND_STAGE].phase)
      PH_MEAN: round_shift = SHIFT_W'(MEAN_SHIFT) + count_exp_q;
      PH_VOFF, PH_ROW: round_shift = SHIFT_W'(PIVOT_SHIFT) + SHIFT_W'(pivot_exp_q);
      PH_CHAN: round_shift = SHIFT_W'(CHAN_SHIFT);
      default: round_shift = SHIFT_W'(COV_SHIFT);
    endcase
  end

  // The clear of V covers only the lanes below the layer count, because the
  // lanes of absent layers never load.
  always_comb begin
    factor_clear = state_q == ST_ARITH && count_ready_q && root_ready_q && whiten_q;
    if (write.phase == PH_VOFF) begin
      write_index = OFF_W'(off(write.cursor.i, step_q));
    end else if (write.phase == PH_ROW) begin
      write_index = OFF_W'(off(step_q, write.cursor.j));
    end else begin
      write_index = OFF_W'(off(write.cursor.i, write.cursor.j));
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
    if (state_q == ST_DIAG) begin
      v_diag_load[LANE_W'(step_q)] = 1'b1;
    end
    if (write_valid) begin
      case (write.phase)
        PH_MEAN: begin
          if (write.cursor.i == write.cursor.j) begin
            d_diag_load[LANE_W'(write.cursor.i)] = 1'b1;
          end else begin
            d_off_load[write.cursor.comp][write_index] = 1'b1;
          end
        end
        PH_COV, PH_SCHUR: begin
          if (write.cursor.i == write.cursor.j) begin
            s_diag_load[LANE_W'(write.cursor.i)] = 1'b1;
          end else begin
            s_off_load[write.cursor.comp][write_index] = 1'b1;
          end
        end
        PH_ROW: begin
          s_off_load[write.cursor.comp][write_index] = 1'b1;
        end
        PH_VOFF, PH_NUPD: begin
          v_off_load[write.cursor.comp][write_index] = 1'b1;
        end
        PH_CHAN: begin
          column_load[write.cursor.comp][LANE_W'(write.cursor.j)] = 1'b1;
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
    d_off_old = write.cursor.comp ? d_off_q[write_index].im : d_off_q[write_index].re;
    s_off_old = write.cursor.comp ? s_off_q[write_index].im : s_off_q[write_index].re;
    v_off_old = write.cursor.comp ? v_off_q[write_index].im : v_off_q[write_index].re;

    d_diag_value = (rounded_q > acc_t'(UNIT_DIAG)) ? UNIT_DIAG : GINV_DIAG_W'(rounded_q);
    d_off_value = cov_t'(sat_signed(rounded_q, COV_W));

    diag_left = acc_t'({1'b0, d_diag_q[write.cursor.i]}) - rounded_q;
    diag_left = ((diag_left > 0) ? diag_left : acc_t'(0)) + acc_t'(1);
    if (write.phase == PH_COV) begin
      s_diag_value = cov_t'(sat_signed(diag_left, COV_W));
    end else begin
      s_diag_value = cov_t'(sat_signed(acc_t'(s_diag_q[write.cursor.i]) - rounded_q, COV_W));
    end

    case (write.phase)
      PH_COV:  s_off_value = cov_t'(sat_signed(acc_t'(d_off_old) - rounded_q, COV_W));
      PH_ROW:  s_off_value = cov_t'(sat_signed(rounded_q, COV_W));
      default: s_off_value = cov_t'(sat_signed(acc_t'(s_off_old) - rounded_q, COV_W));
    endcase

    if (state_q == ST_DIAG) begin
      v_diag_value = factor_t'(FACTOR_W'(pivot_mant_q) << (ARITH_EXP_W'(FACTOR_EXP) - pivot_exp_q));
    end else begin
      v_diag_value = '0;
    end

    if (write_valid && write.phase == PH_VOFF) begin
      v_off_value = factor_t'(sat_signed(rounded_q, FACTOR_W));
    end else if (write_valid && write.phase == PH_NUPD) begin
      v_off_value = factor_t'(sat_signed(acc_t'(v_off_old) - rounded_q, FACTOR_W));
    end else begin
      v_off_value = '0;
    end

    column_value = sample_t'(sat_signed(rounded_q, SAMPLE_W));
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

  always_comb begin
    chan_item = '0;
    chan_item.hdr.ctx = ctx_q;
    chan_item.hdr.symbol = symbol_q;
    chan_item.hdr.symbol_first = cursor_q.i == '0;
    chan_item.hdr.symbol_last = cursor_q.i == last_layer;
    chan_item.layer = layer_t'(cursor_q.i);
    chan_item.layer_last = cursor_q.i == last_layer;
    for (int a = 0; a < LAYERS_MAX; a++) begin
      if (index_t'(a) <= last_layer) begin
        chan_item.h[a] = column_q[a];
      end
    end
  end

  assign chan_valid = state_q == ST_PUSH;

  // finished symbol
  assign done = state_q == ST_DONE;
  always_comb begin
    done_slot = '0;
    done_slot.ctx = ctx_q;
    done_slot.symbol = symbol_q;
    done_slot.whiten = whiten_q;
    done_slot.lin_payload = lin_payload_q;
    done_slot.layers = layers_q;
    done_slot.bias = bias_q;
    done_slot.gain = gain_q;
    done_slot.root_mant = root_mant_q;
    done_slot.root_exp = root_exp_q;
    if (whiten_q) begin
      done_slot.v_diag = v_diag_q;
      done_slot.v_off  = v_off_q;
    end
    for (int l = 0; l < LAYERS_MAX; l++) begin
      if (index_t'(l) > last_layer) begin
        done_slot.bias[l] = '0;
        done_slot.gain[l] = '0;
      end
    end
  end

  assign sums_release = state_q == ST_WRITE && phase_q == PH_MEAN && !cursor_next.valid;
  assign busy = state_q != ST_IDLE;
  assign busy_ctx = ctx_q;

endmodule
