// K-best engine

module aly_kb
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned KBEST_MAX  = K_MAX,
    /* verilator lint_off UNUSEDPARAM */
    // names the engine to its bound checker
    parameter int unsigned ENGINE     = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       gate_open,
    output logic       busy,
    input  logic       disp_kb_valid,
    output logic       disp_kb_ready,
    input  kb_vector_t disp_kb_vector,
    output logic       kb_coll_valid,
    input  logic       kb_coll_ready,
    output kb_list_t   kb_coll_list
);

  localparam int unsigned LEVELS = 2 * NUM_LAYERS;
  localparam int unsigned FLIGHT_W = 8;
  localparam int unsigned OUT_DEPTH = 8;

  logic live_q;
  logic freeze_q;
  logic freeze_next;
  logic run;
  // Each level runs one phase ahead of the level above it, so a level has
  // launched a slot by the cycle the level above asks it for a store there.
  slot_t phase_q[LEVELS];
  slot_t in_slot_q;
  vector_id_t in_id_q;
  logic id_free;
  logic accept;
  logic [FLIGHT_W-1:0] in_flight_q;
  logic pop;

  // level chain, the last index is the list stage
  logic [SLOTS-1:0] slot_free[LEVELS+1];
  logic forward_valid[LEVELS+1];
  slot_t forward_slot[LEVELS+1];
  vector_id_t forward_id[LEVELS+1];
  logic read_valid[LEVELS+1];
  vector_id_t read_id[LEVELS+1];
  logic [1:0] lane_valid[LEVELS+1];
  logic done[LEVELS+1];
  slot_t emit_slot[LEVELS+1];
  rank_t emit_rank[LEVELS+1];
  count_t emit_count[LEVELS+1];
  kb_survivor_t [1:0] emit_entry[LEVELS+1];
  logic [LEVELS:0] stage_busy;
  logic root_valid;
  slot_t root_slot;
  logic row_write;
  vector_id_t row_write_id;
  kb_row_t [LEVELS-1:0] row_write_data;
  logic head_write;
  vector_id_t head_write_id;
  kb_head_t head_write_data;

  assign run = !freeze_q;
  // An id is reused only after the list of its last holder has left.
  assign id_free = in_flight_q < FLIGHT_W'(VECTOR_IDS);
  // no vector is taken before the first edge out of reset
  assign disp_kb_ready = live_q && gate_open && run && slot_free[0][in_slot_q] && id_free;
  assign accept = disp_kb_valid && disp_kb_ready;
  assign pop = kb_coll_valid && kb_coll_ready;

  // advance freeze, phase, input slot and vector id
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q   <= 1'b0;
      freeze_q <= 1'b0;
      for (int unsigned level = 0; level < LEVELS; level++) begin
        phase_q[level] <= slot_t'(level % SLOTS);
      end
      in_slot_q <= '0;
      in_id_q <= '0;
      in_flight_q <= '0;
    end else begin
      live_q   <= 1'b1;
      freeze_q <= freeze_next;
      for (int unsigned level = 0; level < LEVELS; level++) begin
        if (run) begin
          phase_q[level] <= (phase_q[level] == slot_t'(SLOTS - 1)) ? '0 : phase_q[level] + 1'b1;
        end
      end
      if (accept) begin
        in_slot_q <= (in_slot_q == slot_t'(SLOTS - 1)) ? '0 : in_slot_q + 1'b1;
        in_id_q   <= in_id_q + 1'b1;
      end
      if (accept != pop) begin
        in_flight_q <= accept ? in_flight_q + 1'b1 : in_flight_q - 1'b1;
      end
    end
  end

  aly_kb_prep #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_prep (
      .clk            (clk),
      .rst_n          (rst_n),
      .run            (run),
      .in_valid       (accept),
      .in_slot        (in_slot_q),
      .in_id          (in_id_q),
      .in_vector      (disp_kb_vector),
      .row_write      (row_write),
      .row_write_id   (row_write_id),
      .row_write_data (row_write_data),
      .head_write     (head_write),
      .head_write_id  (head_write_id),
      .head_write_data(head_write_data),
      .forward_valid  (forward_valid[0]),
      .forward_slot   (forward_slot[0]),
      .forward_id     (forward_id[0]),
      .root_read_valid(read_valid[0]),
      .root_read_id   (read_id[0]),
      .root_valid     (root_valid),
      .root_slot      (root_slot)
  );

  // feed the root to level 0 as its only parent
  assign lane_valid[0] = {1'b0, root_valid};
  assign done[0] = root_valid;
  assign emit_slot[0] = root_slot;
  assign emit_rank[0] = '0;
  assign emit_count[0] = count_t'(1);
  assign emit_entry[0] = '0;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned ROW_BITS = row_width(level);

    aly_kb_level #(
        .NUM_LAYERS   (NUM_LAYERS),
        .LEVEL        (level),
        .PARENTS      ((level == 0) ? 1 : KBEST_MAX),
        .LEVEL_STORES ((level == 0) ? STORES_FIRST : STORES),
        .EARLY_RESERVE(level != 0)
    ) u_level (
        .clk               (clk),
        .rst_n             (rst_n),
        .run               (run),
        .phase             (phase_q[level]),
        .row_write         (row_write),
        .row_write_id      (row_write_id),
        .row_write_data    (ROW_BITS'(row_write_data[level])),
        .up_reserve_valid  ((level == 0) ? accept : forward_valid[level]),
        .up_reserve_slot   ((level == 0) ? in_slot_q : forward_slot[level]),
        .up_forward_valid  (forward_valid[level]),
        .up_forward_slot   (forward_slot[level]),
        .up_forward_id     (forward_id[level]),
        .up_read_valid     (read_valid[level]),
        .up_read_id        (read_id[level]),
        .up_lane_valid     (lane_valid[level]),
        .up_done           (done[level]),
        .up_slot           (emit_slot[level]),
        .up_rank           (emit_rank[level]),
        .up_count          (emit_count[level]),
        .up_entry          (emit_entry[level]),
        .up_slot_free      (slot_free[level]),
        .down_slot_free    (slot_free[level+1]),
        .down_forward_valid(forward_valid[level+1]),
        .down_forward_slot (forward_slot[level+1]),
        .down_forward_id   (forward_id[level+1]),
        .down_read_valid   (read_valid[level+1]),
        .down_read_id      (read_id[level+1]),
        .down_lane_valid   (lane_valid[level+1]),
        .down_done         (done[level+1]),
        .down_slot         (emit_slot[level+1]),
        .down_rank         (emit_rank[level+1]),
        .down_count        (emit_count[level+1]),
        .down_entry        (emit_entry[level+1]),
        .busy              (stage_busy[level])
    );
  end

  aly_kb_list #(
      .NUM_LAYERS(NUM_LAYERS),
      .PARENTS   (KBEST_MAX),
      .OUT_DEPTH (OUT_DEPTH)
  ) u_list (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .head_write      (head_write),
      .head_write_id   (head_write_id),
      .head_write_data (head_write_data),
      .up_forward_valid(forward_valid[LEVELS]),
      .up_forward_slot (forward_slot[LEVELS]),
      .up_forward_id   (forward_id[LEVELS]),
      .up_lane_valid   (lane_valid[LEVELS]),
      .up_done         (done[LEVELS]),
      .up_slot         (emit_slot[LEVELS]),
      .up_rank         (emit_rank[LEVELS]),
      .up_entry        (emit_entry[LEVELS]),
      .up_slot_free    (slot_free[LEVELS]),
      .out_valid       (kb_coll_valid),
      .out_ready       (kb_coll_ready),
      .out_list        (kb_coll_list),
      .freeze_next     (freeze_next),
      .busy            (stage_busy[LEVELS])
  );

  assign busy = in_flight_q != '0 || |stage_busy;

endmodule
