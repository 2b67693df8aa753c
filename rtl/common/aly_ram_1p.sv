// One-port RAM wrapper

module aly_ram_1p #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              enable,
    input  logic              write,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] write_data,
    output logic [ WIDTH-1:0] read_data
);

`ifdef ALY_ASAP7
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACRO = DEPTH * WIDTH > FLOP_LIMIT_BITS;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (USE_MACRO) begin : g_macro
`ifdef ALY_ASAP7
    localparam int unsigned TILE_DEPTH = 256;
    localparam int unsigned TILE_WIDTH = 32;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned WIDE_ADDR_W = ADDR_W + TILE_ADDR_W;
    localparam int unsigned ROW_W = COLUMNS * TILE_WIDTH;

    logic [WIDE_ADDR_W-1:0] addr_wide;
    logic [TILE_ADDR_W-1:0] tile_addr;
    logic [BANK_W-1:0] bank_select;
    logic [BANK_W-1:0] read_bank_q;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] bank_read_row[BANKS];

    // split the address into bank and tile row
    assign addr_wide   = WIDE_ADDR_W'(addr);
    assign tile_addr   = addr_wide[TILE_ADDR_W-1:0];
    assign bank_select = BANK_W'(addr_wide >> TILE_ADDR_W);
    assign write_row   = ROW_W'(write_data);

    // The bank select has no reset, because it only steers read data, which
    // is undefined until the first read in the behavioural model as well.
    if (BANKS > 1) begin : g_bank_select
      always_ff @(posedge clk) begin
        if (enable && !write) begin
          read_bank_q <= bank_select;
        end
      end
    end else begin : g_single_bank
      assign read_bank_q = '0;
    end

    assign read_data = bank_read_row[read_bank_q][WIDTH-1:0];

    // tile array, only the addressed bank is enabled
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic bank_enable;

      assign bank_enable = enable && (bank_select == BANK_W'(bank));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        fakeram7_256x32 u_tile (
            .clk   (clk),
            .ce_in (bank_enable),
            .we_in (write),
            .addr_in(tile_addr),
            .wd_in (write_row[column*TILE_WIDTH+:TILE_WIDTH]),
            .rd_out(bank_read_row[bank][column*TILE_WIDTH+:TILE_WIDTH])
        );
      end
    end
`endif
  end else begin : g_model
    // behavioural model, the read data holds through a write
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
  end

endmodule
