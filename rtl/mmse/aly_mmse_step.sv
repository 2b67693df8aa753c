// Cholesky step

module aly_mmse_step
  import aly_pkg::*;
  import aly_mmse_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned STEP = 0
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         start,
    input  layer_count_t layers_in,
    input  chol_state_t  state_in,
    output logic         done,
    output layer_count_t layers_out,
    output chol_state_t  state_out
);

  localparam int PIVOT = STEP;

  // Cycles are counted from the root's arrival in phase 0. The sources are
  // captured one cycle earlier, the last products are formed in phase 5 and
  // the step ends in phase 6, so no register holds a group for more than the
  // group interval.
  localparam int unsigned LEAD_STAGES = RSQRT_LATENCY;
  localparam int unsigned LAST_PHASE = GROUP_INTERVAL;
  localparam int unsigned FIRST_SLOT = 2;
  localparam int unsigned LAST_SLOT = GROUP_INTERVAL - 1;

  // scaling schedule, one entry (or one half of it) per cycle
  localparam int unsigned TRAIL = NUM_LAYERS - 1 - STEP;
  localparam int unsigned ENTRIES = NUM_LAYERS - 1;
  localparam int unsigned SCALE_VALUES = 2 * ENTRIES;
  localparam int unsigned SCALE_MULTS = (ENTRIES >= 2) ? 2 : 1;
  localparam int unsigned SCALE_SLOTS = (SCALE_VALUES + SCALE_MULTS - 1) / SCALE_MULTS;
  localparam int unsigned SOURCE_DEPTH = (SCALE_VALUES > 0) ? SCALE_VALUES : 1;

  // update schedule
  localparam int unsigned OP_COUNT = op_count();
  localparam int unsigned OP_DEPTH = (OP_COUNT > 0) ? OP_COUNT : 1;

  typedef step_op_t [OP_DEPTH-1:0] op_list_t;
  typedef step_place_t [OP_DEPTH-1:0] place_list_t;

  localparam op_list_t OPS = op_list();
  localparam int unsigned LANES = lanes_needed();
  localparam int unsigned LANE_DEPTH = (LANES > 0) ? LANES : 1;
  localparam place_list_t PLACES = schedule(LANES);

  typedef logic [LAST_PHASE:0] phase_mask_t;
  typedef phase_mask_t [OP_DEPTH-1:0] phase_list_t;

  localparam phase_list_t OP_ISSUE = op_phases(1'b0);
  localparam phase_list_t OP_WRITE = op_phases(1'b1);
  localparam logic [OP_DEPTH-1:0] OP_FINAL = op_final();

  logic rsqrt_valid;
  logic [RSQRT_MANT_W-1:0] rsqrt_mant;
  logic signed [ARITH_EXP_W-1:0] rsqrt_exp;
  logic [RSQRT_IN_W-1:0] diag_clamped;

  logic pivot_start;
  logic [LEAD_STAGES-1:0] lead_q;
  logic [LAST_PHASE:1] phase_q;
  logic [LAST_PHASE:0] phase;
  logic done_q;
  layer_count_t layers_lead_q;
  layer_count_t layers_q;
  layer_count_t layers_out_q;
  layer_count_t phase_layers[LAST_PHASE+1];

  logic [SOURCE_DEPTH-1:0] source_load;
  logic [SOURCE_DEPTH-1:0] source_shift;
  logic [SCALE_MULTS-1:0] product_load;
  logic scale_load;
  chol_cplx_t [LAYERS_MAX-1:0] row_q;
  vinv_cplx_t [LAYERS_MAX-1:0] vinv_col_q;
  logic [LAYERS_MAX-1:0] row_load;
  logic inverse_load;

  logic [LANE_DEPTH-1:0] lane_load;
  lane_product_t [LANE_DEPTH-1:0][1:0] lane_product_q;

  logic [OP_DEPTH-1:0] op_issue;
  logic [OP_DEPTH-1:0] op_write;
  logic [LAYERS_MAX-1:0] carry_load;
  logic [LAYERS_MAX-1:0] out_load;

  // first phase in which a scaled entry can be read
  function automatic int entry_ready(int entry);
    return (2 * entry + 1) / int'(SCALE_MULTS) + 2;
  endfunction

  function automatic int row_ready(int row);
    return entry_ready(row - PIVOT - 1);
  endfunction

  function automatic int inv_ready(int row);
    return (row == PIVOT) ? 2 : entry_ready(int'(TRAIL) + row);
  endfunction

  function automatic int max_of(int left, int right);
    return (left > right) ? left : right;
  endfunction

  function automatic int op_ready(step_op_t op);
    case (op.kind)
      OP_DIAG: return row_ready(int'(op.row));
      OP_OFF_RE, OP_OFF_IM: return max_of(row_ready(int'(op.row)), row_ready(int'(op.col)));
      default: return max_of(inv_ready(int'(op.row)), row_ready(int'(op.col)));
    endcase
  endfunction

  // Schur updates, then inverse updates, then the new row of the inverse
  function automatic op_list_t op_list();
    op_list_t list;
    int count;
    list  = '0;
    count = 0;
    for (int i = PIVOT + 1; i < int'(NUM_LAYERS); i++) begin
      for (int j = i; j < int'(NUM_LAYERS); j++) begin
        if (j == i) begin
          list[count] = '{kind: OP_DIAG, row: LAYER_W'(i), col: LAYER_W'(j)};
          count += 1;
        end else begin
          list[count]   = '{kind: OP_OFF_RE, row: LAYER_W'(i), col: LAYER_W'(j)};
          list[count+1] = '{kind: OP_OFF_IM, row: LAYER_W'(i), col: LAYER_W'(j)};
          count += 2;
        end
      end
    end
    for (int i = 0; i < PIVOT; i++) begin
      for (int j = PIVOT + 1; j < int'(NUM_LAYERS); j++) begin
        list[count]   = '{kind: OP_NACC_RE, row: LAYER_W'(i), col: LAYER_W'(j)};
        list[count+1] = '{kind: OP_NACC_IM, row: LAYER_W'(i), col: LAYER_W'(j)};
        count += 2;
      end
    end
    for (int j = PIVOT + 1; j < int'(NUM_LAYERS); j++) begin
      list[count] = '{kind: OP_PIVOT, row: LAYER_W'(PIVOT), col: LAYER_W'(j)};
      count += 1;
    end
    return list;
  endfunction

  function automatic int unsigned op_count();
    int unsigned trail;
    trail = NUM_LAYERS - 1 - STEP;
    return trail * trail + trail + 2 * STEP * trail;
  endfunction

  // place each op in the first slot with a free lane once its operands are ready
  function automatic place_list_t schedule(int unsigned lanes);
    place_list_t places;
    op_list_t list;
    int used;
    places = '0;
    list   = op_list();
    for (int slot = FIRST_SLOT; slot <= LAST_SLOT; slot++) begin
      used = 0;
      for (int index = 0; index < int'(OP_COUNT); index++) begin
        if (!places[index].placed && op_ready(list[index]) <= slot && used < int'(lanes)) begin
          places[index] = '{placed: 1'b1, slot: STEP_SLOT_W'(slot), lane: STEP_LANE_W'(used)};
          used += 1;
        end
      end
    end
    return places;
  endfunction

  function automatic int unsigned lanes_needed();
    place_list_t places;
    int unsigned lanes;
    logic complete;
    lanes = 0;
    complete = (OP_COUNT == 0);
    while (!complete && lanes < STEP_LANE_LIMIT) begin
      lanes += 1;
      places   = schedule(lanes);
      complete = 1'b1;
      for (int index = 0; index < int'(OP_COUNT); index++) begin
        complete &= places[index].placed;
      end
    end
    return lanes;
  endfunction

  // phase in which each op issues, or in which its result is written back
  function automatic phase_list_t op_phases(logic write);
    phase_list_t masks;
    int slot;
    masks = '0;
    for (int index = 0; index < int'(OP_COUNT); index++) begin
      slot = int'(PLACES[index].slot);
      if (!write) begin
        masks[index][slot] = 1'b1;
      end else if (slot < int'(LAST_SLOT)) begin
        masks[index][slot+1] = 1'b1;
      end
    end
    return masks;
  endfunction

  function automatic logic [OP_DEPTH-1:0] op_final();
    logic [OP_DEPTH-1:0] flags;
    flags = '0;
    for (int index = 0; index < int'(OP_COUNT); index++) begin
      flags[index] = (int'(PLACES[index].slot) == int'(LAST_SLOT));
    end
    return flags;
  endfunction

  // clamp the pivot to at least one
  always_comb begin
    if (state_in.s[STEP][STEP].re < gram_t'(GRAM_ONE)) begin
      diag_clamped = GRAM_ONE;
    end else begin
      diag_clamped = RSQRT_IN_W'(state_in.s[STEP][STEP].re);
    end
  end

  // A step whose pivot is beyond the group's layers only passes the group on.
  assign pivot_start = start && (PIVOT < int'(layers_in));

  aly_rsqrt u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pivot_start),
      .in_value (diag_clamped),
      .out_valid(rsqrt_valid),
      .out_mant (rsqrt_mant),
      .out_exp  (rsqrt_exp)
  );

  // Step tokens run beside the root, so the phases keep their timing when
  // the root is not started.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lead_q  <= '0;
      phase_q <= '0;
      done_q  <= 1'b0;
    end else begin
      lead_q  <= {lead_q[LEAD_STAGES-2:0], start};
      phase_q <= {phase_q[LAST_PHASE-1:1], phase[0]};
      done_q  <= phase_q[LAST_PHASE];
    end
  end

  assign phase = {phase_q, lead_q[LEAD_STAGES-1]};
  assign scale_load = lead_q[LEAD_STAGES-2];
  assign done = done_q;

  // Keep the layer count of the group in the lead stages, of the group in
  // phases 1 to 6, and of the group at the output. The last phase of one
  // group meets phase 0 of the next.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layers_lead_q <= '0;
      layers_q      <= '0;
      layers_out_q  <= '0;
    end else begin
      if (start) begin
        layers_lead_q <= layers_in;
      end
      if (phase[0]) begin
        layers_q <= layers_lead_q;
      end
      if (phase[LAST_PHASE]) begin
        layers_out_q <= layers_q;
      end
    end
  end

  assign layers_out = layers_out_q;

  always_comb begin
    phase_layers[0] = layers_lead_q;
    for (int p = 1; p <= int'(LAST_PHASE); p++) begin
      phase_layers[p] = layers_q;
    end
  end

  // Issue and write back only the ops whose column is present. An op of an
  // absent column leaves its lane and its entry unchanged.
  always_comb begin
    op_issue = '0;
    op_write = '0;
    for (int index = 0; index < int'(OP_COUNT); index++) begin
      for (int p = 0; p <= int'(LAST_PHASE); p++) begin
        op_issue[index] |= phase[p] && OP_ISSUE[index][p] && (int'(OPS[index].col) < int'(phase_layers[p]));
        op_write[index] |= phase[p] && OP_WRITE[index][p] && (int'(OPS[index].col) < int'(phase_layers[p]));
      end
    end
  end

  // scale the pivot row and the inverse column by the root
  aly_mmse_step_scale #(
      .NUM_LAYERS  (NUM_LAYERS),
      .STEP        (STEP),
      .LAST_PHASE  (LAST_PHASE),
      .SCALE_MULTS (SCALE_MULTS),
      .SCALE_SLOTS (SCALE_SLOTS),
      .SOURCE_DEPTH(SOURCE_DEPTH)
  ) u_scale (
      .clk         (clk),
      .scale_load  (scale_load),
      .phase       (phase),
      .layers_lead (layers_lead_q),
      .layers_phase(layers_q),
      .state_in    (state_in),
      .rsqrt_mant  (rsqrt_mant),
      .rsqrt_exp   (rsqrt_exp),
      .source_load (source_load),
      .source_shift(source_shift),
      .product_load(product_load),
      .row_load    (row_load),
      .inverse_load(inverse_load),
      .row_q       (row_q),
      .vinv_col_q  (vinv_col_q)
  );

  // form the Schur and inverse products
  aly_mmse_step_lanes #(
      .STEP      (STEP),
      .OP_COUNT  (OP_COUNT),
      .OP_DEPTH  (OP_DEPTH),
      .LANES     (LANES),
      .LANE_DEPTH(LANE_DEPTH),
      .OPS       (OPS),
      .PLACES    (PLACES)
  ) u_lanes (
      .clk           (clk),
      .op_issue      (op_issue),
      .row_q         (row_q),
      .vinv_col_q    (vinv_col_q),
      .lane_load     (lane_load),
      .lane_product_q(lane_product_q)
  );

  // update the carried columns and load the output state
  aly_mmse_step_update #(
      .NUM_LAYERS(NUM_LAYERS),
      .STEP      (STEP),
      .LAST_SLOT (LAST_SLOT),
      .OP_COUNT  (OP_COUNT),
      .OP_DEPTH  (OP_DEPTH),
      .LANE_DEPTH(LANE_DEPTH),
      .OPS       (OPS),
      .PLACES    (PLACES),
      .OP_FINAL  (OP_FINAL)
  ) u_update (
      .clk           (clk),
      .phase_first   (phase[0]),
      .phase_last    (phase[LAST_PHASE]),
      .layers_lead   (layers_lead_q),
      .layers_phase  (layers_q),
      .state_in      (state_in),
      .op_write      (op_write),
      .lane_product_q(lane_product_q),
      .vinv_col_q    (vinv_col_q),
      .carry_load    (carry_load),
      .out_load      (out_load),
      .state_out     (state_out)
  );

endmodule
