// Macro models for netlist simulation

// The platform's own models of these macros drive X on a cycle without a
// read and OR the write data into the old word. The RAM wrappers assume
// that read data is held and that a write replaces the word, so these
// behavioural models follow the wrappers instead. Memory contents start X.

module fakeregfile_32x46 (
    output reg  [45:0] rdata_out,
    input       [ 4:0] raddr_in,
    input              ren_in,
    input       [45:0] wdata_in,
    input       [ 4:0] waddr_in,
    input              wen_in,
    input       [45:0] wmask_in,
    input              rclk,
    input              wclk
);
  reg [45:0] memory[0:31];

  // read old data, hold when not read
  always @(posedge rclk) if (ren_in) rdata_out <= memory[raddr_in];

  // write the masked bits
  always @(posedge wclk)
    if (wen_in) memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
endmodule

module fakeregfile_64x64 (
    output reg  [63:0] rdata_out,
    input       [ 5:0] raddr_in,
    input              ren_in,
    input       [63:0] wdata_in,
    input       [ 5:0] waddr_in,
    input              wen_in,
    input       [63:0] wmask_in,
    input              rclk,
    input              wclk
);
  reg [63:0] memory[0:63];

  // read old data, hold when not read
  always @(posedge rclk) if (ren_in) rdata_out <= memory[raddr_in];

  // write the masked bits
  always @(posedge wclk)
    if (wen_in) memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
endmodule

module fakeregfile_128x64 (
    output reg  [63:0] rdata_out,
    input       [ 6:0] raddr_in,
    input              ren_in,
    input       [63:0] wdata_in,
    input       [ 6:0] waddr_in,
    input              wen_in,
    input       [63:0] wmask_in,
    input              rclk,
    input              wclk
);
  reg [63:0] memory[0:127];

  // read old data, hold when not read
  always @(posedge rclk) if (ren_in) rdata_out <= memory[raddr_in];

  // write the masked bits
  always @(posedge wclk)
    if (wen_in) memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
endmodule

module fakeram7_256x32 (
    output reg  [31:0] rd_out,
    input       [ 7:0] addr_in,
    input              we_in,
    input       [31:0] wd_in,
    input              clk,
    input              ce_in
);
  reg [31:0] memory[0:255];

  // read or write when enabled, hold the read data through a write
  always @(posedge clk)
    if (ce_in) begin
      if (we_in) memory[addr_in] <= wd_in;
      else rd_out <= memory[addr_in];
    end
endmodule
