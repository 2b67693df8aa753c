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

  // lane cursor: butterfly base position of one lane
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

  // what the butterfly needs after its last point: write addresses and shift
  typedef struct packed {
    hi_t [LANES-1:0] hi;
    lo_t [LANES-1:0] lo;
    hi_t hi_step;
    lo_t lo_step;
    shift_t shift;
    logic segment_last;
  } group_info_t;

  // control of one output in the write pipeline
  typedef struct packed {
    logic [LANES-1:0] lanes;
    layer_t layer;
    logic segment_end;
  } out_ctrl_t;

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
  logic serial_active_q;
  logic [POINT_W-1:0] serial_point_q;
  logic [2:0] serial_radix_q;
  logic [LANES-1:0] serial_lanes_q;
  layer_t serial_layer_q;
  group_info_t serial_info_q;
  hi_t serial_hi_offset_q;
  lo_t serial_lo_offset_q;
  logic serial_last;
  logic hold_load;
  logic g_valid_q;
  logic h_valid_q;
  logic j_valid_q;
  logic k_valid_q;
  logic m_valid_q;
  logic n_valid_q;
  out_ctrl_t g_q;
  out_ctrl_t h_q;
  out_ctrl_t j_q;
  out_ctrl_t k_q;
  out_ctrl_t m_q;
  layer_t n_layer_q;
  logic n_segment_end_q;
  hi_t [LANES-1:0] g_hi_q;
  lo_t [LANES-1:0] g_lo_q;
  access_t [LANES-1:0] h_access_q;
  access_t [LANES-1:0] j_access_q;
  access_t [LANES-1:0] k_access_q;
  access_t [LANES-1:0] m_access_q;
  peak_t [LANES-1:0] lane_magnitude;
  peak_t [LANES-1:0] n_magnitude_q;
  peak_t segment_peak;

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

  // Step every lane by four butterflies. A carry out of the lo part adds to
  // the free hi bits; the fixed bits are forced to one so the carry ripples
  // across them.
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

      // every layer is ready at the start; a segment waits for its layer's previous pass
      if (state_q == ST_SETUP) begin
        ready_q <= '1;
      end else begin
        for (int layer = 0; layer < NUM_LAYERS; layer++) begin
          if (segment_go && (layer_q == layer_t'(layer))) begin
            ready_q[layer] <= 1'b0;
          end else if (n_valid_q && n_segment_end_q && (n_layer_q == layer_t'(layer))) begin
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
      // odd pass: jump to the next block and the base of the last butterfly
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
      end else if (n_valid_q && (n_layer_q == layer_t'(layer)) && (segment_peak > peak_q[layer])) begin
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
      b_q.point <= a_q.point;
      b_q.radix <= a_q.radix;
      b_q.last  <= a_q.last;
      b_q.layer <= a_q.layer;
      b_q.lanes <= a_q.lanes;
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
      c_q.point <= b_q.point;
      c_q.radix <= b_q.radix;
      c_q.last  <= b_q.last;
      c_q.layer <= b_q.layer;
      c_q.lanes <= b_q.lanes;
      for (int lane = 0; lane < LANES; lane++) begin
        c_sub_bank_q[lane] <= b_access_q[lane].sub_bank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (c_valid_q) begin
      d_q.point <= c_q.point;
      d_q.radix <= c_q.radix;
      d_q.last  <= c_q.last;
      d_q.layer <= c_q.layer;
      d_q.lanes <= c_q.lanes;
    end
  end

  always_ff @(posedge clk) begin
    if (d_valid_q) begin
      e_q.point <= d_q.point;
      e_q.radix <= d_q.radix;
      e_q.last  <= d_q.last;
      e_q.layer <= d_q.layer;
      e_q.lanes <= d_q.lanes;
    end
  end

  always_ff @(posedge clk) begin
    if (e_valid_q) begin
      f_q.point <= e_q.point;
      f_q.radix <= e_q.radix;
      f_q.last  <= e_q.last;
      f_q.layer <= e_q.layer;
      f_q.lanes <= e_q.lanes;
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

  assign hold_load   = f_valid_q && f_q.last;
  assign serial_last = serial_active_q && (serial_point_q == serial_radix_q - 3'd1);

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
        .serial_load  (serial_active_q && serial_lanes_q[lane]),
        .serial_point (serial_point_q),
        .serial_shift (serial_info_q.shift),
        .twiddle_load (g_valid_q && g_q.lanes[lane]),
        .multiply_load(h_valid_q && h_q.lanes[lane]),
        .sum_load     (j_valid_q && j_q.lanes[lane]),
        .out_load     (k_valid_q && k_q.lanes[lane]),
        .out_point    (write_data[lane]),
        .out_magnitude(lane_magnitude[lane])
    );
  end

  // ---------------------------------------------------------------------------
  // Output serializer and write pipeline

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      serial_active_q <= 1'b0;
      g_valid_q <= 1'b0;
      h_valid_q <= 1'b0;
      j_valid_q <= 1'b0;
      k_valid_q <= 1'b0;
      m_valid_q <= 1'b0;
      n_valid_q <= 1'b0;
    end else begin
      if (hold_load) begin
        serial_active_q <= 1'b1;
      end else if (serial_last) begin
        serial_active_q <= 1'b0;
      end
      g_valid_q <= serial_active_q;
      h_valid_q <= g_valid_q;
      j_valid_q <= h_valid_q;
      k_valid_q <= j_valid_q;
      m_valid_q <= k_valid_q;
      n_valid_q <= m_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_load) begin
      serial_point_q <= '0;
      serial_radix_q <= f_q.radix;
      serial_lanes_q <= f_q.lanes;
      serial_layer_q <= f_q.layer;
      serial_info_q <= f_info_q;
      serial_hi_offset_q <= '0;
      serial_lo_offset_q <= '0;
    end else if (serial_active_q) begin
      serial_point_q <= serial_point_q + 1'b1;
      serial_hi_offset_q <= serial_hi_offset_q + serial_info_q.hi_step;
      serial_lo_offset_q <= serial_lo_offset_q + serial_info_q.lo_step;
    end
  end

  always_ff @(posedge clk) begin
    if (serial_active_q) begin
      g_q.lanes <= serial_lanes_q;
      g_q.layer <= serial_layer_q;
      g_q.segment_end <= serial_info_q.segment_last && serial_last;
      for (int lane = 0; lane < LANES; lane++) begin
        g_hi_q[lane] <= serial_info_q.hi[lane] | serial_hi_offset_q;
        g_lo_q[lane] <= serial_info_q.lo[lane] + serial_lo_offset_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (g_valid_q) begin
      h_q.lanes <= g_q.lanes;
      h_q.layer <= g_q.layer;
      h_q.segment_end <= g_q.segment_end;
      for (int lane = 0; lane < LANES; lane++) begin
        h_access_q[lane].valid <= g_q.lanes[lane];
        h_access_q[lane].sub_bank <= sub_bank_of(
            g_hi_q[lane][3:0], g_lo_q[lane][1:0], plan.hi_bits[0], plan.lo_size[1:0], g_q.layer
        );
        h_access_q[lane].row <= row_of(
            g_hi_q[lane], g_lo_q[lane], plan.hi_bits, layer_base[g_q.layer]
        );
      end
    end
  end

  always_ff @(posedge clk) begin
    if (h_valid_q) begin
      j_q.lanes <= h_q.lanes;
      j_q.layer <= h_q.layer;
      j_q.segment_end <= h_q.segment_end;
      j_access_q <= h_access_q;
    end
  end

  always_ff @(posedge clk) begin
    if (j_valid_q) begin
      k_q.lanes <= j_q.lanes;
      k_q.layer <= j_q.layer;
      k_q.segment_end <= j_q.segment_end;
      k_access_q <= j_access_q;
    end
  end

  always_ff @(posedge clk) begin
    if (k_valid_q) begin
      m_q.lanes <= k_q.lanes;
      m_q.layer <= k_q.layer;
      m_q.segment_end <= k_q.segment_end;
      m_access_q <= k_access_q;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      write_access[lane] = m_access_q[lane];
      write_access[lane].valid = m_valid_q && m_access_q[lane].valid;
    end
  end

  // largest magnitude written, folded into the layer's peak one cycle later
  always_ff @(posedge clk) begin
    if (m_valid_q) begin
      n_layer_q <= m_q.layer;
      n_segment_end_q <= m_q.segment_end;
      for (int lane = 0; lane < LANES; lane++) begin
        n_magnitude_q[lane] <= m_q.lanes[lane] ? lane_magnitude[lane] : '0;
      end
    end
  end

  always_comb begin
    segment_peak = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (n_magnitude_q[lane] > segment_peak) begin
        segment_peak = n_magnitude_q[lane];
      end
    end
  end

  assign pipe_empty = !(a_valid_q || b_valid_q || c_valid_q || d_valid_q || e_valid_q || f_valid_q
      || serial_active_q || g_valid_q || h_valid_q || j_valid_q || k_valid_q || m_valid_q || n_valid_q);

endmodule
