// One-read one-write RAM wrapper

module aly_ram_1r1w #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              write_enable,
    input  logic [ADDR_W-1:0] write_addr,
    input  logic [ WIDTH-1:0] write_data,
    input  logic              read_enable,
    input  logic [ADDR_W-1:0] read_addr,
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
    // Pick the shallowest register file that holds the whole depth, because
    // it has the least area per tile. Deeper arrays stack 128-word tiles.
    localparam int unsigned TILE_DEPTH = (DEPTH <= 32) ? 32 : ((DEPTH <= 64) ? 64 : 128);
    localparam int unsigned TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned BANKS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned WIDE_ADDR_W = ADDR_W + TILE_ADDR_W;
    localparam int unsigned ROW_W = COLUMNS * TILE_WIDTH;

    logic [WIDE_ADDR_W-1:0] write_addr_wide;
    logic [WIDE_ADDR_W-1:0] read_addr_wide;
    logic [TILE_ADDR_W-1:0] write_tile_addr;
    logic [TILE_ADDR_W-1:0] read_tile_addr;
    logic [BANK_W-1:0] write_bank;
    logic [BANK_W-1:0] read_bank;
    logic [BANK_W-1:0] read_bank_q;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] bank_read_row[BANKS];

    // split addresses into bank and tile row
    assign write_addr_wide = WIDE_ADDR_W'(write_addr);
    assign read_addr_wide = WIDE_ADDR_W'(read_addr);
    assign write_tile_addr = write_addr_wide[TILE_ADDR_W-1:0];
    assign read_tile_addr = read_addr_wide[TILE_ADDR_W-1:0];
    assign write_bank = BANK_W'(write_addr_wide >> TILE_ADDR_W);
    assign read_bank = BANK_W'(read_addr_wide >> TILE_ADDR_W);
    assign write_row = ROW_W'(write_data);

    // The bank select has no reset, because it only steers read data, which
    // is undefined until the first read in the behavioural model as well.
    if (BANKS > 1) begin : g_bank_select
      always_ff @(posedge clk) begin
        if (read_enable) begin
          read_bank_q <= read_bank;
        end
      end
    end else begin : g_single_bank
      assign read_bank_q = '0;
    end

    assign read_data = bank_read_row[read_bank_q][WIDTH-1:0];

    // tile array, only the addressed bank is enabled
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic bank_write;
      logic bank_read;

      assign bank_write = write_enable && (write_bank == BANK_W'(bank));
      assign bank_read  = read_enable && (read_bank == BANK_W'(bank));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        logic [TILE_WIDTH-1:0] tile_write_data;
        logic [TILE_WIDTH-1:0] tile_read_data;

        assign tile_write_data = write_row[column*TILE_WIDTH+:TILE_WIDTH];
        assign bank_read_row[bank][column*TILE_WIDTH+:TILE_WIDTH] = tile_read_data;

        if (TILE_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_tile (
              .rclk     (clk),
              .ren_in   (bank_read),
              .raddr_in (read_tile_addr),
              .rdata_out(tile_read_data),
              .wclk     (clk),
              .wen_in   (bank_write),
              .waddr_in (write_tile_addr),
              .wdata_in (tile_write_data),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else if (TILE_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_tile (
              .rclk     (clk),
              .ren_in   (bank_read),
              .raddr_in (read_tile_addr),
              .rdata_out(tile_read_data),
              .wclk     (clk),
              .wen_in   (bank_write),
              .waddr_in (write_tile_addr),
              .wdata_in (tile_write_data),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_tile (
              .rclk     (clk),
              .ren_in   (bank_read),
              .raddr_in (read_tile_addr),
              .rdata_out(tile_read_data),
              .wclk     (clk),
              .wen_in   (bank_write),
              .waddr_in (write_tile_addr),
              .wdata_in (tile_write_data),
              .wmask_in ({TILE_WIDTH{1'b1}})
          );
        end
      end
    end
`endif
  end else begin : g_model
    // behavioural model; a read of the address written in the same cycle
    // returns the old data, as the register-file macros do
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (write_enable) begin
        mem[write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= mem[read_addr];
      end
    end
  end

endmodule
