// Seed path proof harness, list stage

module aly_kb_seed_list_formal
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = 2,
    parameter int unsigned KBEST_MAX  = 4
) (
    input logic               clk,
    input logic               rst_n,
    input logic               run,
    input logic               head_write,
    input vector_id_t         head_write_id,
    input kb_head_t           head_write_data,
    input logic               up_forward_valid,
    input slot_t              up_forward_slot,
    input vector_id_t         up_forward_id,
    input logic         [1:0] up_lane_valid,
    input logic               up_done,
    input slot_t              up_slot,
    input rank_t              up_rank,
    input kb_survivor_t [1:0] up_entry,
    input logic               out_ready
);

  logic [SLOTS-1:0] up_slot_free;
  logic out_valid;
  kb_list_t out_list;
  logic freeze_next;
  logic busy;

  aly_kb_list #(
      .NUM_LAYERS(NUM_LAYERS),
      .PARENTS   (KBEST_MAX),
      .OUT_DEPTH (8)
  ) u_list (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .head_write      (head_write),
      .head_write_id   (head_write_id),
      .head_write_data (head_write_data),
      .up_forward_valid(up_forward_valid),
      .up_forward_slot (up_forward_slot),
      .up_forward_id   (up_forward_id),
      .up_lane_valid   (up_lane_valid),
      .up_done         (up_done),
      .up_slot         (up_slot),
      .up_rank         (up_rank),
      .up_entry        (up_entry),
      .up_slot_free    (up_slot_free),
      .out_valid       (out_valid),
      .out_ready       (out_ready),
      .out_list        (out_list),
      .freeze_next     (freeze_next),
      .busy            (busy)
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

bind aly_kb_list aly_kb_list_checker #(
    .ASSUME_INPUTS(1'b1)
) u_list_checker (
    .clk               (clk),
    .rst_n             (rst_n),
    .run               (run),
    .up_forward_valid  (up_forward_valid),
    .up_forward_slot   (up_forward_slot),
    .up_forward_id     (up_forward_id),
    .up_lane_valid     (up_lane_valid),
    .up_done           (up_done),
    .up_slot           (up_slot),
    .up_slot_free      (up_slot_free),
    .head_read         (start),
    .head_read_id      (pushed.id),
    .head_land         (land_q && land_first_q),
    .head              (head),
    .out_valid         (out_valid),
    .out_ready         (out_ready),
    .out_list          (out_list),
    .buffer_id_q       (buffer_id_q),
    .occupancy_q       (occupancy_q),
    .fill_ptr_q        (fill_ptr_q),
    .read_ptr_q        (read_ptr_q),
    .complete_q        (complete_q),
    .out_slot_q        (out_slot_q),
    .pushed_data_q     (u_pushed.slot_data_q),
    .pushed_read_ptr_q (u_pushed.read_ptr_q),
    .pushed_write_ptr_q(u_pushed.write_ptr_q),
    .pushed_count_q    (u_pushed.count_q),
    .land_q            (land_q),
    .land_first_q      (land_first_q),
    .land_last_q       (land_last_q),
    .reading_q         (reading_q),
    .land_target_q     (land_target_q),
    .read_target_q     (read_target_q),
    .full_q            (full_q),
    .show_q            (show_q),
    .list_q            (list_q)
);
