// Inverse DFT unit checker

module aly_idft_checker
  import aly_pkg::*;
  import aly_idft_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    // state, pass, layer, point, ready, spacing and radix of the engine,
    // bank states, drops and pointers, and the drain's active and first flags
    localparam int unsigned CONTROL_BITS = 3 + PASS_W + LAYER_W + POINT_W + NUM_LAYERS + 4 + 3
        + BANKS * 3 + BANKS + 3 + 2
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic                                                  gate_open,
    input logic                                                  busy,
    input logic                                                  mmse_idft_valid,
    input logic                                                  mmse_idft_ready,
    input item_hdr_t                                             mmse_idft_hdr,
    input subcarrier_t                                           mmse_idft_subcarrier,
    input logic                                                  idft_white_valid,
    input logic                                                  idft_white_ready,
    input idft_item_t                                            idft_white_item,
    // bank use
    input logic        [       BANKS-1:0][                  2:0] bank_state,
    input logic        [       BANKS-1:0]                        bank_drop,
    input ctx_t        [       BANKS-1:0]                        bank_ctx,
    input logic                                                  fill_write,
    input logic                                                  fill_bank,
    input logic                                                  engine_active,
    input logic                                                  engine_bank,
    input logic                                                  drain_active,
    input logic                                                  drain_bank,
    input access_t     [       BANKS-1:0][            LANES-1:0] bank_read,
    input access_t     [       BANKS-1:0][            LANES-1:0] bank_write,
    input subcarrier_t                                           fill_count,
    // block floating point
    input logic                                                  segment_go,
    input layer_t                                                segment_layer,
    input shift_t                                                segment_shift,
    input idft_exp_t   [  NUM_LAYERS-1:0]                        engine_exponent,
    input logic        [       LANES-1:0]                        serial_lanes,
    input logic                                                  serial_active,
    input logic                                                  hold_load,
    input logic                                                  serial_last,
    input logic        [       LANES-1:0][ACC_W*2*RADIX_MAX-1:0] lane_hold,
    input logic        [     POINT_W-1:0]                        serial_point,
    input shift_t                                                serial_shift,
    input logic        [       LANES-1:0]                        sum_lanes,
    input logic                                                  sum_valid,
    input logic        [       LANES-1:0][    TWIDDLE_SUM_W-1:0] lane_sum_re,
    input logic        [       LANES-1:0][    TWIDDLE_SUM_W-1:0] lane_sum_im,
    // load enables for the activity count
    input logic                                                  first_accept,
    input logic                                                  data_accept,
    input logic        [  NUM_LAYERS-1:0]                        write_lane_load,
    input logic                                                  write_valid,
    input logic                                                  engine_done,
    input logic                                                  order_push,
    input logic                                                  order_pop,
    input logic                                                  out_push,
    input logic                                                  engine_setup,
    input logic                                                  pass_load,
    input logic                                                  group_end,
    input logic                                                  issue,
    input logic                                                  point_zero,
    input logic        [            11:0]                        stage_valid,
    input logic        [             4:0]                        stage_first,
    input logic        [       LANES-1:0]                        lanes_c,
    input logic        [       LANES-1:0]                        lanes_d,
    input logic                                                  radix_d_odd,
    input logic        [       LANES-1:0]                        lanes_e,
    input logic        [       LANES-1:0]                        lanes_f,
    input logic                                                  last_f,
    input logic        [       LANES-1:0]                        lanes_g,
    input logic        [       LANES-1:0]                        lanes_h,
    input logic        [       LANES-1:0]                        lanes_j,
    input logic        [       LANES-1:0]                        lanes_k,
    input logic                                                  drain_start,
    input logic                                                  drain_issue,
    input logic                                                  drain_read_valid,
    input logic        [CONTROL_BITS-1:0]                        control_state
);

  // ---------------------------------------------------------------------------
  // Handshakes

  // Only the header and index of a held item must hold. The unit ignores
  // the bias, gain and unused layer lanes.
  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      mmse_idft_valid && !mmse_idft_ready |=> mmse_idft_valid
      && $stable(
      mmse_idft_hdr
  ) && $stable(
      mmse_idft_subcarrier
  ))
  else $error("aly_idft: eq producer changed a held item");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      idft_white_valid && !idft_white_ready |=> idft_white_valid && $stable(
      idft_white_item
  ))
  else $error("aly_idft: time sample changed while stalled");

  a_gate :
  assert property (@(posedge clk) disable iff (!rst_n) !gate_open |-> !mmse_idft_ready)
  else $error("aly_idft: input ready while the gate is closed");

  a_reset :
  assert property (@(posedge clk) !rst_n |-> !mmse_idft_ready && !idft_white_valid)
  else $error("aly_idft: handshake open during reset");

  a_busy_output :
  assert property (@(posedge clk) disable iff (!rst_n) idft_white_valid |-> busy)
  else $error("aly_idft: output valid while not busy");

  a_subcarrier :
  assert property (@(posedge clk) disable iff (!rst_n)
      mmse_idft_valid && mmse_idft_ready && !mmse_idft_hdr.marker
      |-> mmse_idft_subcarrier == (mmse_idft_hdr.symbol_first ? '0 : fill_count))
  else $error("aly_idft: subcarrier %0d out of sequence", mmse_idft_subcarrier);

  // ---------------------------------------------------------------------------
  // Bank ownership and sub-bank ports

  a_fill_transform :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_write && engine_active |-> fill_bank != engine_bank)
  else $error("aly_idft: bank %0d filled while it is transformed", fill_bank);

  a_drain_transform :
  assert property (@(posedge clk) disable iff (!rst_n)
      drain_active && engine_active |-> drain_bank != engine_bank)
  else $error("aly_idft: bank %0d drained while it is transformed", drain_bank);

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    for (genvar sub_bank = 0; sub_bank < SUB_BANKS; sub_bank++) begin : g_sub_bank
      logic [2:0] reads;
      logic [2:0] writes;
      logic same_row;

      always_comb begin
        reads = '0;
        writes = '0;
        same_row = 1'b0;
        for (int lane = 0; lane < LANES; lane++) begin
          if (bank_read[bank][lane].valid && (bank_read[bank][lane].sub_bank == sub_bank_t'(sub_bank))) begin
            reads = reads + 1'b1;
            for (int other = 0; other < LANES; other++) begin
              if (bank_write[bank][other].valid
                  && (bank_write[bank][other].sub_bank == sub_bank_t'(sub_bank))
                  && (bank_write[bank][other].row == bank_read[bank][lane].row)) begin
                same_row = 1'b1;
              end
            end
          end
          if (bank_write[bank][lane].valid && (bank_write[bank][lane].sub_bank == sub_bank_t'(sub_bank))) begin
            writes = writes + 1'b1;
          end
        end
      end

      a_one_read :
      assert property (@(posedge clk) disable iff (!rst_n) reads <= 3'd1)
      else $error("aly_idft: bank %0d sub-bank %0d read by %0d lanes", bank, sub_bank, reads);

      a_one_write :
      assert property (@(posedge clk) disable iff (!rst_n) writes <= 3'd1)
      else $error("aly_idft: bank %0d sub-bank %0d written by %0d lanes", bank, sub_bank, writes);

      a_read_write_row :
      assert property (@(posedge clk) disable iff (!rst_n) !same_row)
      else $error("aly_idft: bank %0d sub-bank %0d row read and written together", bank, sub_bank);
    end

    a_free_unread :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_state[bank] == 3'd0 |-> !(|{bank_read[bank][0].valid, bank_read[bank][1].valid,
        bank_read[bank][2].valid, bank_read[bank][3].valid}))
    else $error("aly_idft: free bank %0d read", bank);
  end

  // ---------------------------------------------------------------------------
  // Abort

  localparam logic [2:0] BANK_FULL = 3'd2;
  localparam logic [2:0] BANK_XFORM = 3'd3;
  localparam logic [2:0] BANK_DONE = 3'd4;
  localparam logic [2:0] BANK_DRAIN = 3'd5;

  logic abort_accept;
  logic first_shown;
  logic [BANKS-1:0] first_shown_q;

  assign abort_accept = mmse_idft_valid && mmse_idft_ready && mmse_idft_hdr.marker
      && (mmse_idft_hdr.status == STATUS_ABORTED);
  assign first_shown = idft_white_valid && !idft_white_item.hdr.marker
      && idft_white_item.hdr.symbol_first;

  // track the t = 0 item of each draining bank at the port
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_shown_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        if (bank_state[bank] != BANK_DRAIN) begin
          first_shown_q[bank] <= 1'b0;
        end else if (first_shown && (drain_bank == 1'(bank))) begin
          first_shown_q[bank] <= 1'b1;
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_abort
    logic same_ctx;
    logic shown;

    assign same_ctx = bank_ctx[bank] == mmse_idft_hdr.ctx;
    assign shown = first_shown_q[bank] || (first_shown && (drain_bank == 1'(bank)));

    a_abort_drop :
    assert property (@(posedge clk) disable iff (!rst_n)
        abort_accept && same_ctx && ((bank_state[bank] == BANK_FULL)
        || (bank_state[bank] == BANK_XFORM) || (bank_state[bank] == BANK_DONE))
        |=> bank_drop[bank])
    else $error("aly_idft: abort left bank %0d of its context undropped", bank);

    a_abort_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
        abort_accept && same_ctx && (bank_state[bank] == BANK_DRAIN) |-> shown)
    else $error("aly_idft: abort taken while bank %0d drains before its t = 0 item", bank);

    a_drop_drain :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_state[bank] == BANK_DRAIN |-> !bank_drop[bank])
    else $error("aly_idft: dropped bank %0d drains", bank);
  end

  // ---------------------------------------------------------------------------
  // Block floating point

  a_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
      segment_go |-> {1'b0, engine_exponent[segment_layer]} + 6'(segment_shift) < 6'(1 << IDFT_EXP_W))
  else $error("aly_idft: block exponent of layer %0d overflows", segment_layer);

  // Step 3 must leave every u_m inside 18 bits and step 4 must never clip.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic signed [ACC_W-1:0] hold_re;
    logic signed [ACC_W-1:0] hold_im;
    logic signed [ACC_W-1:0] rounded_re;
    logic signed [ACC_W-1:0] rounded_im;
    logic signed [TWIDDLE_SUM_W-1:0] shifted_re;
    logic signed [TWIDDLE_SUM_W-1:0] shifted_im;
    logic [4:0] shift;

    assign shift = 5'd15 + 5'(serial_shift);
    assign hold_re = lane_hold[lane][32'(serial_point)*2*ACC_W+ACC_W+:ACC_W];
    assign hold_im = lane_hold[lane][32'(serial_point)*2*ACC_W+:ACC_W];
    assign rounded_re = (hold_re + (ACC_W'(1) <<< (shift - 5'd1))) >>> shift;
    assign rounded_im = (hold_im + (ACC_W'(1) <<< (shift - 5'd1))) >>> shift;
    assign shifted_re = $signed(lane_sum_re[lane]) >>> 15;
    assign shifted_im = $signed(lane_sum_im[lane]) >>> 15;

    a_scaled_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        serial_active && serial_lanes[lane]
        |-> (rounded_re < (1 <<< PEAK_W)) && (rounded_re > -(1 <<< PEAK_W))
        && (rounded_im < (1 <<< PEAK_W)) && (rounded_im > -(1 <<< PEAK_W)))
    else $error("aly_idft: lane %0d rounded butterfly output outside 18 bits", lane);

    a_no_saturation :
    assert property (@(posedge clk) disable iff (!rst_n)
        sum_valid && sum_lanes[lane]
        |-> (shifted_re < (1 <<< PEAK_W)) && (shifted_re > -(1 <<< PEAK_W))
        && (shifted_im < (1 <<< PEAK_W)) && (shifted_im > -(1 <<< PEAK_W)))
    else $error("aly_idft: lane %0d twiddle product saturated", lane);
  end

  a_serializer_free :
  assert property (@(posedge clk) disable iff (!rst_n) hold_load |-> !serial_active || serial_last)
  else $error("aly_idft: butterfly finished while the serializer is still busy");

  // ---------------------------------------------------------------------------
  // Marker order

  item_hdr_t marker_q[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      marker_q.delete();
    end else begin
      if (mmse_idft_valid && mmse_idft_ready && mmse_idft_hdr.marker) begin
        marker_q.push_back(mmse_idft_hdr);
      end
      if (idft_white_valid && idft_white_ready && idft_white_item.hdr.marker) begin
        if (marker_q.size() == 0) begin
          $error("aly_idft: marker out without a marker in");
        end else begin
          if (marker_q[0] != idft_white_item.hdr) begin
            $error("aly_idft: marker out of order");
          end
          void'(marker_q.pop_front());
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Activity: flop bits whose load enable is high, counted on every edge

  localparam int unsigned PLAN_BITS = $bits(aly_idft_tables_pkg::idft_plan_t);
  localparam int unsigned INFO_BITS = LANES * (HI_W + LO_W) + HI_W + LO_W + SHIFT_W + 1;
  localparam int unsigned CTRL_BITS = LANES + POINT_W + 3 + 1 + LAYER_W;
  localparam int unsigned OUT_CTRL_BITS = LANES + LAYER_W + 1;
  localparam int unsigned ACCESS_BITS = LANES * $bits(access_t);
  localparam int unsigned ITEM_BITS = $bits(idft_item_t);
  localparam int unsigned ORDER_BITS = 2 + $bits(item_hdr_t);

  // top: symbol parameters, fill counters and write stage, peaks, exponents, queues
  localparam int unsigned SYMBOL_BITS = $bits(
      item_hdr_t
  ) + PLAN_BITS + LAYER_COUNT_W + NUM_LAYERS * ROW_W;
  localparam int unsigned FILL_BITS = HI_W + LO_W;
  localparam int unsigned WRITE_BITS = 2 + HI_W + LO_W;
  localparam int unsigned WRITE_POINT_BITS = 2 * EQ_W;
  localparam int unsigned BANK_PEAK_BITS = NUM_LAYERS * PEAK_W;
  localparam int unsigned BANK_EXP_BITS = NUM_LAYERS * IDFT_EXP_W;
  localparam int unsigned QUEUE_POINTER_BITS = 7;
  // engine
  localparam int unsigned PASS_BITS = 3 + 1 + SPAN_W + 2 + HI_W + LO_W + LO_W + PHASE_W;
  localparam int unsigned LAYER_STATE_BITS = IDFT_EXP_W + PEAK_W;
  localparam int unsigned CURSOR_BITS = LANES * (1 + HI_W + 2 * LO_W);
  localparam int unsigned A_BITS = CTRL_BITS + LANES * (HI_W + LO_W);
  localparam int unsigned B_BITS = CTRL_BITS + ACCESS_BITS;
  localparam int unsigned C_BITS = CTRL_BITS + LANES * SUB_BANK_W;
  localparam int unsigned A_INFO_BITS = INFO_BITS + PHASE_W + LANES * (LO_W + SPAN_W + LO_W);
  localparam int unsigned B_INFO_BITS = INFO_BITS + PHASE_W + LANES * LO_W;
  localparam int unsigned C_INFO_BITS = INFO_BITS + 2 * LANES * PHASE_W;
  localparam int unsigned PHASE_INFO_BITS = INFO_BITS + LANES * PHASE_W;
  localparam int unsigned SERIAL_BITS = 2 * POINT_W + LANES + LAYER_W + INFO_BITS + HI_W + LO_W;
  localparam int unsigned G_BITS = OUT_CTRL_BITS + LANES * (HI_W + LO_W);
  localparam int unsigned WRITE_STAGE_BITS = OUT_CTRL_BITS + ACCESS_BITS;
  localparam int unsigned N_BITS = LAYER_W + 1 + LANES * PEAK_W;
  // one lane
  localparam int unsigned X_BITS = 2 * IDFT_W;
  localparam int unsigned CONSTANT_BITS = 2 * 4 * PROD_W;
  localparam int unsigned SCALED_BITS = 2 * PROD_W;
  localparam int unsigned TERM_BITS = RADIX_MAX * 2 * TERM_W;
  localparam int unsigned ACC_BITS = RADIX_MAX * 2 * ACC_W;
  localparam int unsigned HOLD_BITS = ACC_BITS + PHASE_W;
  localparam int unsigned SERIAL_LANE_BITS = 2 * IDFT_W + PHASE_W;
  localparam int unsigned TWIDDLE_BITS = 2 * IDFT_W + 2 * TWIDDLE_W;
  localparam int unsigned MULTIPLY_BITS = 4 * TWIDDLE_PROD_W;
  localparam int unsigned SUM_BITS = 2 * TWIDDLE_SUM_W;
  localparam int unsigned LANE_BITS = X_BITS + CONSTANT_BITS + SCALED_BITS + TERM_BITS + ACC_BITS
      + HOLD_BITS + SERIAL_LANE_BITS + TWIDDLE_BITS + MULTIPLY_BITS + SUM_BITS + X_BITS;
  // drain
  localparam int unsigned DRAIN_COUNT_BITS = 7 * 3 + HI_W + LO_W + SUBCARRIER_W;
  localparam int unsigned DRAIN_READ_BITS = 1 + SUBCARRIER_W + ACCESS_BITS;
  localparam int unsigned DRAIN_DATA_BITS = 1 + SUBCARRIER_W + LANES * SUB_BANK_W;
  // registers that load on every edge, and control state counted when it changes
  localparam int unsigned ALWAYS_BITS = 1 + 1 + 12 + 1 + 2;

  localparam int unsigned FLOP_BITS = BANKS * (SYMBOL_BITS + BANK_PEAK_BITS + BANK_EXP_BITS)
      + FILL_BITS + WRITE_BITS + NUM_LAYERS * WRITE_POINT_BITS + 4 * ORDER_BITS + 4 * ITEM_BITS + 2 * QUEUE_POINTER_BITS
      + PASS_BITS + SHIFT_W + NUM_LAYERS * LAYER_STATE_BITS + CURSOR_BITS + HI_W + LO_W
      + A_BITS + B_BITS + C_BITS + 3 * CTRL_BITS + A_INFO_BITS + B_INFO_BITS + C_INFO_BITS
      + 3 * PHASE_INFO_BITS + SERIAL_BITS + G_BITS + 4 * WRITE_STAGE_BITS + N_BITS
      + LANES * LANE_BITS + DRAIN_COUNT_BITS + DRAIN_READ_BITS + DRAIN_DATA_BITS + ALWAYS_BITS
      + CONTROL_BITS;

  function automatic longint unsigned bits_if(logic enable, int unsigned width);
    return enable ? longint'(width) : 0;
  endfunction

  function automatic longint unsigned lane_bits(logic [LANES-1:0] lanes, int unsigned width);
    return longint'($countones(lanes)) * longint'(width);
  endfunction

  logic [CONTROL_BITS-1:0] control_state_q;
  longint unsigned edge_bits;
  longint unsigned enable_bits_q;
  longint unsigned edges_q;

  // The engine and lane stage indices follow the pipeline: 0 to 5 are the
  // read stages a to f, 6 to 11 the write stages g to n.
  always_comb begin
    edge_bits = longint'(ALWAYS_BITS);
    edge_bits += bits_if(first_accept, SYMBOL_BITS);
    edge_bits += bits_if(data_accept, FILL_BITS + WRITE_BITS);
    edge_bits += longint'($countones(write_lane_load)) * longint'(WRITE_POINT_BITS);
    edge_bits += bits_if(write_valid, BANK_PEAK_BITS);
    edge_bits += bits_if(engine_done, BANK_EXP_BITS);
    edge_bits += bits_if(order_push, ORDER_BITS);
    edge_bits += bits_if(order_push || order_pop, QUEUE_POINTER_BITS);
    edge_bits += bits_if(out_push, ITEM_BITS);
    edge_bits += bits_if(out_push || (idft_white_valid && idft_white_ready), QUEUE_POINTER_BITS);
    edge_bits += bits_if(pass_load, PASS_BITS);
    edge_bits += bits_if(segment_go, SHIFT_W + LAYER_STATE_BITS);
    edge_bits += bits_if(engine_setup, NUM_LAYERS * LAYER_STATE_BITS);
    edge_bits += bits_if(stage_valid[11], PEAK_W);
    edge_bits += bits_if(segment_go || group_end, CURSOR_BITS);
    edge_bits += bits_if(segment_go || group_end || issue, HI_W + LO_W);
    edge_bits += bits_if(issue, A_BITS);
    edge_bits += bits_if(stage_valid[0], B_BITS);
    edge_bits += bits_if(stage_valid[1], C_BITS);
    edge_bits += bits_if(stage_valid[2], CTRL_BITS);
    edge_bits += bits_if(stage_valid[3], CTRL_BITS);
    edge_bits += bits_if(stage_valid[4], CTRL_BITS);
    edge_bits += bits_if(issue && point_zero, A_INFO_BITS);
    edge_bits += bits_if(stage_first[0], B_INFO_BITS);
    edge_bits += bits_if(stage_first[1], C_INFO_BITS);
    edge_bits += bits_if(stage_first[2], PHASE_INFO_BITS);
    edge_bits += bits_if(stage_first[3], PHASE_INFO_BITS);
    edge_bits += bits_if(stage_first[4], PHASE_INFO_BITS);
    edge_bits += bits_if(hold_load || serial_active, SERIAL_BITS);
    edge_bits += bits_if(serial_active, G_BITS);
    edge_bits += bits_if(stage_valid[6], WRITE_STAGE_BITS);
    edge_bits += bits_if(stage_valid[7], WRITE_STAGE_BITS);
    edge_bits += bits_if(stage_valid[8], WRITE_STAGE_BITS);
    edge_bits += bits_if(stage_valid[9], WRITE_STAGE_BITS);
    edge_bits += bits_if(stage_valid[10], N_BITS);
    edge_bits += lane_bits(stage_valid[2] ? lanes_c : '0, X_BITS);
    edge_bits += lane_bits(stage_valid[3] && radix_d_odd ? lanes_d : '0, CONSTANT_BITS);
    edge_bits += lane_bits(stage_valid[3] ? lanes_d : '0, SCALED_BITS);
    edge_bits += lane_bits(stage_valid[4] ? lanes_e : '0, TERM_BITS);
    edge_bits += lane_bits(stage_valid[5] && !last_f ? lanes_f : '0, ACC_BITS);
    edge_bits += lane_bits(stage_valid[5] && last_f ? lanes_f : '0, HOLD_BITS);
    edge_bits += lane_bits(serial_active ? serial_lanes : '0, SERIAL_LANE_BITS);
    edge_bits += lane_bits(stage_valid[6] ? lanes_g : '0, TWIDDLE_BITS);
    edge_bits += lane_bits(stage_valid[7] ? lanes_h : '0, MULTIPLY_BITS);
    edge_bits += lane_bits(stage_valid[8] ? lanes_j : '0, SUM_BITS);
    edge_bits += lane_bits(stage_valid[9] ? lanes_k : '0, X_BITS);
    edge_bits += bits_if(drain_start || drain_issue, DRAIN_COUNT_BITS);
    edge_bits += bits_if(drain_issue, DRAIN_READ_BITS);
    edge_bits += bits_if(drain_read_valid, DRAIN_DATA_BITS);
    edge_bits += longint'($countones(control_state ^ control_state_q));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      control_state_q <= '0;
      enable_bits_q <= 0;
      edges_q <= 0;
    end else begin
      control_state_q <= control_state;
      enable_bits_q <= enable_bits_q + edge_bits;
      edges_q <= edges_q + 1;
    end
  end

  final begin
    if (edges_q != 0) begin
      $display("aly_idft_checker: %0d gated edges, %0d flop bits, enable duty %0.4f", edges_q,
               FLOP_BITS, real'(enable_bits_q) / (real'(FLOP_BITS) * real'(edges_q)));
    end
  end

`ifdef ALY_ACTIVITY
  import "DPI-C" function void aly_activity_report(
    input string unit,
    input longint unsigned enable_bits,
    input longint unsigned flop_bits
  );

  final begin
    aly_activity_report("aly_idft", enable_bits_q, longint'(FLOP_BITS));
  end
`endif

endmodule
