// Seed path proof harness, list head lifetime

module aly_kb_seed_head_formal
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter  int unsigned NUM_LAYERS = 2,
    parameter  int unsigned KBEST_MAX  = 4,
    localparam int unsigned COUNT_W    = 9
) (
    input logic       clk,
    input logic       rst_n,
    input logic       gate_open,
    input logic       disp_kb_valid,
    input kb_vector_t disp_kb_vector,
    input logic       kb_coll_ready
);

  typedef logic [COUNT_W-1:0] event_count_t;

  logic busy;
  logic disp_kb_ready;
  logic kb_coll_valid;
  kb_list_t kb_coll_list;

  aly_kb #(
      .NUM_LAYERS(NUM_LAYERS),
      .KBEST_MAX (KBEST_MAX)
  ) u_kb (
      .clk           (clk),
      .rst_n         (rst_n),
      .gate_open     (gate_open),
      .busy          (busy),
      .disp_kb_valid (disp_kb_valid),
      .disp_kb_ready (disp_kb_ready),
      .disp_kb_vector(disp_kb_vector),
      .kb_coll_valid (kb_coll_valid),
      .kb_coll_ready (kb_coll_ready),
      .kb_coll_list  (kb_coll_list)
  );

  // reset once, in the first cycle
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // count acceptances, head writes, head reads and lists taken
  logic accept;
  logic head_write;
  logic head_read;
  logic pop;
  event_count_t accepts_q;
  event_count_t writes_q;
  event_count_t reads_q;
  event_count_t pops_q;

  assign accept = disp_kb_valid && disp_kb_ready;
  assign head_write = u_kb.head_write;
  assign head_read = u_kb.u_list.start;
  assign pop = kb_coll_valid && kb_coll_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepts_q <= '0;
      writes_q <= '0;
      reads_q <= '0;
      pops_q <= '0;
    end else begin
      accepts_q <= accepts_q + COUNT_W'(accept);
      writes_q <= writes_q + COUNT_W'(head_write);
      reads_q <= reads_q + COUNT_W'(head_read);
      pops_q <= pops_q + COUNT_W'(pop);
    end
  end

  // The stages are cut loose and keep only the counts that their own
  // proofs give: the preparation writes the head of every accepted vector
  // within ten running edges and never ahead of it (kb_seed_prep), and the
  // list stage reads heads only of vectors forwarded to it, and offers a
  // list only after its head landed, with at most two lists started
  // (kb_seed_level and kb_seed_list).
  always_comb begin
    assume (first_q != rst_n);
    if (rst_n) begin
      assume (accepts_q - writes_q <= event_count_t'(10));
      assume (!head_write || accepts_q != writes_q);
      assume ($signed(accepts_q - reads_q) >= 0);
      assume (!head_read || accepts_q != reads_q);
      assume (reads_q - pops_q <= event_count_t'(2));
      assume (!pop || reads_q != pops_q);
    end
  end

  // vectors in flight are those accepted and not yet taken
  a_flight_count :
  assert property (@(posedge clk) !rst_n || event_count_t'(u_kb.in_flight_q) == accepts_q - pops_q);

  a_flight_limit :
  assert property (@(posedge clk) !rst_n || u_kb.in_flight_q <= 8'(VECTOR_IDS));

  // A head is written only after the head 128 vectors older was read in an
  // earlier cycle, so no head is overwritten before its list reads it.
  a_head_kept :
  assert property (@(posedge clk) !(rst_n && head_write) || $signed(
      writes_q - reads_q
  ) < $signed(
      event_count_t'(VECTOR_IDS)
  ));

  c_head_waiting :
  cover property (@(posedge clk) rst_n && head_write && writes_q - reads_q == 9'd8);

endmodule
