// RAM wrapper checker

module aly_ram_checker #(
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              access,
    input logic [ADDR_W-1:0] addr
);

  a_addr_range :
  assert property (@(posedge clk) access |-> {1'b0, addr} < (ADDR_W + 1)'(DEPTH))
  else $error("aly_ram: address out of range");

endmodule
