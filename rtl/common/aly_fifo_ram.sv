// RAM FIFO with valid/ready ports

module aly_fifo_ram #(
    parameter  int unsigned WIDTH   = 32,
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic head_valid_q;
  logic push;
  logic pop;
  logic read;
  logic [PTR_W-1:0] read_addr;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign in_ready = count_q != COUNT_W'(DEPTH);
  assign out_valid = head_valid_q;
  assign push = in_valid && in_ready;
  assign pop = head_valid_q && out_ready;
  assign count = count_q;

  // The RAM output register holds the head entry, which stays counted until
  // it is popped. Load it when the FIFO has an entry and no head, or on a
  // pop that leaves another entry behind.
  assign read = head_valid_q ? (pop && (count_q > COUNT_W'(1))) : (count_q != '0);
  assign read_addr = head_valid_q ? next_ptr(read_ptr_q) : read_ptr_q;

  // pointers, occupancy and head state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (push) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (pop) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
      if (read) begin
        head_valid_q <= 1'b1;
      end else if (pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  // storage
  aly_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk         (clk),
      .write_enable(push),
      .write_addr  (write_ptr_q),
      .write_data  (in_data),
      .read_enable (read),
      .read_addr   (read_addr),
      .read_data   (out_data)
  );

endmodule
