// Solver of aly_white finishes only after a start since reset

module m32_lemma (
    input clk
);
  reg started = 1'b0;
  reg seen;
  (* anyseq *) wire rst_n;
  (* anyseq *) wire start;
  (* anyseq *) wire chan_ready;
  (* anyseq *) wire [623:0] data;
  wire done;

  // hold reset in the first step
  always @(posedge clk) started <= 1'b1;
  always @* if (!started) assume (!rst_n);

  aly_white_solve u_solve (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start),
      .start_ctx        (data[2:0]),
      .start_symbol     (data[6:3]),
      .start_layers     (data[9:7]),
      .start_whiten     (data[10]),
      .start_lin_payload(data[11]),
      .start_size       (data[23:12]),
      .start_groups     (data[35:24]),
      .sum_diag         (data[179:36]),
      .sum_off          (data[623:180]),
      .sums_release     (),
      .busy             (),
      .busy_ctx         (),
      .pivot_valid      (),
      .pivot_value      (),
      .chan_valid       (),
      .chan_ready       (chan_ready),
      .chan_item        (),
      .done             (done),
      .done_slot        ()
  );

  // starts since reset
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seen <= 1'b0;
    else if (start) seen <= 1'b1;
  end

  always @* if (rst_n) assert (!done || seen);
endmodule
