// Cholesky step column update

module aly_mmse_step_update
  import aly_pkg::*;
  import aly_mmse_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned STEP = 0,
    parameter int unsigned LAST_SLOT = GROUP_INTERVAL - 1,
    parameter int unsigned OP_COUNT = 0,
    parameter int unsigned OP_DEPTH = 1,
    parameter int unsigned LANE_DEPTH = 1,
    parameter step_op_t [OP_DEPTH-1:0] OPS = '0,
    parameter step_place_t [OP_DEPTH-1:0] PLACES = '0,
    parameter logic [OP_DEPTH-1:0] OP_FINAL = '0
) (
    input  logic                                clk,
    input  logic                                phase_first,
    input  logic                                phase_last,
    input  layer_count_t                        layers_lead,
    input  layer_count_t                        layers_phase,
    input  chol_state_t                         state_in,
    input  logic          [  OP_DEPTH-1:0]      op_write,
    input  lane_product_t [LANE_DEPTH-1:0][1:0] lane_product_q,
    input  vinv_cplx_t    [LAYERS_MAX-1:0]      vinv_col_q,
    output logic          [LAYERS_MAX-1:0]      carry_load,
    output logic          [LAYERS_MAX-1:0]      out_load,
    output chol_state_t                         state_out
);

  localparam int unsigned SCHUR_PRODUCT_W = 2 * CHOL_W;
  localparam int unsigned NACC_PRODUCT_W = VINV_W + CHOL_W;
  localparam int unsigned SCHUR_SHIFT = 2 * CHOL_FRAC - GRAM_FRAC;
  localparam int unsigned NACC_SHIFT = VINV_FRAC;
  localparam int PIVOT = STEP;

  typedef logic signed [NACC_W+1:0] nacc_wide_t;

  chol_state_t carry_q;
  logic [LAYERS_MAX-1:0] carry_take;
  gram_cplx_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0] s_update;
  nacc_cplx_t [LAYERS_MAX-1:0][LAYERS_MAX-1:0] n_update;
  chol_state_t state_next;

  function automatic nacc_t sat_nacc(nacc_wide_t value);
    if (value > nacc_wide_t'({1'b0, {(NACC_W - 1) {1'b1}}})) begin
      return {1'b0, {(NACC_W - 1) {1'b1}}};
    end
    if (value < -nacc_wide_t'({1'b0, {(NACC_W - 1) {1'b1}}})) begin
      return {1'b1, {(NACC_W - 2) {1'b0}}, 1'b1};
    end
    return nacc_t'(value);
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

  // update the trailing matrix and the inverse accumulators
  always_comb begin
    logic signed [SCHUR_PRODUCT_W:0] schur_sum;
    logic signed [NACC_PRODUCT_W:0] nacc_sum;
    lane_product_t first;
    lane_product_t second;
    step_op_t op;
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
      carry_take[j] = phase_first && (j < int'(layers_lead));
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
    step_op_t op;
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

    // Tie the imaginary part of the pivot entry to zero here. The root is
    // real, and a constant does not pass the port from the scaling stage, so
    // the output flops would otherwise be kept.
    state_next.v[STEP][STEP].im = '0;
  end

  // load the output columns of the group's layers
  always_comb begin
    for (int j = 0; j < LAYERS_MAX; j++) begin
      out_load[j] = phase_last && (j < int'(layers_phase)) && (j < NUM_LAYERS);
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
