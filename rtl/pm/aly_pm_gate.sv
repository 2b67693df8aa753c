// Clock gate of one unit

module aly_pm_gate #(
    localparam int unsigned PM_IDLE_W = 16
) (
    input logic clk,
    input logic rst_n,
    input logic test_en,

    input logic                 cfg_gate_en,
    input logic [PM_IDLE_W-1:0] cfg_idle,

    input logic open_request,
    input logic close_request,

    input  logic unit_wake,
    input  logic unit_busy,
    output logic unit_clk,
    output logic unit_gate_open
);

  logic open_q;
  logic [PM_IDLE_W-1:0] idle_count_q;
  logic open_next;
  logic [PM_IDLE_W-1:0] idle_count_next;
  logic active;
  logic idle_reached;

  assign active = unit_wake || unit_busy;

  // The count is of idle cycles already seen, so the gate closes at the end
  // of the PM_IDLE-th one; zero behaves as one.
  assign idle_reached = ({1'b0, idle_count_q} + 1'b1) >= {1'b0, cfg_idle};

  // next open state and idle count
  always_comb begin
    open_next = open_q;
    idle_count_next = idle_count_q;
    if (!cfg_gate_en || active || open_request) begin
      open_next = 1'b1;
      idle_count_next = '0;
    end else if (close_request) begin
      open_next = 1'b0;
      idle_count_next = '0;
    end else if (open_q) begin
      if (idle_reached) begin
        open_next = 1'b0;
        idle_count_next = '0;
      end else begin
        idle_count_next = idle_count_q + 1'b1;
      end
    end
  end

  // open state and idle count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b1;
    end else if (open_next != open_q) begin
      open_q <= open_next;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_count_q <= '0;
    end else if (idle_count_next != idle_count_q) begin
      idle_count_q <= idle_count_next;
    end
  end

  aly_clock_gate u_clock_gate (
      .clk    (clk),
      .enable (open_q),
      .test_en(test_en),
      .gclk   (unit_clk)
  );

  assign unit_gate_open = open_q;

endmodule
