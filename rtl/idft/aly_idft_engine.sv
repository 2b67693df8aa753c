// Transform engine of the inverse DFT

module aly_idft_engine
  import aly_pkg::*;
  import aly_idft_pkg::*;
  import aly_idft_tables_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  logic                          cancel,
    input  idft_plan_t                    plan,
    input  layer_count_t                  layers,
    input  row_t         [NUM_LAYERS-1:0] layer_base,
    input  peak_t        [NUM_LAYERS-1:0] fill_peak,
    output access_t      [     LANES-1:0] read_access,
    input  idft_cplx_t   [ SUB_BANKS-1:0] read_data,
    output access_t      [     LANES-1:0] write_access,
    output idft_cplx_t   [     LANES-1:0] write_data,
    output logic                          done,
    output idft_exp_t    [NUM_LAYERS-1:0] exponent,
    output logic                          active
);

  localparam int unsigned SINCE_W = 4;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_SETUP,
    ST_SEGMENT,
    ST_RUN,
    ST_FINISH
  } state_e;

  // butterfly base position of one lane
  typedef struct packed {
    logic valid;
    hi_t  hi;
    lo_t  lo;
    lo_t  offset;
  } cursor_t;

  // control of one point in the read pipeline
  typedef struct packed {
    logic [LANES-1:0] lanes;
    logic [POINT_W-1:0] point;
    logic [2:0] radix;
    logic last;
    layer_t layer;
  } point_ctrl_t;

  state_e state_q;
  logic [PASS_W-1:0] pass_q;
  layer_t layer_q;
  logic [2:0] radix_q;
  logic even_q;
  logic [SPAN_W-1:0] span_q;
  lane_order_e order_q;
  hi_t fixed_mask_q;
  lo_t odd_jump_q;
  lo_t odd_last_q;
  phase_t delta_q;
  logic [POINT_W-1:0] point_q;
  hi_t hi_offset_q;
  lo_t lo_offset_q;
  shift_t shift_q;
  cursor_t [LANES-1:0] cursor_q;
  cursor_t [LANES-1:0] cursor_init;
  cursor_t [LANES-1:0] cursor_step;
  logic [NUM_LAYERS-1:0] ready_q;
  peak_t [NUM_LAYERS-1:0] peak_q;
  idft_exp_t [NUM_LAYERS-1:0] exponent_q;
  logic [SINCE_W-1:0] since_q;
  logic [2:0] last_radix_q;

  hi_t span_mask;
  logic gap_ok;
  logic segment_go;
  logic issue;
  logic group_end;
  logic segment_end;
  logic last_segment;
  logic pipe_empty;
  hi_t hi_step;
  lo_t lo_step;
  shift_t segment_shift;

  // read pipeline
  logic a_valid_q;
  logic b_valid_q;
  logic c_valid_q;
  logic d_valid_q;
  logic e_valid_q;
  logic f_valid_q;
  point_ctrl_t a_q;
  point_ctrl_t b_q;
  point_ctrl_t c_q;
  point_ctrl_t d_q;
  point_ctrl_t e_q;
  point_ctrl_t f_q;
  hi_t [LANES-1:0] a_hi_q;
  lo_t [LANES-1:0] a_lo_q;
  access_t [LANES-1:0] b_access_q;
  sub_bank_t [LANES-1:0] c_sub_bank_q;
  logic [LANES-1:0][LO_W+SPAN_W-1:0] a_base_q;
  lo_t [LANES-1:0] a_offset_q;
  lo_t [LANES-1:0] b_index_q;
  phase_t a_delta_q;
  phase_t b_delta_q;
  logic [LANES-1:0][PHASE_W-1:0] c_low_q;
  logic [LANES-1:0][PHASE_W-1:0] c_high_q;
  phase_t [LANES-1:0] d_phase_q;
  phase_t [LANES-1:0] e_phase_q;
  phase_t [LANES-1:0] f_phase_q;
  group_info_t a_info_q;
  group_info_t b_info_q;
  group_info_t c_info_q;
  group_info_t d_info_q;
  group_info_t e_info_q;
  group_info_t f_info_q;
  group_info_t group_info;

  // output serializer and write pipeline
  logic hold_load;
  logic serial_active;
  logic [POINT_W-1:0] serial_point;
  logic [LANES-1:0] serial_lanes;
  shift_t serial_shift;
  logic [LANES-1:0] twiddle_load;
  logic [LANES-1:0] multiply_load;
  logic [LANES-1:0] sum_load;
  logic [LANES-1:0] out_load;
  peak_t [LANES-1:0] lane_magnitude;
  logic fold_valid;
  layer_t fold_layer;
  logic fold_segment_end;
  peak_t segment_peak;
  logic write_empty;

  // ---------------------------------------------------------------------------
  // Issue

  assign gap_ok = ({1'b0, since_q} + 5'd1) + 5'(radix_q) >= {1'b0, last_radix_q, 1'b0};
  assign segment_go = (state_q == ST_SEGMENT) && ready_q[layer_q] && gap_ok && !cancel;
  assign issue = (state_q == ST_RUN) && !cancel;
  assign group_end = issue && (point_q == radix_q - 3'd1);
  assign segment_end = group_end && !cursor_step[0].valid;
  assign last_segment = (pass_q == plan.passes - 3'd1) && (layer_q == layer_t'(layers - 3'd1));
  assign span_mask = (hi_t'(1) << span_q) - hi_t'(1);
  assign hi_step = even_q ? (hi_t'(1) << span_q) : '0;
  assign lo_step = even_q ? '0 : lo_t'(span_q);
  assign segment_shift = pass_shift(peak_q[layer_q], radix_q);

  // lane cursors at the start of a segment
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      cursor_init[lane] = '{valid: 1'b1, hi: '0, lo: '0, offset: '0};
      case (order_q)
        ORDER_HI_LOW: cursor_init[lane].hi = hi_t'(lane);
        ORDER_HI_MID: cursor_init[lane].hi = hi_t'(lane << 1);
        ORDER_LO_TWO: begin
          cursor_init[lane].hi = hi_t'(lane & 1);
          cursor_init[lane].lo = lo_t'(lane >> 1);
        end
        default: begin
          // a size with three odd positions puts lane 3 on the next hi row
          if (lo_t'(lane) >= plan.lo_size) begin
            cursor_init[lane].lo = lo_t'(lane) - plan.lo_size;
            cursor_init[lane].hi = hi_t'(4);
            cursor_init[lane].valid = plan.hi_bits > 4'd2;
          end else begin
            cursor_init[lane].lo = lo_t'(lane);
          end
        end
      endcase
    end
  end

  // Step every lane by four butterflies. A carry out of the lo part goes to
  // the free hi bits, with the fixed bits forced to one so that the carry
  // ripples across them.
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic [1:0] carry;
      logic [LO_W:0] lo_sum;
      logic [HI_W:0] hi_sum;
      cursor_step[lane] = cursor_q[lane];
      carry = '0;
      lo_sum = '0;
      if (even_q) begin
        case (order_q)
          ORDER_LO_FOUR: lo_sum = {1'b0, cursor_q[lane].lo} + (LO_W + 1)'(4);
          ORDER_LO_TWO: lo_sum = {1'b0, cursor_q[lane].lo} + (LO_W + 1)'(2);
          default: lo_sum = {1'b0, cursor_q[lane].lo} + (LO_W + 1)'(1);
        endcase
        if (lo_sum >= {1'b0, plan.lo_size}) begin
          lo_sum = lo_sum - {1'b0, plan.lo_size};
          carry  = 2'd1;
        end
        if (lo_sum >= {1'b0, plan.lo_size}) begin
          lo_sum = lo_sum - {1'b0, plan.lo_size};
          carry  = 2'd2;
        end
        cursor_step[lane].lo = lo_t'(lo_sum);
      end else begin
        if (cursor_q[lane].offset == lo_t'(span_q) - lo_t'(1)) begin
          cursor_step[lane].offset = '0;
          if (cursor_q[lane].lo == odd_last_q) begin
            cursor_step[lane].lo = '0;
            carry = 2'd1;
          end else begin
            cursor_step[lane].lo = cursor_q[lane].lo + odd_jump_q;
          end
        end else begin
          cursor_step[lane].offset = cursor_q[lane].offset + lo_t'(1);
          cursor_step[lane].lo = cursor_q[lane].lo + lo_t'(1);
        end
      end
      hi_sum = {1'b0, cursor_q[lane].hi | fixed_mask_q} + ((HI_W + 1)'(carry) << 2);
      cursor_step[lane].hi = (hi_sum[HI_W-1:0] & ~fixed_mask_q) | (cursor_q[lane].hi & fixed_mask_q);
      cursor_step[lane].valid = cursor_q[lane].valid && !hi_sum[HI_W];
    end
  end

  // issue state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      pass_q <= '0;
      layer_q <= '0;
      point_q <= '0;
      ready_q <= '0;
      since_q <= '1;
      last_radix_q <= 3'd2;
    end else begin
      case (state_q)
        ST_IDLE: begin
          if (start) begin
            state_q <= ST_SETUP;
            pass_q  <= '0;
            layer_q <= '0;
          end
        end
        ST_SETUP: state_q <= cancel ? ST_FINISH : ST_SEGMENT;
        ST_SEGMENT: begin
          if (cancel) begin
            state_q <= ST_FINISH;
          end else if (segment_go) begin
            state_q <= ST_RUN;
            point_q <= '0;
          end
        end
        ST_RUN: begin
          if (cancel) begin
            state_q <= ST_FINISH;
          end else if (segment_end) begin
            point_q <= '0;
            if (last_segment) begin
              state_q <= ST_FINISH;
            end else begin
              state_q <= ST_SEGMENT;
              if (layer_q == layer_t'(layers - 3'd1)) begin
                layer_q <= '0;
                pass_q  <= pass_q + 1'b1;
              end else begin
                layer_q <= layer_q + 1'b1;
              end
            end
          end else if (group_end) begin
            point_q <= '0;
          end else begin
            point_q <= point_q + 1'b1;
          end
        end
        default: begin
          if (pipe_empty) begin
            state_q <= ST_IDLE;
          end
        end
      endcase

      // every layer starts ready, and a segment waits for its layer's previous pass
      if (state_q == ST_SETUP) begin
        ready_q <= '1;
      end else begin
        for (int layer = 0; layer < NUM_LAYERS; layer++) begin
          if (segment_go && (layer_q == layer_t'(layer))) begin
            ready_q[layer] <= 1'b0;
          end else if (fold_valid && fold_segment_end && (fold_layer == layer_t'(layer))) begin
            ready_q[layer] <= 1'b1;
          end
        end
      end

      // group spacing for the output serializer
      if (issue && (point_q == '0)) begin
        since_q <= SINCE_W'(1);
        last_radix_q <= radix_q;
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
    end
  end

  assign done   = (state_q == ST_FINISH) && pipe_empty;
  assign active = state_q != ST_IDLE;

  // Pass parameters load at setup and whenever the segment moves to a new
  // pass. The phase step of pass p + 1 is that of pass p times r_p.
  logic pass_load;
  assign pass_load = (state_q == ST_SETUP)
      || (segment_end && !last_segment && (layer_q == layer_t'(layers - 3'd1)));

  logic [PASS_W-1:0] next_pass;
  logic [2:0] next_radix;
  logic [SPAN_W-1:0] next_span;
  logic next_even;
  assign next_pass  = (state_q == ST_SETUP) ? '0 : pass_q + 1'b1;
  assign next_radix = plan.radix[next_pass];
  assign next_span  = plan.span[next_pass];
  assign next_even  = (next_radix == 3'd2) || (next_radix == 3'd4);

  always_ff @(posedge clk) begin
    if (pass_load) begin
      radix_q <= next_radix;
      even_q  <= next_even;
      span_q  <= next_span;
      if (!next_even) begin
        order_q <= ORDER_HI_LOW;
        fixed_mask_q <= hi_t'(3) | ~((hi_t'(1) << plan.hi_bits) - hi_t'(1));
      end else if (next_span >= SPAN_W'(2)) begin
        order_q <= ORDER_HI_LOW;
        fixed_mask_q <= hi_t'(3) | (hi_t'(3) << next_span) | ~((hi_t'(1) << plan.hi_bits) - hi_t'(1));
      end else if (next_radix == 3'd2) begin
        order_q <= ORDER_HI_MID;
        fixed_mask_q <= hi_t'(7) | ~((hi_t'(1) << plan.hi_bits) - hi_t'(1));
      end else if (next_span == SPAN_W'(1)) begin
        order_q <= ORDER_LO_TWO;
        fixed_mask_q <= hi_t'(7) | ~((hi_t'(1) << plan.hi_bits) - hi_t'(1));
      end else begin
        order_q <= ORDER_LO_FOUR;
        fixed_mask_q <= hi_t'(3) | ~((hi_t'(1) << plan.hi_bits) - hi_t'(1));
      end
      // next block and last butterfly base of an odd pass
      if (next_radix == 3'd3) begin
        odd_jump_q <= lo_t'(next_span << 1) + lo_t'(1);
        odd_last_q <= plan.lo_size - lo_t'(next_span << 1) - lo_t'(1);
      end else begin
        odd_jump_q <= lo_t'(next_span << 2) + lo_t'(1);
        odd_last_q <= plan.lo_size - lo_t'(next_span << 2) - lo_t'(1);
      end
      if (state_q == ST_SETUP) begin
        delta_q <= plan.step;
      end else begin
        case (radix_q)
          3'd2: delta_q <= delta_q << 1;
          3'd3: delta_q <= (delta_q << 1) + delta_q;
          3'd4: delta_q <= delta_q << 2;
          default: delta_q <= (delta_q << 2) + delta_q;
        endcase
      end
    end
  end

  // Pass shift and exponent. The peak of the previous pass is read once
  // here and cleared for the pass that starts.
  always_ff @(posedge clk) begin
    if (segment_go) begin
      shift_q <= segment_shift;
    end
  end

  always_ff @(posedge clk) begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      if (state_q == ST_SETUP) begin
        exponent_q[layer] <= '0;
        peak_q[layer] <= fill_peak[layer];
      end else if (segment_go && (layer_q == layer_t'(layer))) begin
        exponent_q[layer] <= exponent_q[layer] + idft_exp_t'(segment_shift);
        peak_q[layer] <= '0;
      end else if (fold_valid && (fold_layer == layer_t'(layer)) && (segment_peak > peak_q[layer])) begin
        peak_q[layer] <= segment_peak;
      end
    end
  end

  assign exponent = exponent_q;

  // cursors and point offsets
  always_ff @(posedge clk) begin
    if (segment_go) begin
      cursor_q <= cursor_init;
    end else if (group_end) begin
      cursor_q <= cursor_step;
    end
  end

  always_ff @(posedge clk) begin
    if (segment_go || group_end) begin
      hi_offset_q <= '0;
      lo_offset_q <= '0;
    end else if (issue) begin
      hi_offset_q <= hi_offset_q + hi_step;
      lo_offset_q <= lo_offset_q + lo_step;
    end
  end

  // ---------------------------------------------------------------------------
  // Read pipeline: address, sub-bank and row, RAM, capture

  always_comb begin
    group_info = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      group_info.hi[lane] = cursor_q[lane].hi;
      group_info.lo[lane] = cursor_q[lane].lo;
    end
    group_info.hi_step = hi_step;
    group_info.lo_step = lo_step;
    group_info.shift = shift_q;
    group_info.segment_last = !cursor_step[0].valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      d_valid_q <= 1'b0;
      e_valid_q <= 1'b0;
      f_valid_q <= 1'b0;
    end else begin
      a_valid_q <= issue;
      b_valid_q <= a_valid_q;
      c_valid_q <= b_valid_q;
      d_valid_q <= c_valid_q;
      e_valid_q <= d_valid_q;
      f_valid_q <= e_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      a_q.point <= point_q;
      a_q.radix <= radix_q;
      a_q.last  <= point_q == radix_q - 3'd1;
      a_q.layer <= layer_q;
      for (int lane = 0; lane < LANES; lane++) begin
        a_q.lanes[lane] <= cursor_q[lane].valid;
        a_hi_q[lane] <= cursor_q[lane].hi | hi_offset_q;
        a_lo_q[lane] <= cursor_q[lane].lo + lo_offset_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q) begin
      b_q <= a_q;
      for (int lane = 0; lane < LANES; lane++) begin
        b_access_q[lane].valid <= a_q.lanes[lane];
        b_access_q[lane].sub_bank <= sub_bank_of(
            a_hi_q[lane][3:0], a_lo_q[lane][1:0], plan.hi_bits[0], plan.lo_size[1:0], a_q.layer
        );
        b_access_q[lane].row <= row_of(
            a_hi_q[lane], a_lo_q[lane], plan.hi_bits, layer_base[a_q.layer]
        );
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      read_access[lane] = b_access_q[lane];
      read_access[lane].valid = b_valid_q && b_access_q[lane].valid;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_q) begin
      c_q <= b_q;
      for (int lane = 0; lane < LANES; lane++) begin
        c_sub_bank_q[lane] <= b_access_q[lane].sub_bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid_q) begin
      d_q <= c_q;
    end
  end

  always_ff @(posedge clk) begin
    if (d_valid_q) begin
      e_q <= d_q;
    end
  end

  always_ff @(posedge clk) begin
    if (e_valid_q) begin
      f_q <= e_q;
    end
  end

  // Group information and the twiddle phase step j * delta ride with the
  // first point of each butterfly.
  always_ff @(posedge clk) begin
    if (issue && (point_q == '0)) begin
      a_info_q  <= group_info;
      a_delta_q <= delta_q;
      for (int lane = 0; lane < LANES; lane++) begin
        if (even_q) begin
          a_base_q[lane] <= (LO_W + SPAN_W)'(cursor_q[lane].hi & span_mask)
              * (LO_W + SPAN_W)'(plan.lo_size);
          a_offset_q[lane] <= cursor_q[lane].lo;
        end else begin
          a_base_q[lane]   <= '0;
          a_offset_q[lane] <= cursor_q[lane].offset;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid_q && (a_q.point == '0)) begin
      b_info_q  <= a_info_q;
      b_delta_q <= a_delta_q;
      for (int lane = 0; lane < LANES; lane++) begin
        b_index_q[lane] <= LO_W'(a_base_q[lane]) + a_offset_q[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_q && (b_q.point == '0)) begin
      c_info_q <= b_info_q;
      for (int lane = 0; lane < LANES; lane++) begin
        c_low_q[lane]  <= PHASE_W'(b_index_q[lane]) * PHASE_W'(b_delta_q[15:0]);
        c_high_q[lane] <= PHASE_W'(b_index_q[lane]) * PHASE_W'(b_delta_q[31:16]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid_q && (c_q.point == '0)) begin
      d_info_q <= c_info_q;
      for (int lane = 0; lane < LANES; lane++) begin
        d_phase_q[lane] <= c_low_q[lane] + (c_high_q[lane] << 16);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (d_valid_q && (d_q.point == '0)) begin
      e_info_q  <= d_info_q;
      e_phase_q <= d_phase_q;
    end
  end

  always_ff @(posedge clk) begin
    if (e_valid_q && (e_q.point == '0)) begin
      f_info_q  <= e_info_q;
      f_phase_q <= e_phase_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Butterfly lanes

  assign hold_load = f_valid_q && f_q.last;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    idft_cplx_t lane_point;

    assign lane_point = read_data[c_sub_bank_q[lane]];

    aly_idft_lane u_lane (
        .clk          (clk),
        .x_load       (c_valid_q && c_q.lanes[lane]),
        .x_in         (lane_point),
        .product_load (d_valid_q && d_q.lanes[lane]),
        .product_radix(d_q.radix),
        .term_load    (e_valid_q && e_q.lanes[lane]),
        .term_radix   (e_q.radix),
        .acc_load     (f_valid_q && f_q.lanes[lane]),
        .acc_radix    (f_q.radix),
        .acc_point    (f_q.point),
        .acc_last     (f_q.last),
        .acc_phase    (f_phase_q[lane]),
        .serial_load  (serial_active && serial_lanes[lane]),
        .serial_point (serial_point),
        .serial_shift (serial_shift),
        .twiddle_load (twiddle_load[lane]),
        .multiply_load(multiply_load[lane]),
        .sum_load     (sum_load[lane]),
        .out_load     (out_load[lane]),
        .out_point    (write_data[lane]),
        .out_magnitude(lane_magnitude[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Output serializer and write pipeline

  aly_idft_writeback #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_writeback (
      .clk             (clk),
      .rst_n           (rst_n),
      .plan            (plan),
      .layer_base      (layer_base),
      .hold_load       (hold_load),
      .hold_radix      (f_q.radix),
      .hold_lanes      (f_q.lanes),
      .hold_layer      (f_q.layer),
      .hold_info       (f_info_q),
      .serial_active   (serial_active),
      .serial_point    (serial_point),
      .serial_lanes    (serial_lanes),
      .serial_shift    (serial_shift),
      .twiddle_load    (twiddle_load),
      .multiply_load   (multiply_load),
      .sum_load        (sum_load),
      .out_load        (out_load),
      .lane_magnitude  (lane_magnitude),
      .write_access    (write_access),
      .fold_valid      (fold_valid),
      .fold_layer      (fold_layer),
      .fold_segment_end(fold_segment_end),
      .segment_peak    (segment_peak),
      .empty           (write_empty)
  );

  assign pipe_empty = !(a_valid_q || b_valid_q || c_valid_q || d_valid_q || e_valid_q || f_valid_q)
      && write_empty;

endmodule
