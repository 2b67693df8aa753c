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

  // solver registers
  logic factor_clear;
  logic diag_write;
  logic gain_valid;
  ginv_diag_t gain_divisor;
  sample_cplx_t [LAYERS_MAX-1:0] column;
  bias_t [LAYERS_MAX-1:0] bias;
  gain_t [LAYERS_MAX-1:0] gain;
  factor_t [LAYERS_MAX-1:0] v_diag;
  factor_cplx_t [OFF_DIAG_MAX-1:0] v_off;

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
  assign recip_in_value = (state_q == ST_GAIN) ? RECIP_IN_W'(gain_divisor)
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

  // strobes of the solver registers
  assign factor_clear = state_q == ST_ARITH && count_ready_q && root_ready_q && whiten_q;
  assign diag_write   = state_q == ST_DIAG;
  assign gain_valid   = state_q == ST_GAIN && recip_out_valid;

  aly_white_store u_store (
      .clk           (clk),
      .phase         (phase_q),
      .cursor        (cursor_q),
      .step          (step_q),
      .term_index    (term_q),
      .term_part     (part_q),
      .last_layer    (last_layer),
      .count_mant    (count_mant_q),
      .pivot_mant    (pivot_mant_q),
      .pivot_exp     (pivot_exp_q),
      .sum_diag      (sum_diag),
      .sum_off       (sum_off),
      .term          (term),
      .factor_clear  (factor_clear),
      .diag_write    (diag_write),
      .write_valid   (write_valid),
      .write_phase   (write.phase),
      .write_row     (write.cursor.i),
      .write_column  (write.cursor.j),
      .write_comp    (write.cursor.comp),
      .rounded       (rounded_q),
      .pivot_value   (pivot_value),
      .gain_issue    (gain_issue_q),
      .gain_divisor  (gain_divisor),
      .gain_valid    (gain_valid),
      .gain_collect  (gain_collect_q),
      .recip_out_mant(recip_out_mant),
      .recip_out_exp (recip_out_exp),
      .column        (column),
      .bias          (bias),
      .gain          (gain),
      .v_diag        (v_diag),
      .v_off         (v_off)
  );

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
        chan_item.h[a] = column[a];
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
    done_slot.bias = bias;
    done_slot.gain = gain;
    done_slot.root_mant = root_mant_q;
    done_slot.root_exp = root_exp_q;
    if (whiten_q) begin
      done_slot.v_diag = v_diag;
      done_slot.v_off  = v_off;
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
