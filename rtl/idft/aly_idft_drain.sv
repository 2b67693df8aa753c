// Natural-order drain of a transformed bank

module aly_idft_drain
  import aly_pkg::*;
  import aly_idft_pkg::*;
  import aly_idft_tables_pkg::*;
#(
    parameter  int unsigned NUM_LAYERS  = LAYERS_MAX,
    parameter  int unsigned OUT_DEPTH   = 4,
    localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           start,
    input  idft_plan_t                     plan,
    input  layer_count_t                   layers,
    input  row_t         [ NUM_LAYERS-1:0] layer_base,
    input  idft_exp_t    [ NUM_LAYERS-1:0] exponent,
    input  item_hdr_t                      hdr,
    input  logic         [OUT_COUNT_W-1:0] out_count,
    output access_t      [      LANES-1:0] read_access,
    input  idft_cplx_t   [  SUB_BANKS-1:0] read_data,
    output logic                           out_push,
    output idft_item_t                     out_item,
    output logic                           active,
    output logic                           done
);

  logic active_q;
  logic [2:0] digit_q[PASSES_MAX];
  hi_t hi_q;
  lo_t lo_q;
  subcarrier_t sample_q;
  logic issue;
  logic issue_last;
  logic [2:0] inflight;

  // read stage and data stage
  logic read_valid_q;
  logic read_last_q;
  subcarrier_t read_sample_q;
  access_t [LANES-1:0] read_access_q;
  logic data_valid_q;
  logic data_last_q;
  subcarrier_t data_sample_q;
  sub_bank_t [LANES-1:0] data_sub_bank_q;

  // Keep one FIFO slot for every read in flight, so a stalled output never
  // drops a point.
  assign inflight = 3'(read_valid_q) + 3'(data_valid_q);
  assign issue = active_q && ((3'(out_count) + inflight) < 3'(OUT_DEPTH));
  assign issue_last = sample_q == subcarrier_t'(plan.size - 12'd1);

  // Step the output digits. The lowest digit that is not at its maximum
  // increments; every digit below it wraps to zero.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (start) begin
      active_q <= 1'b1;
    end else if (issue && issue_last) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      hi_q <= '0;
      lo_q <= '0;
      sample_q <= '0;
      for (int pass = 0; pass < PASSES_MAX; pass++) begin
        digit_q[pass] <= '0;
      end
    end else if (issue) begin
      logic found;
      found = 1'b0;
      sample_q <= sample_q + 1'b1;
      for (int pass = 0; pass < PASSES_MAX; pass++) begin
        if (!found && (3'(pass) < plan.passes)) begin
          if (digit_q[pass] == plan.radix[pass] - 3'd1) begin
            digit_q[pass] <= '0;
          end else begin
            found = 1'b1;
            digit_q[pass] <= digit_q[pass] + 1'b1;
            if ((plan.radix[pass] == 3'd2) || (plan.radix[pass] == 3'd4)) begin
              hi_q <= hi_q + hi_t'(plan.jump[pass]);
            end else begin
              hi_q <= '0;
              lo_q <= lo_q + lo_t'(plan.jump[pass]);
            end
          end
        end
      end
    end
  end

  // one point of every layer per cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      data_valid_q <= 1'b0;
    end else begin
      read_valid_q <= issue;
      data_valid_q <= read_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      read_last_q   <= issue_last;
      read_sample_q <= sample_q;
      for (int lane = 0; lane < LANES; lane++) begin
        read_access_q[lane].valid <= (lane < NUM_LAYERS) && (3'(lane) < layers);
        read_access_q[lane].sub_bank <= sub_bank_of(
            hi_q[3:0], lo_q[1:0], plan.hi_bits[0], plan.lo_size[1:0], layer_t'(lane)
        );
        read_access_q[lane].row <= row_of(
            hi_q, lo_q, plan.hi_bits, (lane < NUM_LAYERS) ? layer_base[lane] : '0
        );
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      read_access[lane] = read_access_q[lane];
      read_access[lane].valid = read_valid_q && read_access_q[lane].valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      data_last_q   <= read_last_q;
      data_sample_q <= read_sample_q;
      for (int lane = 0; lane < LANES; lane++) begin
        data_sub_bank_q[lane] <= read_access_q[lane].valid ? read_access_q[lane].sub_bank : '0;
      end
    end
  end

  // output item; lanes beyond the job's layers carry zero
  always_comb begin
    out_item = '0;
    out_item.hdr = hdr;
    out_item.hdr.marker = 1'b0;
    out_item.hdr.symbol_first = data_sample_q == '0;
    out_item.hdr.symbol_last = data_last_q;
    out_item.sample = data_sample_q;
    for (int lane = 0; lane < NUM_LAYERS; lane++) begin
      if (3'(lane) < layers) begin
        out_item.z[lane] = read_data[data_sub_bank_q[lane]];
        out_item.exponent[lane] = exponent[lane];
      end
    end
  end

  assign out_push = data_valid_q;
  assign active   = active_q || read_valid_q || data_valid_q;
  assign done     = data_valid_q && data_last_q;

endmodule
