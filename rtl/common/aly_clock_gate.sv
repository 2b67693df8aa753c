// Clock gate wrapper

module aly_clock_gate (
    input  logic clk,
    input  logic enable,
    input  logic test_en,
    output logic gclk
);

`ifdef ALY_ASAP7
  // map to the library integrated clock gate
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (enable),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  logic enable_latched;

  // latch the enable while the clock is low
  always_latch begin
    if (!clk) begin
      enable_latched = enable | test_en;
    end
  end

  assign gclk = clk & enable_latched;
`endif

endmodule
