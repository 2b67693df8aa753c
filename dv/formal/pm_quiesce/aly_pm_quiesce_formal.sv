// Quiesce bound proof harness

module aly_pm_quiesce_formal #(
    localparam int unsigned GATES = 2,
    localparam int unsigned PM_IDLE_W = 16,
    localparam int unsigned COUNT_W = 4,
    localparam logic [COUNT_W-1:0] QUIESCE_BOUND = 4'd2
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 want,
    input logic                 cfg_gate_en,
    input logic [PM_IDLE_W-1:0] cfg_idle,
    input logic [    GATES-1:0] unit_wake,
    input logic [    GATES-1:0] unit_busy
);

  logic enable;
  logic open_request;
  logic close_request;
  logic quiesce;
  logic group_active;
  logic [GATES-1:0] gate_open;
  logic [GATES-1:0] unit_clk;

  assign group_active = (unit_wake != '0) || (unit_busy != '0);

  // a two-gate group, as the DFT-spread pair
  aly_pm_quiesce #(
      .GATES   (GATES),
      .RESET_ON(1'b0)
  ) u_quiesce (
      .clk            (clk),
      .rst_n          (rst_n),
      .want           (want),
      .group_active   (group_active),
      .group_gate_open(gate_open),
      .enable         (enable),
      .open_request   (open_request),
      .close_request  (close_request),
      .quiesce        (quiesce)
  );

  for (genvar gate = 0; gate < GATES; gate++) begin : g_gate
    aly_pm_gate u_gate (
        .clk           (clk),
        .rst_n         (rst_n),
        .test_en       (1'b0),
        .cfg_gate_en   (cfg_gate_en),
        .cfg_idle      (cfg_idle),
        .open_request  (open_request),
        .close_request (close_request),
        .unit_wake     (unit_wake[gate]),
        .unit_busy     (unit_busy[gate]),
        .unit_clk      (unit_clk[gate]),
        .unit_gate_open(gate_open[gate])
    );
  end

  // count idle cycles of a quiesce or reopen, as aly_pm_checker does
  logic [COUNT_W-1:0] idle_quiesce_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_quiesce_count_q <= '0;
    end else if (!quiesce) begin
      idle_quiesce_count_q <= '0;
    end else if (!group_active && idle_quiesce_count_q != '1) begin
      idle_quiesce_count_q <= idle_quiesce_count_q + 1'b1;
    end
  end

  // start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  a_quiesce_bound :
  assert property (@(posedge clk) idle_quiesce_count_q <= QUIESCE_BOUND);

  // The invariants below make the bound inductive.
  a_drain_count :
  assert property (@(posedge clk) !(quiesce && close_request) || idle_quiesce_count_q == '0);

  a_off_count :
  assert property (@(posedge clk) !(!quiesce && close_request) || idle_quiesce_count_q <= 4'd1);

  a_wake_count :
  assert property (@(posedge clk) !open_request || idle_quiesce_count_q <= 4'd1);

  a_wake_open :
  assert property (@(posedge clk) !(open_request && idle_quiesce_count_q == 4'd1) || (&gate_open));

endmodule
