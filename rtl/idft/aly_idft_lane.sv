// Butterfly lane

module aly_idft_lane
  import aly_pkg::*;
  import aly_idft_pkg::*;
(
    input  logic                     clk,
    // point read from the bank
    input  logic                     x_load,
    input  idft_cplx_t               x_in,
    // root products of the point
    input  logic                     product_load,
    input  logic       [        2:0] product_radix,
    // butterfly terms of the point
    input  logic                     term_load,
    input  logic       [        2:0] term_radix,
    // accumulation over the r points of one butterfly
    input  logic                     acc_load,
    input  logic       [        2:0] acc_radix,
    input  logic       [POINT_W-1:0] acc_point,
    input  logic                     acc_last,
    input  phase_t                   acc_phase,
    // one output per cycle, scaled by the pass shift
    input  logic                     serial_load,
    input  logic       [POINT_W-1:0] serial_point,
    input  shift_t                   serial_shift,
    // twiddle product and rounding
    input  logic                     twiddle_load,
    input  logic                     multiply_load,
    input  logic                     sum_load,
    input  logic                     out_load,
    output idft_cplx_t               out_point,
    output peak_t                    out_magnitude
);

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [TWIDDLE_PROD_W-1:0] twiddle_prod_t;
  typedef logic signed [TWIDDLE_SUM_W-1:0] twiddle_sum_t;

  typedef struct packed {
    term_t re;
    term_t im;
  } term_cplx_t;

  typedef struct packed {
    acc_t re;
    acc_t im;
  } acc_cplx_t;

  // root constants of radix 3 and 5; radix 2 and 4 need no products
  localparam int unsigned CONSTANTS = 4;
  localparam logic [14:0] ROOT_THREE[CONSTANTS] = '{15'd16384, 15'd28378, 15'd0, 15'd0};
  localparam logic [14:0] ROOT_FIVE[CONSTANTS] = '{15'd10126, 15'd31164, 15'd26510, 15'd19261};

  idft_cplx_t x_q;
  prod_t [CONSTANTS-1:0] product_re_q;
  prod_t [CONSTANTS-1:0] product_im_q;
  prod_t scaled_re_q;
  prod_t scaled_im_q;
  term_cplx_t [RADIX_MAX-1:0] term;
  term_cplx_t [RADIX_MAX-1:0] term_q;
  acc_cplx_t [RADIX_MAX-1:0] acc_next;
  acc_cplx_t [RADIX_MAX-1:0] acc_q;
  acc_cplx_t [RADIX_MAX-1:0] hold_q;
  phase_t phase_step_q;
  phase_t phase_q;
  idft_cplx_t scaled;
  idft_cplx_t scaled_q;
  idft_cplx_t delayed_q;
  twiddle_cplx_t twiddle_q;
  twiddle_prod_t rr_q;
  twiddle_prod_t ii_q;
  twiddle_prod_t ri_q;
  twiddle_prod_t ir_q;
  twiddle_sum_t sum_re_q;
  twiddle_sum_t sum_im_q;
  idft_cplx_t out_q;

  // capture the point
  always_ff @(posedge clk) begin
    if (x_load) begin
      x_q <= x_in;
    end
  end

  // Products with the root constants; radix 2 and 4 use the scaled point only
  logic constant_load;
  assign constant_load = product_load && product_radix[0];

  always_ff @(posedge clk) begin
    if (constant_load) begin
      for (int index = 0; index < CONSTANTS; index++) begin
        if (product_radix == 3'd5) begin
          product_re_q[index] <= prod_t'(x_q.re) * prod_t'({1'b0, ROOT_FIVE[index]});
          product_im_q[index] <= prod_t'(x_q.im) * prod_t'({1'b0, ROOT_FIVE[index]});
        end else begin
          product_re_q[index] <= prod_t'(x_q.re) * prod_t'({1'b0, ROOT_THREE[index]});
          product_im_q[index] <= prod_t'(x_q.im) * prod_t'({1'b0, ROOT_THREE[index]});
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (product_load) begin
      scaled_re_q <= prod_t'(x_q.re) <<< 15;
      scaled_im_q <= prod_t'(x_q.im) <<< 15;
    end
  end

  // x times each root of the radix
  always_comb begin
    term = '0;
    term[0] = '{re: term_t'(scaled_re_q), im: term_t'(scaled_im_q)};
    case (term_radix)
      3'd2: begin
        term[1] = '{re: -term_t'(scaled_re_q), im: -term_t'(scaled_im_q)};
      end
      3'd4: begin
        term[1] = '{re: -term_t'(scaled_im_q), im: term_t'(scaled_re_q)};
        term[2] = '{re: -term_t'(scaled_re_q), im: -term_t'(scaled_im_q)};
        term[3] = '{re: term_t'(scaled_im_q), im: -term_t'(scaled_re_q)};
      end
      3'd3: begin
        term[1] = '{
            re: -term_t'(product_re_q[0]) - term_t'(product_im_q[1]),
            im: term_t'(product_re_q[1]) - term_t'(product_im_q[0])
        };
        term[2] = '{
            re: -term_t'(product_re_q[0]) + term_t'(product_im_q[1]),
            im: -term_t'(product_re_q[1]) - term_t'(product_im_q[0])
        };
      end
      default: begin
        term[1] = '{
            re: term_t'(product_re_q[0]) - term_t'(product_im_q[1]),
            im: term_t'(product_re_q[1]) + term_t'(product_im_q[0])
        };
        term[2] = '{
            re: -term_t'(product_re_q[2]) - term_t'(product_im_q[3]),
            im: term_t'(product_re_q[3]) - term_t'(product_im_q[2])
        };
        term[3] = '{
            re: -term_t'(product_re_q[2]) + term_t'(product_im_q[3]),
            im: -term_t'(product_re_q[3]) - term_t'(product_im_q[2])
        };
        term[4] = '{
            re: term_t'(product_re_q[0]) + term_t'(product_im_q[1]),
            im: -term_t'(product_re_q[1]) + term_t'(product_im_q[0])
        };
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (term_load) begin
      term_q <= term;
    end
  end

  // Accumulate y_m over the points. Point 0 has root index 0 for every
  // output, so it loads the accumulators instead of adding.
  always_comb begin
    for (int index = 0; index < RADIX_MAX; index++) begin
      logic [2:0] root;
      root = root_index(acc_point, 3'(index), acc_radix);
      if (acc_point == '0) begin
        acc_next[index] = '{re: acc_t'(term_q[0].re), im: acc_t'(term_q[0].im)};
      end else begin
        acc_next[index] = '{
            re: acc_q[index].re + acc_t'(term_q[root].re),
            im: acc_q[index].im + acc_t'(term_q[root].im)
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (acc_load && !acc_last) begin
      acc_q <= acc_next;
    end
  end

  // finished butterfly waits here while its outputs leave one per cycle
  always_ff @(posedge clk) begin
    if (acc_load && acc_last) begin
      hold_q <= acc_next;
      phase_step_q <= acc_phase;
    end
  end

  // round output m by 15 + s bits and step the twiddle phase
  always_comb begin
    acc_cplx_t selected;
    acc_t bias;
    logic [4:0] shift;
    selected = hold_q[serial_point];
    shift = 5'd15 + 5'(serial_shift);
    bias = acc_t'(1) <<< (shift - 5'd1);
    scaled.re = idft_t'((selected.re + bias) >>> shift);
    scaled.im = idft_t'((selected.im + bias) >>> shift);
  end

  always_ff @(posedge clk) begin
    if (serial_load) begin
      scaled_q <= scaled;
      phase_q  <= (serial_point == '0) ? '0 : phase_q + phase_step_q;
    end
  end

  // twiddle lookup
  always_ff @(posedge clk) begin
    if (twiddle_load) begin
      delayed_q <= scaled_q;
      twiddle_q <= twiddle_of(phase_q);
    end
  end

  // complex product
  always_ff @(posedge clk) begin
    if (multiply_load) begin
      rr_q <= twiddle_prod_t'(delayed_q.re) * twiddle_prod_t'(twiddle_q.re);
      ii_q <= twiddle_prod_t'(delayed_q.im) * twiddle_prod_t'(twiddle_q.im);
      ri_q <= twiddle_prod_t'(delayed_q.re) * twiddle_prod_t'(twiddle_q.im);
      ir_q <= twiddle_prod_t'(delayed_q.im) * twiddle_prod_t'(twiddle_q.re);
    end
  end

  always_ff @(posedge clk) begin
    if (sum_load) begin
      sum_re_q <= twiddle_sum_t'(rr_q) - twiddle_sum_t'(ii_q) + (twiddle_sum_t'(1) <<< 14);
      sum_im_q <= twiddle_sum_t'(ri_q) + twiddle_sum_t'(ir_q) + (twiddle_sum_t'(1) <<< 14);
    end
  end

  // shift down by 15 and saturate to 18 bits
  function automatic idft_t saturate(twiddle_sum_t sum);
    twiddle_sum_t shifted;
    twiddle_sum_t limit;
    shifted = sum >>> 15;
    limit   = (twiddle_sum_t'(1) <<< (IDFT_W - 1)) - 1;
    if (shifted > limit) begin
      return idft_t'(limit);
    end else if (shifted < -limit) begin
      return idft_t'(-limit);
    end
    return idft_t'(shifted);
  endfunction

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_q.re <= saturate(sum_re_q);
      out_q.im <= saturate(sum_im_q);
    end
  end

  assign out_point = out_q;

  // peak contribution of the stored point
  always_comb begin
    peak_t magnitude_re;
    peak_t magnitude_im;
    magnitude_re  = peak_t'(out_q.re[IDFT_W-1] ? -out_q.re : out_q.re);
    magnitude_im  = peak_t'(out_q.im[IDFT_W-1] ? -out_q.im : out_q.im);
    out_magnitude = (magnitude_re > magnitude_im) ? magnitude_re : magnitude_im;
  end

endmodule
