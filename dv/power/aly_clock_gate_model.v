// Clock gate cell model for power simulation

// Yosys builds the other cell models from the Liberty functions, but it
// skips ICGx1, which the Liberty describes by a state table. This model
// latches the enable while the clock is low, as that table does.
module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  CLK,
    input  ENA,
    input  SE
);
  reg enable_latched;

  always @(CLK or ENA or SE) if (!CLK) enable_latched = ENA | SE;

  assign GCLK = CLK & enable_latched;
endmodule
