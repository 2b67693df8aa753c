// Seed path proof harness, preparation stage

module aly_kb_seed_prep_formal
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = 2
) (
    input logic       clk,
    input logic       rst_n,
    input logic       run,
    input logic       in_valid,
    input slot_t      in_slot,
    input vector_id_t in_id,
    input kb_vector_t in_vector
);

  localparam int unsigned LEVELS = 2 * NUM_LAYERS;

  logic row_write;
  vector_id_t row_write_id;
  kb_row_t [LEVELS-1:0] row_write_data;
  logic head_write;
  vector_id_t head_write_id;
  kb_head_t head_write_data;
  logic forward_valid;
  slot_t forward_slot;
  vector_id_t forward_id;
  logic root_read_valid;
  vector_id_t root_read_id;
  logic root_valid;
  slot_t root_slot;

  aly_kb_prep #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_prep (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .in_valid       (in_valid),
      .in_slot        (in_slot),
      .in_id          (in_id),
      .in_vector      (in_vector),
      .row_write      (row_write),
      .row_write_id   (row_write_id),
      .row_write_data (row_write_data),
      .head_write     (head_write),
      .head_write_id  (head_write_id),
      .head_write_data(head_write_data),
      .forward_valid  (forward_valid),
      .forward_slot   (forward_slot),
      .forward_id     (forward_id),
      .root_read_valid(root_read_valid),
      .root_read_id   (root_read_id),
      .root_valid     (root_valid),
      .root_slot      (root_slot)
  );

  // start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

endmodule

bind aly_kb_prep aly_kb_prep_checker #(
    .ASSUME_INPUTS(1'b1)
) u_seed_checker (
    .clk            (clk),
    .rst_n          (rst_n),
    .run            (run),
    .in_valid       (in_valid),
    .in_slot        (in_slot),
    .in_id          (in_id),
    .in_vector      (in_vector),
    .head_write     (head_write),
    .head_write_id  (head_write_id),
    .head_write_data(head_write_data),
    .forward_valid  (forward_valid),
    .forward_slot   (forward_slot),
    .forward_id     (forward_id),
    .valid_q        (valid_q),
    .seed_q         (seed_q),
    .id_q           (id_q),
    .slot_q         (slot_q),
    .vector_q       (vector_q),
    .stage_carry    (stage_carry)
);
