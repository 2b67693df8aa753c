// Cholesky step product lanes

module aly_mmse_step_lanes
  import aly_pkg::*;
  import aly_mmse_pkg::*;
#(
    parameter int unsigned STEP = 0,
    parameter int unsigned OP_COUNT = 0,
    parameter int unsigned OP_DEPTH = 1,
    parameter int unsigned LANES = 0,
    parameter int unsigned LANE_DEPTH = 1,
    parameter step_op_t [OP_DEPTH-1:0] OPS = '0,
    parameter step_place_t [OP_DEPTH-1:0] PLACES = '0
) (
    input  logic                                clk,
    input  logic          [  OP_DEPTH-1:0]      op_issue,
    input  chol_cplx_t    [LAYERS_MAX-1:0]      row_q,
    input  vinv_cplx_t    [LAYERS_MAX-1:0]      vinv_col_q,
    output logic          [LANE_DEPTH-1:0]      lane_load,
    output lane_product_t [LANE_DEPTH-1:0][1:0] lane_product_q
);

  vinv_t [LANE_DEPTH-1:0][1:0] lane_a;
  chol_t [LANE_DEPTH-1:0][1:0] lane_b;

  // select the operands of each lane for its slot
  always_comb begin
    step_op_t op;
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
          lane_product_q[lane][k] <= lane_product_t'(lane_a[lane][k]) * lane_product_t'(lane_b[lane][k]);
        end
      end
    end
  end

endmodule
