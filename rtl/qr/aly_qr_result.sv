// QR group-result queue

module aly_qr_result
  import aly_pkg::*;
  import aly_qr_pkg::*;
#(
    parameter int unsigned NUM_LAYERS   = LAYERS_MAX,
    parameter int unsigned NUM_ANTENNAS = ANTENNAS_MAX,
    parameter int unsigned RESULT_DEPTH = 16
) (
    input  logic       clk,
    input  logic       rst_n,
    input  logic       in_valid,
    input  logic       in_first,
    input  qr_beat_t   in_beat,
    input  qr_meta_t   in_meta,
    output logic       head_valid,
    output qr_result_t head,
    input  logic       head_release,
    output logic       busy
);

  localparam int unsigned ANT_BEATS = NUM_ANTENNAS / BEAT_ROWS;
  localparam int unsigned BEAT_W = $clog2(ANT_BEATS + 1);
  localparam int unsigned PTR_W = $clog2(RESULT_DEPTH);
  localparam int unsigned COUNT_W = $clog2(RESULT_DEPTH + 1);

  qr_tri_t tri_q;
  qvec_cplx_t [NUM_LAYERS-1:0][NUM_ANTENNAS-1:0] q_q;
  qr_result_t assembly;
  qr_tri_t tri_next;
  logic [BEAT_W-1:0] beat_q;
  logic collecting_q;
  logic write_q;
  logic [NUM_LAYERS-1:0] present_q;
  logic [NUM_LAYERS-1:0] in_present;

  logic [PTR_W-1:0] write_ptr_q;
  logic [PTR_W-1:0] read_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic head_valid_q;
  logic read;
  logic [PTR_W-1:0] read_addr;

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(RESULT_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // sorted positions that hold a column
  always_comb begin
    for (int position = 0; position < NUM_LAYERS; position++) begin
      in_present[position] = !in_meta.hdr.marker && (layer_count_t'(position) < in_meta.layers);
    end
  end

  // gather the triangle in sorted order
  always_comb begin
    tri_next = '0;
    tri_next.hdr = in_meta.hdr;
    for (int position = 0; position < NUM_LAYERS; position++) begin
      if (in_present[position]) begin
        tri_next.perm[position] = in_meta.perm[position];
        tri_next.r_diag[position] = in_meta.r_diag[position];
        tri_next.r_diag_inv[position] = in_meta.r_diag_inv[position];
      end
    end
    for (int row = 0; row < NUM_LAYERS; row++) begin
      for (int col = row + 1; col < NUM_LAYERS; col++) begin
        if (in_present[col]) begin
          for (int layer = 0; layer < LAYERS_MAX; layer++) begin
            if (in_meta.perm[col] == layer_t'(layer)) begin
              tri_next.r_off[off_index(row, col)] = in_meta.r_row[row][layer];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_first) begin
      tri_q <= tri_next;
    end
  end

  // the unit vectors leave the last step in reverse slot order
  for (genvar position = 0; position < NUM_LAYERS; position++) begin : g_position
    for (genvar index = 0; index < ANT_BEATS; index++) begin : g_beat
      logic load;
      assign load = in_valid && (in_first ? in_present[position] && (index == 0)
          : present_q[position] && collecting_q && (beat_q == BEAT_W'(index)));
      always_ff @(posedge clk) begin
        if (load) begin
          for (int row = 0; row < BEAT_ROWS; row++) begin
            q_q[position][BEAT_ROWS*index+row].re <=
                qvec_t'(in_beat.entry[row][NUM_LAYERS-1-position].re);
            q_q[position][BEAT_ROWS*index+row].im <=
                qvec_t'(in_beat.entry[row][NUM_LAYERS-1-position].im);
          end
        end
      end
    end
  end

  // absent lanes of the build are written as zero
  always_comb begin
    assembly = '0;
    assembly.triangle = tri_q;
    for (int position = 0; position < NUM_LAYERS; position++) begin
      for (int antenna = 0; antenna < NUM_ANTENNAS; antenna++) begin
        assembly.q[position][antenna] = q_q[position][antenna];
      end
    end
  end

  // beat counter; the entry is written after the last antenna beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      collecting_q <= 1'b0;
      present_q <= '0;
      write_q <= 1'b0;
    end else begin
      write_q <= 1'b0;
      if (in_valid && in_first) begin
        present_q <= in_present;
        if (in_meta.hdr.marker || ANT_BEATS == 1) begin
          write_q <= 1'b1;
          collecting_q <= 1'b0;
        end else begin
          collecting_q <= 1'b1;
          beat_q <= BEAT_W'(1);
        end
      end else if (in_valid && collecting_q) begin
        if (beat_q == BEAT_W'(ANT_BEATS - 1)) begin
          collecting_q <= 1'b0;
          write_q <= 1'b1;
        end else begin
          beat_q <= beat_q + 1'b1;
        end
      end
    end
  end

  // queue storage
  aly_ram_1r1w #(
      .DEPTH(RESULT_DEPTH),
      .WIDTH($bits(qr_result_t))
  ) u_result_ram (
      .clk         (clk),
      .write_enable(write_q),
      .write_addr  (write_ptr_q),
      .write_data  (assembly),
      .read_enable (read),
      .read_addr   (read_addr),
      .read_data   (head)
  );

  // the RAM output register holds the head entry
  assign read = head_valid_q ? (head_release && (count_q > COUNT_W'(1))) : (count_q != '0);
  assign read_addr = head_valid_q ? next_ptr(read_ptr_q) : read_ptr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      count_q <= '0;
      head_valid_q <= 1'b0;
    end else begin
      if (write_q) begin
        write_ptr_q <= next_ptr(write_ptr_q);
      end
      if (head_valid_q && head_release) begin
        read_ptr_q <= next_ptr(read_ptr_q);
      end
      if (write_q != (head_valid_q && head_release)) begin
        count_q <= write_q ? count_q + 1'b1 : count_q - 1'b1;
      end
      if (read) begin
        head_valid_q <= 1'b1;
      end else if (head_release) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  assign head_valid = head_valid_q;
  assign busy = in_valid || collecting_q || write_q || (count_q != '0);

endmodule
