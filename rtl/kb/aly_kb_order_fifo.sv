// Dispatch-order FIFO on a register-file macro

module aly_kb_order_fifo
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter int unsigned DEPTH = 256
) (
    input  logic      clk,
    input  logic      rst_n,
    input  logic      in_valid,
    output logic      in_ready,
    input  kb_order_t in_data,
    output logic      out_valid,
    input  logic      out_ready,
    output kb_order_t out_data
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned STORED_W = $clog2(DEPTH + 1);
  localparam int unsigned HEAD_DEPTH = 4;
  localparam int unsigned HEAD_COUNT_W = $clog2(HEAD_DEPTH + 1);

  logic [ADDR_W-1:0] write_addr_q;
  logic [ADDR_W-1:0] read_addr_q;
  logic [STORED_W-1:0] stored_q;
  logic read_pending_q;
  logic push;
  logic read;
  kb_order_t read_data;
  logic head_ready;
  logic [HEAD_COUNT_W-1:0] head_count;

  assign in_ready = stored_q != STORED_W'(DEPTH);
  assign push = in_valid && in_ready;

  // read ahead while the head FIFO has room
  assign read = stored_q != '0 && (32'(head_count) + 32'(read_pending_q)) < HEAD_DEPTH;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q <= '0;
      read_addr_q <= '0;
      stored_q <= '0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= read;
      if (push) begin
        write_addr_q <= write_addr_q + 1'b1;
      end
      if (read) begin
        read_addr_q <= read_addr_q + 1'b1;
      end
      if (push != read) begin
        stored_q <= push ? stored_q + 1'b1 : stored_q - 1'b1;
      end
    end
  end

  aly_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH($bits(kb_order_t))
  ) u_ram (
      .clk         (clk),
      .write_enable(push),
      .write_addr  (write_addr_q),
      .write_data  (in_data),
      .read_enable (read),
      .read_addr   (read_addr_q),
      .read_data   (read_data)
  );

  aly_fifo #(
      .WIDTH($bits(kb_order_t)),
      .DEPTH(HEAD_DEPTH)
  ) u_head (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_pending_q),
      .in_ready (head_ready),
      .in_data  (read_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (head_count)
  );

endmodule
