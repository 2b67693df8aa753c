// Symbol bank of four sub-banks

module aly_idft_bank
  import aly_pkg::*;
  import aly_idft_pkg::*;
(
    input  logic                       clk,
    input  access_t    [    LANES-1:0] read_access,
    output idft_cplx_t [SUB_BANKS-1:0] read_data,
    input  access_t    [    LANES-1:0] write_access,
    input  idft_cplx_t [    LANES-1:0] write_data
);

  for (genvar sub_bank = 0; sub_bank < SUB_BANKS; sub_bank++) begin : g_sub_bank
    logic read_enable;
    row_t read_row;
    logic write_enable;
    row_t write_row;
    idft_cplx_t write_point;

    // Route the lane that addresses this sub-bank. The mapping gives every
    // lane its own sub-bank, so the OR of the selected lanes is one lane.
    always_comb begin
      read_enable = 1'b0;
      read_row = '0;
      write_enable = 1'b0;
      write_row = '0;
      write_point = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (read_access[lane].valid && (read_access[lane].sub_bank == sub_bank_t'(sub_bank))) begin
          read_enable = 1'b1;
          read_row = read_row | read_access[lane].row;
        end
        if (write_access[lane].valid && (write_access[lane].sub_bank == sub_bank_t'(sub_bank))) begin
          write_enable = 1'b1;
          write_row = write_row | write_access[lane].row;
          write_point = write_point | write_data[lane];
        end
      end
    end

    aly_ram_1r1w #(
        .DEPTH(BANK_ROWS),
        .WIDTH(POINT_BITS)
    ) u_ram (
        .clk         (clk),
        .write_enable(write_enable),
        .write_addr  (write_row),
        .write_data  (write_point),
        .read_enable (read_enable),
        .read_addr   (read_row),
        .read_data   (read_data[sub_bank])
    );
  end

endmodule
