// K-best list assembly and output queue

module aly_kb_list
  import aly_pkg::*;
  import aly_kb_pkg::*;
#(
    parameter  int unsigned NUM_LAYERS  = LAYERS_MAX,
    parameter  int unsigned PARENTS     = K_MAX,
    parameter  int unsigned OUT_DEPTH   = 8,
    localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     run,
    input  logic                     head_write,
    input  vector_id_t               head_write_id,
    input  kb_head_t                 head_write_data,
    input  logic                     up_forward_valid,
    input  slot_t                    up_forward_slot,
    input  vector_id_t               up_forward_id,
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
  localparam int unsigned WORDS = (PARENTS + 1) / 2;
  localparam int unsigned WORD_W = $clog2(WORDS);
  // Lists wait in RAM at their vector id modulo this many. Those not yet
  // read span at most OUT_DEPTH pushed lists and two per slot in assembly.
  localparam int unsigned LIST_SLOTS = 32;
  localparam int unsigned LIST_SLOT_W = $clog2(LIST_SLOTS);
  localparam int unsigned LIST_ADDR_W = LIST_SLOT_W + WORD_W;

  typedef logic [LIST_ADDR_W-1:0] list_addr_t;
  typedef logic [WORD_W-1:0] word_t;

  // a list handed to the read side
  typedef struct packed {
    vector_id_t id;
    count_t count;
  } pushed_t;

  function automatic list_addr_t list_addr(logic [LIST_SLOT_W-1:0] list_slot, word_t word);
    return {list_slot, word};
  endfunction

  // per-slot assembly buffers, entries are in the list RAM
  vector_id_t [SLOTS-1:0][1:0] buffer_id_q;
  count_t [SLOTS-1:0][1:0] buffer_count_q;
  logic [1:0] complete_q[SLOTS];
  logic fill_ptr_q[SLOTS];
  logic read_ptr_q[SLOTS];
  logic [1:0] occupancy_q[SLOTS];
  slot_t out_slot_q;
  logic [OUT_COUNT_W-1:0] lists_q;

  logic push;
  logic pushed_room;
  logic pop;
  logic read_buffer;

  assign read_buffer = read_ptr_q[out_slot_q];
  assign push = run && complete_q[out_slot_q][read_buffer] && lists_q != OUT_COUNT_W'(OUT_DEPTH)
      && pushed_room;
  assign pop = out_valid && out_ready;

  // decode reservations and releases
  logic [SLOTS-1:0] reserve;
  logic [SLOTS-1:0] release_buffer;

  always_comb begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      reserve[slot] = up_forward_valid && up_forward_slot == slot_t'(slot);
      release_buffer[slot] = push && out_slot_q == slot_t'(slot);
    end
  end

  // track buffer occupancy and queued lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_slot_q <= '0;
      lists_q <= '0;
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        fill_ptr_q[slot]  <= 1'b1;
        read_ptr_q[slot]  <= 1'b0;
        occupancy_q[slot] <= '0;
        complete_q[slot]  <= '0;
      end
    end else begin
      if (push != pop) begin
        lists_q <= push ? lists_q + 1'b1 : lists_q - 1'b1;
      end
      if (run) begin
        if (push) begin
          out_slot_q <= (out_slot_q == slot_t'(SLOTS - 1)) ? '0 : out_slot_q + 1'b1;
        end
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          if (reserve[slot] != release_buffer[slot]) begin
            occupancy_q[slot] <= reserve[slot] ? occupancy_q[slot] + 1'b1 : occupancy_q[slot] - 1'b1;
          end
          if (reserve[slot]) begin
            fill_ptr_q[slot] <= !fill_ptr_q[slot];
          end
          if (release_buffer[slot]) begin
            read_ptr_q[slot] <= !read_ptr_q[slot];
            complete_q[slot][read_buffer] <= 1'b0;
          end
          if (up_done && up_slot == slot_t'(slot)) begin
            complete_q[slot][fill_ptr_q[slot]] <= 1'b1;
          end
        end
      end
    end
  end

  // note each buffer's vector and entry count
  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      if (run && reserve[slot]) begin
        buffer_id_q[slot][!fill_ptr_q[slot]] <= up_forward_id;
      end
      if (run && up_done && up_slot == slot_t'(slot)) begin
        buffer_count_q[slot][fill_ptr_q[slot]] <= up_rank + count_t'(up_lane_valid[0])
            + count_t'(up_lane_valid[1]);
      end
    end
  end

  // store entries in pairs, lane 0 always holds an even rank
  logic entry_write;
  list_addr_t entry_write_addr;
  logic [LIST_SLOT_W-1:0] entry_slot;

  assign entry_slot = LIST_SLOT_W'(buffer_id_q[up_slot][fill_ptr_q[up_slot]]);
  assign entry_write = run && up_lane_valid[0];
  assign entry_write_addr = list_addr(entry_slot, word_t'(up_rank >> 1));

  // hand complete lists to the read side in slot order
  logic pushed_valid;
  logic pushed_ready;
  pushed_t push_record;
  pushed_t pushed;

  assign push_record = '{
          id: buffer_id_q[out_slot_q][read_buffer],
          count: buffer_count_q[out_slot_q][read_buffer]
      };

  aly_fifo #(
      .WIDTH($bits(pushed_t)),
      .DEPTH(OUT_DEPTH)
  ) u_pushed (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (pushed_room),
      .in_data  (push_record),
      .out_valid(pushed_valid),
      .out_ready(pushed_ready),
      .out_data (pushed),
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Read a list a word per cycle into one of two output buffers. The
  // buffer that is not shown is filled while the other waits.
  logic reading_q;
  word_t read_word_q;
  word_t read_last_q;
  logic [LIST_SLOT_W-1:0] read_slot_q;
  logic read_target_q;
  logic [1:0] full_q;
  logic show_q;
  logic start;
  logic issue;
  word_t issue_word;
  logic [LIST_SLOT_W-1:0] issue_slot;
  logic issue_last;
  logic next_target;
  word_t words_minus_one;

  assign words_minus_one = word_t'(((32'(pushed.count) + 1) >> 1) - 1);
  assign next_target = !read_target_q;
  assign start = !reading_q && pushed_valid && !full_q[next_target];
  assign pushed_ready = start;
  assign issue = start || reading_q;
  assign issue_word = start ? '0 : read_word_q;
  assign issue_slot = start ? LIST_SLOT_W'(pushed.id) : read_slot_q;
  assign issue_last = start ? words_minus_one == '0 : read_word_q == read_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading_q <= 1'b0;
      read_target_q <= 1'b1;
    end else begin
      if (start) begin
        read_target_q <= next_target;
      end
      if (issue) begin
        reading_q <= !issue_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      read_slot_q <= LIST_SLOT_W'(pushed.id);
      read_last_q <= words_minus_one;
    end
    if (issue && !issue_last) begin
      read_word_q <= issue_word + 1'b1;
    end
  end

  logic [2*$bits(kb_survivor_t)-1:0] entry_word;
  kb_head_t head;

  aly_ram_1r1w #(
      .DEPTH(1 << LIST_ADDR_W),
      .WIDTH(2 * $bits(kb_survivor_t))
  ) u_entry_ram (
      .clk         (clk),
      .write_enable(entry_write),
      .write_addr  (entry_write_addr),
      .write_data  ({up_entry[1], up_entry[0]}),
      .read_enable (issue),
      .read_addr   (list_addr(issue_slot, issue_word)),
      .read_data   (entry_word)
  );

  aly_ram_1r1w #(
      .DEPTH(VECTOR_IDS),
      .WIDTH($bits(kb_head_t))
  ) u_head_ram (
      .clk         (clk),
      .write_enable(head_write),
      .write_addr  (head_write_id),
      .write_data  (head_write_data),
      .read_enable (start),
      .read_addr   (pushed.id),
      .read_data   (head)
  );

  // land the words a cycle after they were read
  logic land_q;
  logic land_first_q;
  logic land_last_q;
  logic land_target_q;
  word_t land_word_q;
  count_t land_count_q;
  layer_count_t land_layers_q;
  layer_count_t land_layers;
  kb_list_t [1:0] list_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      land_q <= 1'b0;
      full_q <= '0;
      show_q <= 1'b0;
    end else begin
      land_q <= issue;
      if (pop) begin
        full_q[show_q] <= 1'b0;
        show_q <= !show_q;
      end
      if (land_q && land_last_q) begin
        full_q[land_target_q] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      land_first_q  <= start;
      land_last_q   <= issue_last;
      land_target_q <= start ? next_target : read_target_q;
      land_word_q   <= issue_word;
    end
    if (start) begin
      land_count_q <= pushed.count;
    end
    if (land_q && land_first_q) begin
      land_layers_q <= head.layers;
    end
  end

  assign land_layers = land_first_q ? head.layers : land_layers_q;

  // reorder symbols to tree levels and zero what is not a survivor
  function automatic kb_entry_t tree_entry(kb_survivor_t survivor, layer_count_t layers);
    kb_entry_t   entry;
    int unsigned offset;
    offset = 2 * (NUM_LAYERS - 32'(layers));
    entry = '0;
    entry.valid = 1'b1;
    entry.distance = survivor.distance;
    for (int unsigned level = 0; level < LEVELS_MAX; level++) begin
      if (level < 2 * 32'(layers)) begin
        entry.sym[level] = survivor.sym[level+offset];
      end
    end
    return entry;
  endfunction

  always_ff @(posedge clk) begin
    if (land_q) begin
      kb_survivor_t [1:0] pair;
      pair = entry_word;
      if (land_first_q) begin
        list_q[land_target_q] <= '0;
        list_q[land_target_q].ctx <= head.ctx;
        if (head.seed_valid) begin
          list_q[land_target_q].entry[LIST_MAX-1].valid <= 1'b1;
          list_q[land_target_q].entry[LIST_MAX-1].distance <= head.seed_distance;
          for (int unsigned level = 0; level < LEVELS_MAX; level++) begin
            if (level < 2 * 32'(head.layers)) begin
              list_q[land_target_q].entry[LIST_MAX-1].sym[level] <= head.seed[level];
            end
          end
        end
      end
      for (int unsigned lane = 0; lane < LANES; lane++) begin
        if (2 * 32'(land_word_q) + lane < 32'(land_count_q)) begin
          list_q[land_target_q].entry[2*land_word_q+lane] <= tree_entry(pair[lane], land_layers);
        end
      end
    end
  end

  assign out_valid = full_q[show_q];
  assign out_list = list_q[show_q];

  // One spare entry takes the list that arrives while the freeze registers.
  assign freeze_next = lists_q >= OUT_COUNT_W'(OUT_DEPTH - 1);

  always_comb begin
    busy = lists_q != '0;
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      up_slot_free[slot] = occupancy_q[slot] != 2'd2;
      busy = busy || occupancy_q[slot] != '0;
    end
  end

endmodule
