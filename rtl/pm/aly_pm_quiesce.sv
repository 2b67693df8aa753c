// Quiesce and reopen of one unit group

module aly_pm_quiesce #(
    parameter int unsigned GATES = 1,
    parameter bit RESET_ON = 1'b1
) (
    input logic clk,
    input logic rst_n,

    input logic             want,
    input logic             group_active,
    input logic [GATES-1:0] group_gate_open,

    output logic enable,
    output logic open_request,
    output logic close_request,
    output logic quiesce
);

  typedef enum logic [1:0] {
    STATE_ON = 2'd0,
    STATE_DRAIN = 2'd1,
    STATE_OFF = 2'd2,
    STATE_WAKE = 2'd3
  } state_e;

  localparam state_e STATE_RESET = RESET_ON ? STATE_ON : STATE_OFF;

  state_e state_q;
  state_e state_next;

  // A change of want waits for a running quiesce or reopen to end, so each
  // one keeps its bound.
  always_comb begin
    state_next = state_q;
    case (state_q)
      STATE_ON: begin
        if (!want) begin
          state_next = STATE_DRAIN;
        end
      end
      STATE_DRAIN: begin
        if (!group_active) begin
          state_next = STATE_OFF;
        end
      end
      STATE_OFF: begin
        if (want) begin
          state_next = STATE_WAKE;
        end
      end
      default: begin
        if (&group_gate_open) begin
          state_next = STATE_ON;
        end
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= STATE_RESET;
    end else if (state_next != state_q) begin
      state_q <= state_next;
    end
  end

  // decode the state
  assign enable = state_q == STATE_ON;
  assign open_request = state_q == STATE_WAKE;
  assign close_request = (state_q == STATE_DRAIN) || (state_q == STATE_OFF);
  assign quiesce = (state_q == STATE_DRAIN) || (state_q == STATE_WAKE);

endmodule
