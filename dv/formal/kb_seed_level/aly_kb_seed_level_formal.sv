// Seed path proof harness, one level stage

module aly_kb_seed_level_formal
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter  int unsigned NUM_LAYERS = 2,
    parameter  int unsigned LEVEL      = 1,
    parameter  int unsigned KBEST_MAX  = 4,
    localparam int unsigned ROW_BITS   = row_width(LEVEL)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        run,
    input logic                        row_write,
    input vector_id_t                  row_write_id,
    input logic         [ROW_BITS-1:0] row_write_data,
    input logic                        up_reserve_valid,
    input slot_t                       up_reserve_slot,
    input logic                        up_forward_valid,
    input slot_t                       up_forward_slot,
    input vector_id_t                  up_forward_id,
    input logic                        up_read_valid,
    input vector_id_t                  up_read_id,
    input logic         [         1:0] up_lane_valid,
    input logic                        up_done,
    input slot_t                       up_slot,
    input rank_t                       up_rank,
    input count_t                      up_count,
    input kb_survivor_t [         1:0] up_entry,
    input logic         [   SLOTS-1:0] down_slot_free
);

  localparam bit FIRST = LEVEL == 0;

  logic [SLOTS-1:0] up_slot_free;
  logic down_forward_valid;
  slot_t down_forward_slot;
  vector_id_t down_forward_id;
  logic down_read_valid;
  vector_id_t down_read_id;
  logic [1:0] down_lane_valid;
  logic down_done;
  slot_t down_slot;
  rank_t down_rank;
  count_t down_count;
  kb_survivor_t [1:0] down_entry;
  logic busy;
  slot_t phase_q;

  aly_kb_level #(
      .NUM_LAYERS   (NUM_LAYERS),
      .LEVEL        (LEVEL),
      .PARENTS      (FIRST ? 1 : KBEST_MAX),
      .LEVEL_STORES (FIRST ? STORES_FIRST : STORES),
      .EARLY_RESERVE(!FIRST)
  ) u_level (
      .clk               (clk),
      .rst_n             (rst_n),
      .run               (run),
      .phase             (phase_q),
      .row_write         (row_write),
      .row_write_id      (row_write_id),
      .row_write_data    (row_write_data),
      .up_reserve_valid  (FIRST ? up_reserve_valid : up_forward_valid),
      .up_reserve_slot   (FIRST ? up_reserve_slot : up_forward_slot),
      .up_forward_valid  (up_forward_valid),
      .up_forward_slot   (up_forward_slot),
      .up_forward_id     (up_forward_id),
      .up_read_valid     (up_read_valid),
      .up_read_id        (up_read_id),
      .up_lane_valid     (up_lane_valid),
      .up_done           (up_done),
      .up_slot           (up_slot),
      .up_rank           (up_rank),
      .up_count          (up_count),
      .up_entry          (up_entry),
      .up_slot_free      (up_slot_free),
      .down_slot_free    (down_slot_free),
      .down_forward_valid(down_forward_valid),
      .down_forward_slot (down_forward_slot),
      .down_forward_id   (down_forward_id),
      .down_read_valid   (down_read_valid),
      .down_read_id      (down_read_id),
      .down_lane_valid   (down_lane_valid),
      .down_done         (down_done),
      .down_slot         (down_slot),
      .down_rank         (down_rank),
      .down_count        (down_count),
      .down_entry        (down_entry),
      .busy              (busy)
  );

  // the level turns on its own phase, whatever its offset in the engine
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= '0;
    end else if (run) begin
      phase_q <= (phase_q == slot_t'(SLOTS - 1)) ? '0 : phase_q + 1'b1;
    end
  end

  // start from reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  // The top-two result is cut loose below. A round still finds a
  // candidate, which aly_kb_level_checker asserts in simulation.
  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
    if (rst_n && run && u_level.merge_valid) begin
      assume (u_level.merge_pair.first.valid);
    end
  end

endmodule
