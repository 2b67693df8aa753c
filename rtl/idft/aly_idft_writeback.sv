// Output serializer and write-back of the inverse DFT engine

module aly_idft_writeback
  import aly_pkg::*;
  import aly_idft_pkg::*;
  import aly_idft_tables_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  idft_plan_t                   plan,
    input  row_t        [NUM_LAYERS-1:0] layer_base,
    // butterfly finished in the accumulators
    input  logic                         hold_load,
    input  logic        [           2:0] hold_radix,
    input  logic        [     LANES-1:0] hold_lanes,
    input  layer_t                       hold_layer,
    input  group_info_t                  hold_info,
    // lane controls
    output logic                         serial_active,
    output logic        [   POINT_W-1:0] serial_point,
    output logic        [     LANES-1:0] serial_lanes,
    output shift_t                       serial_shift,
    output logic        [     LANES-1:0] twiddle_load,
    output logic        [     LANES-1:0] multiply_load,
    output logic        [     LANES-1:0] sum_load,
    output logic        [     LANES-1:0] out_load,
    input  peak_t       [     LANES-1:0] lane_magnitude,
    // bank write and the peak of what was written
    output access_t     [     LANES-1:0] write_access,
    output logic                         fold_valid,
    output layer_t                       fold_layer,
    output logic                         fold_segment_end,
    output peak_t                        segment_peak,
    output logic                         empty
);

  // control of one output in the write pipeline
  typedef struct packed {
    logic [LANES-1:0] lanes;
    layer_t layer;
    logic segment_end;
  } out_ctrl_t;

  logic serial_active_q;
  logic [POINT_W-1:0] serial_point_q;
  logic [2:0] serial_radix_q;
  logic [LANES-1:0] serial_lanes_q;
  layer_t serial_layer_q;
  group_info_t serial_info_q;
  hi_t serial_hi_offset_q;
  lo_t serial_lo_offset_q;
  logic serial_last;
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
  peak_t [LANES-1:0] n_magnitude_q;

  assign serial_last   = serial_active_q && (serial_point_q == serial_radix_q - 3'd1);
  assign serial_active = serial_active_q;
  assign serial_point  = serial_point_q;
  assign serial_lanes  = serial_lanes_q;
  assign serial_shift  = serial_info_q.shift;

  // lane loads of the write pipeline
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      twiddle_load[lane] = g_valid_q && g_q.lanes[lane];
      multiply_load[lane] = h_valid_q && h_q.lanes[lane];
      sum_load[lane] = j_valid_q && j_q.lanes[lane];
      out_load[lane] = k_valid_q && k_q.lanes[lane];
    end
  end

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
      serial_radix_q <= hold_radix;
      serial_lanes_q <= hold_lanes;
      serial_layer_q <= hold_layer;
      serial_info_q <= hold_info;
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

  assign fold_valid = n_valid_q;
  assign fold_layer = n_layer_q;
  assign fold_segment_end = n_segment_end_q;
  assign empty = !(serial_active_q || g_valid_q || h_valid_q || j_valid_q || k_valid_q || m_valid_q
      || n_valid_q);

endmodule
