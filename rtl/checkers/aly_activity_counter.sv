// Flop enable activity of one module

module aly_activity_counter #(
    parameter int unsigned TERMS = 1,
    parameter logic [TERMS-1:0][31:0] WIDTH = '0,
    parameter logic [TERMS-1:0][31:0] COPIES = '0,
    parameter int unsigned COUNT_W = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic [TERMS-1:0][COUNT_W-1:0] count
);

  // Each term is a group of equal registers, WIDTH bits each, COPIES of
  // them, of which count load on this edge.
  function automatic longint unsigned total_bits();
    longint unsigned sum;
    sum = 0;
    for (int term = 0; term < TERMS; term++) begin
      sum += longint'(WIDTH[term]) * longint'(COPIES[term]);
    end
    return sum;
  endfunction

  localparam longint unsigned FLOP_BITS = total_bits();

  // read by the unit's checker
  longint unsigned enable_bits_q;
  longint unsigned flop_bits;
  longint unsigned cycle_bits;

  always_comb begin
    cycle_bits = 0;
    for (int term = 0; term < TERMS; term++) begin
      cycle_bits += longint'(WIDTH[term]) * longint'(count[term]);
    end
  end

  // count every edge of the module's own clock since reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_bits_q <= 0;
    end else begin
      enable_bits_q <= enable_bits_q + cycle_bits;
    end
  end

  // a term never loads more registers than it has
  for (genvar term = 0; term < TERMS; term++) begin : g_term
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(count[term]) <= COPIES[term])
    else
      $error(
          "aly_activity_counter: term %0d loads %0d of %0d registers",
          term,
          count[term],
          COPIES[term]
      );
  end

  assign flop_bits = FLOP_BITS;

endmodule
