// Two-entry skid buffer

module aly_skid #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_open,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic head_valid_q;
  logic spare_valid_q;
  logic ready_q;
  logic [WIDTH-1:0] head_q;
  logic [WIDTH-1:0] spare_q;
  logic push;
  logic pop;
  logic head_free;
  logic head_valid_next;
  logic spare_valid_next;
  logic head_load;
  logic spare_load;

  assign push = in_valid && ready_q;
  assign pop = head_valid_q && out_ready;
  assign head_free = !head_valid_q || pop;

  // next occupancy
  assign head_valid_next = head_free ? (spare_valid_q || push) : 1'b1;
  assign spare_valid_next = head_free ? (spare_valid_q && push) : (spare_valid_q || push);
  assign head_load = head_free && (spare_valid_q || push);
  assign spare_load = push && (spare_valid_q || !head_free);

  // The ready for the next cycle is a flop. in_open must be low whenever the
  // consumer side may miss that cycle, such as a gate about to close.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q <= 1'b0;
      spare_valid_q <= 1'b0;
      ready_q <= 1'b0;
    end else begin
      head_valid_q <= head_valid_next;
      spare_valid_q <= spare_valid_next;
      ready_q <= in_open && !(head_valid_next && spare_valid_next);
    end
  end

  // load the head from the spare first, to keep order
  always_ff @(posedge clk) begin
    if (head_load) begin
      head_q <= spare_valid_q ? spare_q : in_data;
    end
    if (spare_load) begin
      spare_q <= in_data;
    end
  end

  assign in_ready  = ready_q;
  assign out_valid = head_valid_q;
  assign out_data  = head_q;

endmodule
