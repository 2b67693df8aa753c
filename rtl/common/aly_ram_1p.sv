// One-port RAM wrapper

module aly_ram_1p #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

  // behavioural model; synthesis maps arrays over 4,096 bits to macros
  logic [WIDTH-1:0] mem[DEPTH];

  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        mem[addr] <= write_data;
      end else begin
        read_data <= mem[addr];
      end
    end
  end


endmodule
