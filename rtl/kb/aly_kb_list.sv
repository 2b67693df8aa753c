// K-best list assembly and output FIFO

module aly_kb_list
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned PARENTS = K_MAX,
    parameter int unsigned OUT_DEPTH = 4
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     run,
    input  logic                     up_forward_valid,
    input  slot_t                    up_forward_slot,
    input  kb_work_t                 up_forward_work,
    input  logic         [      1:0] up_lane_valid,
    input  logic                     up_done,
    input  slot_t                    up_slot,
    input  rank_t                    up_rank,
    input  kb_survivor_t [      1:0] up_entry,
    output logic         [SLOTS-1:0] up_slot_free,
    output logic                     out_valid,
    input  logic                     out_ready,
    output kb_list_t                 out_list,
    output logic                     freeze_next,
    output logic                     busy
);

  localparam int unsigned LANES = 2;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned ENTRY_W = $clog2(PARENTS);

  typedef struct packed {
    ctx_t ctx;
    layer_count_t layers;
    logic seed_valid;
    sym_t seed;
    dist_t seed_distance;
  } list_head_t;

  list_head_t head_q[SLOTS][BUFFERS];
  kb_survivor_t entry_q[SLOTS][BUFFERS][PARENTS];
  logic [PARENTS-1:0] entry_valid_q[SLOTS][BUFFERS];
  logic [BUFFERS-1:0] complete_q[SLOTS];
  logic fill_ptr_q[SLOTS];
  logic read_ptr_q[SLOTS];
  logic [1:0] occupancy_q[SLOTS];
  slot_t out_slot_q;

  logic push;
  logic push_ready;
  logic read_buffer;
  kb_list_t push_list;
  logic [OUT_COUNT_W-1:0] out_count;

  assign read_buffer = read_ptr_q[out_slot_q];
  assign push = run && complete_q[out_slot_q][read_buffer] && push_ready;

  // decode reservations and releases
  logic [SLOTS-1:0] reserve;
  logic [SLOTS-1:0] release_buffer;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      reserve[slot] = up_forward_valid && up_forward_slot == slot_t'(slot);
      release_buffer[slot] = push && out_slot_q == slot_t'(slot);
    end
  end

  // track buffer occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_slot_q <= '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        fill_ptr_q[slot] <= 1'b1;
        read_ptr_q[slot] <= 1'b0;
        occupancy_q[slot] <= '0;
        complete_q[slot] <= '0;
        entry_valid_q[slot][0] <= '0;
        entry_valid_q[slot][1] <= '0;
      end
    end else if (run) begin
      if (push) begin
        out_slot_q <= (out_slot_q == slot_t'(SLOTS - 1)) ? '0 : out_slot_q + 1'b1;
      end
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (reserve[slot] != release_buffer[slot]) begin
          occupancy_q[slot] <= reserve[slot] ? occupancy_q[slot] + 1'b1 : occupancy_q[slot] - 1'b1;
        end
        if (reserve[slot]) begin
          fill_ptr_q[slot] <= !fill_ptr_q[slot];
          entry_valid_q[slot][!fill_ptr_q[slot]] <= '0;
        end
        if (release_buffer[slot]) begin
          read_ptr_q[slot] <= !read_ptr_q[slot];
          complete_q[slot][read_buffer] <= 1'b0;
        end
        if (up_slot == slot_t'(slot)) begin
          for (int unsigned lane = 0; lane < LANES; lane++) begin
            if (up_lane_valid[lane]) begin
              entry_valid_q[slot][fill_ptr_q[slot]][ENTRY_W'(up_rank+rank_t'(lane))] <= 1'b1;
            end
          end
          if (up_done) begin
            complete_q[slot][fill_ptr_q[slot]] <= 1'b1;
          end
        end
      end
    end
  end

  // store list entries
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (run && up_forward_valid && up_forward_slot == slot_t'(slot)) begin
        head_q[slot][!fill_ptr_q[slot]] <= '{
            ctx: up_forward_work.ctx,
            layers: up_forward_work.layers,
            seed_valid: up_forward_work.seed_valid,
            seed: up_forward_work.seed,
            seed_distance: up_forward_work.seed_distance
        };
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (run && up_lane_valid[lane] && up_slot == slot_t'(slot)) begin
          entry_q[slot][fill_ptr_q[slot]][ENTRY_W'(up_rank+rank_t'(lane))] <= up_entry[lane];
        end
      end
    end
  end

  // reorder to tree levels, zero invalid entries
  always_comb begin
    list_head_t  head;
    int unsigned offset;
    head = head_q[out_slot_q][read_buffer];
    offset = 2 * (NUM_LAYERS - 32'(head.layers));
    push_list = '0;
    push_list.ctx = head.ctx;
    for (int unsigned index = 0; index < PARENTS; index++) begin
      if (entry_valid_q[out_slot_q][read_buffer][index]) begin
        push_list.entry[index].valid = 1'b1;
        push_list.entry[index].distance = entry_q[out_slot_q][read_buffer][index].distance;
        for (int unsigned level = 0; level < LEVELS_MAX; level++) begin
          if (level < 2 * 32'(head.layers)) begin
            push_list.entry[index].sym[level] =
                entry_q[out_slot_q][read_buffer][index].sym[level+offset];
          end
        end
      end
    end
    if (head.seed_valid) begin
      push_list.entry[LIST_MAX-1].valid = 1'b1;
      push_list.entry[LIST_MAX-1].distance = head.seed_distance;
      for (int unsigned level = 0; level < LEVELS_MAX; level++) begin
        if (level < 2 * 32'(head.layers)) begin
          push_list.entry[LIST_MAX-1].sym[level] = head.seed[level];
        end
      end
    end
  end

  aly_fifo #(
      .WIDTH($bits(kb_list_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (push_ready),
      .in_data  (push_list),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_list),
      .count    (out_count)
  );

  // One spare entry takes the list that arrives while the freeze registers.
  assign freeze_next = out_count >= OUT_COUNT_W'(OUT_DEPTH - 1);

  always_comb begin
    busy = out_valid;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      up_slot_free[slot] = occupancy_q[slot] != 2'd2;
      busy = busy || occupancy_q[slot] != '0;
    end
  end

endmodule
