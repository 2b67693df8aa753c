// Inverse DFT types and address mapping

package aly_idft_pkg;

  import aly_pkg::*;
  import aly_idft_tables_pkg::*;

  // bank organization
  localparam int unsigned LANES = 4;
  localparam int unsigned SUB_BANKS = 4;
  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_ROWS = DFTS_LOAD_MAX / SUB_BANKS;
  localparam int unsigned ROW_W = $clog2(BANK_ROWS);
  localparam int unsigned SUB_BANK_W = $clog2(SUB_BANKS);
  localparam int unsigned POINT_BITS = 2 * IDFT_W;

  // array coordinates: position = hi * lo_size + lo
  localparam int unsigned HI_W = 10;
  localparam int unsigned LO_W = 10;
  localparam int unsigned SPAN_W = 10;
  localparam int unsigned PASS_W = 3;
  localparam int unsigned POINT_W = 3;

  // datapath widths
  localparam int unsigned PEAK_W = IDFT_W - 1;
  localparam int unsigned SHIFT_W = 2;
  localparam int unsigned PROD_W = 33;
  localparam int unsigned TERM_W = 34;
  localparam int unsigned ACC_W = 37;
  localparam int unsigned RADIX_MAX = 5;
  localparam int unsigned TWIDDLE_PROD_W = IDFT_W + TWIDDLE_W - 1;
  localparam int unsigned TWIDDLE_SUM_W = TWIDDLE_PROD_W + 1;
  localparam int unsigned PHASE_W = TWIDDLE_STEP_W;

  typedef logic [HI_W-1:0] hi_t;
  typedef logic [LO_W-1:0] lo_t;
  typedef logic [ROW_W-1:0] row_t;
  typedef logic [SUB_BANK_W-1:0] sub_bank_t;
  typedef logic [PEAK_W-1:0] peak_t;
  typedef logic [SHIFT_W-1:0] shift_t;
  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic signed [TWIDDLE_W-1:0] twiddle_t;

  typedef struct packed {
    twiddle_t re;
    twiddle_t im;
  } twiddle_cplx_t;

  // one point access of a bank port
  typedef struct packed {
    logic valid;
    sub_bank_t sub_bank;
    row_t row;
  } access_t;

  // lane order of a pass, see the unit document
  typedef enum logic [1:0] {
    ORDER_HI_LOW  = 2'd0,
    ORDER_LO_FOUR = 2'd1,
    ORDER_LO_TWO  = 2'd2,
    ORDER_HI_MID  = 2'd3
  } lane_order_e;

  // Sub-bank of a position. The two low hi bits always enter with weight
  // one, so the four positions of one row sit in four sub-banks.
  function automatic sub_bank_t sub_bank_of(logic [3:0] hi, logic [1:0] lo, logic hi_odd,
                                            logic [1:0] lo_size_low, layer_t layer);
    sub_bank_t hi_weight;
    sub_bank_t lo_term;
    hi_weight = hi_odd ? 2'd1 : lo_size_low;
    lo_term   = hi_odd ? {lo[0], 1'b0} : lo[1:0];
    return hi[1:0] + sub_bank_t'(hi_weight * hi[3:2]) + lo_term + sub_bank_t'(layer);
  endfunction

  // Row of a position inside its layer's region of a sub-bank
  function automatic row_t row_of(hi_t hi, lo_t lo, logic [3:0] hi_bits, row_t layer_base);
    row_t lo_rows;
    lo_rows = row_t'(lo) << (hi_bits - 4'd2);
    return layer_base + (lo_rows | (row_t'(hi) >> 2));
  endfunction

  // bit length of a peak
  function automatic logic [4:0] bit_length(peak_t peak);
    logic [4:0] length;
    length = '0;
    for (int bit_index = 0; bit_index < PEAK_W; bit_index++) begin
      if (peak[bit_index]) begin
        length = 5'(bit_index + 1);
      end
    end
    return length;
  endfunction

  // Pass shift s = max(0, g - (17 - bitlength(peak)))
  function automatic shift_t pass_shift(peak_t peak, logic [2:0] radix);
    logic [4:0] growth;
    logic [4:0] headroom;
    growth   = (radix == 3'd2) ? 5'd2 : 5'd3;
    headroom = 5'(PEAK_W) - bit_length(peak);
    return (growth > headroom) ? shift_t'(growth - headroom) : '0;
  endfunction

  // W(q) from the turn index of a phase, with the quarter-wave table
  function automatic twiddle_cplx_t twiddle_of(phase_t phase);
    logic [TWIDDLE_TURN_W-1:0] turn;
    logic [10:0] index;
    logic [10:0] mirror;
    logic [WAVE_W-1:0] sine_table;
    logic [WAVE_W-1:0] cosine_table;
    twiddle_t sine;
    twiddle_t cosine;
    twiddle_cplx_t twiddle;
    turn = TWIDDLE_TURN_W'((phase + (phase_t'(1) << (PHASE_W - TWIDDLE_TURN_W - 1))) >> (PHASE_W - TWIDDLE_TURN_W));
    index = {1'b0, turn[9:0]};
    mirror = 11'(QUARTER_WAVE) - index;
    sine_table = QUARTER_WAVE_TABLE[index];
    cosine_table = QUARTER_WAVE_TABLE[mirror];
    sine = twiddle_t'(sine_table);
    cosine = twiddle_t'(cosine_table);
    case (turn[11:10])
      2'd0: twiddle = '{re: cosine, im: sine};
      2'd1: twiddle = '{re: -sine, im: cosine};
      2'd2: twiddle = '{re: -cosine, im: -sine};
      default: twiddle = '{re: sine, im: -cosine};
    endcase
    return twiddle;
  endfunction

  // residues of n * m for n, m below 5
  localparam logic [2:0] RESIDUE_THREE[17] = '{
      3'd0,
      3'd1,
      3'd2,
      3'd0,
      3'd1,
      3'd2,
      3'd0,
      3'd1,
      3'd2,
      3'd0,
      3'd1,
      3'd2,
      3'd0,
      3'd1,
      3'd2,
      3'd0,
      3'd1
  };
  localparam logic [2:0] RESIDUE_FIVE[17] = '{
      3'd0,
      3'd1,
      3'd2,
      3'd3,
      3'd4,
      3'd0,
      3'd1,
      3'd2,
      3'd3,
      3'd4,
      3'd0,
      3'd1,
      3'd2,
      3'd3,
      3'd4,
      3'd0,
      3'd1
  };

  // index q = (n * m) mod r of the butterfly root that point n gives output m
  function automatic logic [2:0] root_index(logic [2:0] point, logic [2:0] output_index,
                                            logic [2:0] radix);
    logic [4:0] product;
    product = 5'(point) * 5'(output_index);
    case (radix)
      3'd2: return {2'b00, product[0]};
      3'd4: return {1'b0, product[1:0]};
      3'd3: return RESIDUE_THREE[product];
      default: return RESIDUE_FIVE[product];
    endcase
  endfunction

endpackage
