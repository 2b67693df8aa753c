// One sorted Gram-Schmidt step

module aly_qr_step
  import aly_pkg::*;
  import aly_qr_pkg::*;
#(
    parameter int unsigned STEP = 0,
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    parameter int unsigned NUM_ANTENNAS = ANTENNAS_MAX,
    localparam int unsigned BEATS = (NUM_ANTENNAS + NUM_LAYERS + BEAT_ROWS - 1) / BEAT_ROWS
) (
    input  logic     clk,
    input  logic     rst_n,
    input  logic     in_valid,
    input  logic     in_first,
    input  logic     in_last,
    input  qr_beat_t in_beat,
    input  qr_meta_t in_meta,
    output logic     out_valid,
    output logic     out_first,
    output logic     out_last,
    output qr_beat_t out_beat,
    output qr_meta_t out_meta,
    output logic     busy
);

  // working columns, column pairs and output columns of this step
  localparam int unsigned WORKING = NUM_LAYERS - STEP;
  localparam int unsigned PAIRS = (WORKING * (WORKING - 1) / 2 > 0) ? WORKING * (WORKING - 1) / 2 : 1;
  localparam int unsigned REMAIN = (WORKING > 1) ? WORKING - 1 : 1;
  localparam int unsigned ANT_BEATS = NUM_ANTENNAS / BEAT_ROWS;
  localparam int unsigned SLOT_W = (WORKING > 1) ? $clog2(WORKING) : 1;
  localparam int unsigned BEAT_W = (BEATS > 1) ? $clog2(BEATS) : 1;

  // Gram products of one row per cycle when the rows of a group fit in the
  // decomposition interval, of a whole beat otherwise
  localparam bit GRAM_SERIAL = gram_serial(BEATS);
  localparam int unsigned GRAM_ROWS = GRAM_SERIAL ? 1 : BEAT_ROWS;
  localparam int unsigned GRAM_DELAY = gram_delay(BEATS);
  localparam int unsigned QUEUE_DEPTH = GRAM_SERIAL ? BEATS : 1;
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH + 1);

  // rows wait for the scalars; sized for one beat per cycle
  localparam int unsigned ROW_DEPTH = BEATS + GRAM_DELAY + 12;
  localparam int unsigned ROW_PTR_W = $clog2(ROW_DEPTH);

  // An item waits BEATS + GRAM_DELAY + 10 cycles from its first beat to its
  // replay, and starts are at least 6 cycles apart, so 3 entries suffice in
  // both builds.
  localparam int unsigned META_DEPTH = (BEATS + GRAM_DELAY + 9) / DECOMP_INTERVAL + 1;

  localparam int unsigned XPROD_W = RSQRT_IN_W + RSQRT_MANT_W;
  localparam int unsigned GPROD_W = GRAM_W + RSQRT_MANT_W;
  localparam int unsigned INV_SHIFT_W = INV_W + 10;
  localparam logic [RSQRT_IN_W-1:0] X_MAX = '1;
  localparam tri_t DIAG_MIN = tri_t'(1 << TRI_FRAC);
  localparam inv_t INV_MAX = inv_t'(1 << INV_FRAC);

  // position of a column pair in the Gram registers
  function automatic int unsigned pair_index(int unsigned low, int unsigned high);
    return low * (2 * WORKING - low - 1) / 2 + high - low - 1;
  endfunction

  // item flags, latched on the first beat
  logic item_active_q;
  logic [WORKING-1:0] item_slot_en_q;
  logic item_marker_q;
  logic in_active;
  logic [WORKING-1:0] in_slot_en;
  logic in_marker;

  always_comb begin
    if (in_first) begin
      in_marker = in_meta.hdr.marker;
      in_active = !in_meta.hdr.marker && (layer_count_t'(STEP) < in_meta.layers);
      for (int slot = 0; slot < WORKING; slot++) begin
        in_slot_en[slot] = in_active && (layer_count_t'(STEP + slot) < in_meta.layers);
      end
    end else begin
      in_marker  = item_marker_q;
      in_active  = item_active_q;
      in_slot_en = item_slot_en_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      item_active_q  <= 1'b0;
      item_slot_en_q <= '0;
      item_marker_q  <= 1'b0;
    end else if (in_valid && in_first) begin
      item_active_q  <= in_active;
      item_slot_en_q <= in_slot_en;
      item_marker_q  <= in_marker;
    end
  end

  // Gram rows

  logic gram_valid;
  logic gram_first;
  logic gram_last;
  work_cplx_t [GRAM_ROWS-1:0][WORKING-1:0] gram_entry;
  logic [QUEUE_DEPTH-1:0] queue_load;
  logic [QUEUE_W-1:0] queue_count_q;

  // A serial step takes row 0 of the first beat at once and queues every
  // later row, so its rows run on for BEATS cycles after the last beat.
  if (GRAM_SERIAL) begin : g_serial
    work_cplx_t [QUEUE_DEPTH-1:0][WORKING-1:0] queue_q;
    logic queue_pop;
    logic [QUEUE_W-1:0] queue_tail;
    logic queue_closing_q;

    // serve the oldest queued row, or row 0 of a beat that finds none
    assign queue_pop  = queue_count_q != '0;
    assign queue_tail = queue_count_q - QUEUE_W'(queue_pop);
    assign gram_valid = in_valid || queue_pop;
    assign gram_first = in_valid && in_first;
    assign gram_last  = queue_closing_q && (queue_count_q == QUEUE_W'(1));

    for (genvar slot = 0; slot < WORKING; slot++) begin : g_serve
      assign gram_entry[0][slot] = queue_pop ? queue_q[0][slot] : in_beat.entry[0][slot];
    end

    // shift the queue and append the rows not served
    always_comb begin
      for (int entry = 0; entry < QUEUE_DEPTH; entry++) begin
        queue_load[entry] = (queue_pop && (QUEUE_W'(entry + 1) < queue_count_q))
            || (in_valid && (QUEUE_W'(entry) == queue_tail))
            || (in_valid && queue_pop && (QUEUE_W'(entry) == queue_tail + 1'b1));
      end
    end

    for (genvar entry = 0; entry < QUEUE_DEPTH; entry++) begin : g_entry
      work_cplx_t [WORKING-1:0] shifted;

      if (entry + 1 < QUEUE_DEPTH) begin : g_shift
        assign shifted = queue_q[entry+1];
      end else begin : g_end
        assign shifted = queue_q[entry];
      end

      for (genvar slot = 0; slot < WORKING; slot++) begin : g_slot
        always_ff @(posedge clk) begin
          if (queue_load[entry] && in_slot_en[slot]) begin
            if (in_valid && queue_pop && (QUEUE_W'(entry) == queue_tail)) begin
              queue_q[entry][slot] <= in_beat.entry[0][slot];
            end else if (in_valid && (QUEUE_W'(entry) == queue_tail + QUEUE_W'(queue_pop))) begin
              queue_q[entry][slot] <= in_beat.entry[BEAT_ROWS-1][slot];
            end else begin
              queue_q[entry][slot] <= shifted[slot];
            end
          end
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queue_count_q   <= '0;
        queue_closing_q <= 1'b0;
      end else if (gram_valid) begin
        queue_count_q <= queue_tail + (in_valid ? QUEUE_W'(BEAT_ROWS) - QUEUE_W'(!queue_pop) : '0);
        queue_closing_q <= in_valid ? in_last : queue_closing_q && !gram_last;
      end
    end
  end else begin : g_parallel
    assign gram_valid = in_valid;
    assign gram_first = in_valid && in_first;
    assign gram_last = in_last;
    assign queue_load = '0;
    assign queue_count_q = '0;

    for (genvar row = 0; row < GRAM_ROWS; row++) begin : g_row
      for (genvar slot = 0; slot < WORKING; slot++) begin : g_slot
        assign gram_entry[row][slot] = in_beat.entry[row][slot];
      end
    end
  end

  // Gram accumulation

  logic signed [PROD_W-1:0] norm_prod_g1[GRAM_ROWS][WORKING];
  logic signed [PROD_W-1:0] cross_re_g1[GRAM_ROWS][PAIRS];
  logic signed [PROD_W-1:0] cross_im_g1[GRAM_ROWS][PAIRS];
  logic signed [ACC_W-1:0] norm_rows_g1[WORKING];
  logic signed [ACC_W-1:0] cross_re_rows_g1[PAIRS];
  logic signed [ACC_W-1:0] cross_im_rows_g1[PAIRS];
  logic g1_valid_q;
  logic g1_first_q;
  logic g1_last_q;
  logic g1_active_q;
  logic [WORKING-1:0] g1_slot_en_q;

  logic signed [ACC_W-1:0] norm_acc_g2[WORKING];
  logic signed [ACC_W-1:0] cross_re_g2[PAIRS];
  logic signed [ACC_W-1:0] cross_im_g2[PAIRS];
  logic g2_done_q;
  logic g2_active_q;
  logic [WORKING-1:0] g2_slot_en_q;

  // form the products of one row or beat
  for (genvar row = 0; row < GRAM_ROWS; row++) begin : g_gram_row
    for (genvar slot = 0; slot < WORKING; slot++) begin : g_norm
      always_ff @(posedge clk) begin
        if (gram_valid && in_slot_en[slot]) begin
          norm_prod_g1[row][slot] <= PROD_W'(entry_square(gram_entry[row][slot].re)) +
              PROD_W'(entry_square(gram_entry[row][slot].im));
        end
      end
    end

    for (genvar low = 0; low < WORKING; low++) begin : g_low
      for (genvar high = low + 1; high < WORKING; high++) begin : g_high
        always_ff @(posedge clk) begin
          if (gram_valid && in_slot_en[high]) begin
            cross_re_g1[row][pair_index(
                low, high
            )] <= PROD_W'(gram_entry[row][low].re * gram_entry[row][high].re) +
                PROD_W'(gram_entry[row][low].im * gram_entry[row][high].im);
            cross_im_g1[row][pair_index(
                low, high
            )] <= PROD_W'(gram_entry[row][low].re * gram_entry[row][high].im) -
                PROD_W'(gram_entry[row][low].im * gram_entry[row][high].re);
          end
        end
      end
    end
  end

  if (WORKING == 1) begin : g_no_pair
    for (genvar row = 0; row < GRAM_ROWS; row++) begin : g_row
      assign cross_re_g1[row][0] = '0;
      assign cross_im_g1[row][0] = '0;
    end
    assign cross_re_g2[0] = '0;
    assign cross_im_g2[0] = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g1_valid_q <= 1'b0;
      g1_first_q <= 1'b0;
      g1_last_q <= 1'b0;
      g1_active_q <= 1'b0;
      g1_slot_en_q <= '0;
      g2_done_q <= 1'b0;
      g2_active_q <= 1'b0;
      g2_slot_en_q <= '0;
    end else begin
      g1_valid_q <= gram_valid;
      g1_first_q <= gram_first;
      g1_last_q  <= gram_valid && gram_last;
      if (gram_valid) begin
        g1_active_q  <= in_active;
        g1_slot_en_q <= in_slot_en;
      end
      g2_done_q <= g1_valid_q && g1_last_q;
      if (g1_valid_q && g1_last_q) begin
        g2_active_q  <= g1_active_q;
        g2_slot_en_q <= g1_slot_en_q;
      end
    end
  end

  // add the rows of one cycle
  always_comb begin
    for (int slot = 0; slot < WORKING; slot++) begin
      norm_rows_g1[slot] = '0;
      for (int row = 0; row < GRAM_ROWS; row++) begin
        norm_rows_g1[slot] += ACC_W'(norm_prod_g1[row][slot]);
      end
    end
    for (int pair = 0; pair < PAIRS; pair++) begin
      cross_re_rows_g1[pair] = '0;
      cross_im_rows_g1[pair] = '0;
      for (int row = 0; row < GRAM_ROWS; row++) begin
        cross_re_rows_g1[pair] += ACC_W'(cross_re_g1[row][pair]);
        cross_im_rows_g1[pair] += ACC_W'(cross_im_g1[row][pair]);
      end
    end
  end

  // accumulate over the rows of one item
  for (genvar slot = 0; slot < WORKING; slot++) begin : g_norm_acc
    always_ff @(posedge clk) begin
      if (g1_valid_q && g1_slot_en_q[slot]) begin
        norm_acc_g2[slot] <= (g1_first_q ? ACC_W'(0) : norm_acc_g2[slot]) + norm_rows_g1[slot];
      end
    end
  end

  // A pair loads only when its higher slot holds a column, because present
  // slots are contiguous from slot 0.
  for (genvar low = 0; low < WORKING; low++) begin : g_cross_low
    for (genvar high = low + 1; high < WORKING; high++) begin : g_cross_high
      localparam int unsigned Pair = pair_index(low, high);

      always_ff @(posedge clk) begin
        if (g1_valid_q && g1_slot_en_q[high]) begin
          cross_re_g2[Pair] <= (g1_first_q ? ACC_W'(0) : cross_re_g2[Pair])
              + cross_re_rows_g1[Pair];
          cross_im_g2[Pair] <= (g1_first_q ? ACC_W'(0) : cross_im_g2[Pair])
              + cross_im_rows_g1[Pair];
        end
      end
    end
  end

  // Selection

  logic [RSQRT_IN_W-1:0] norm_s1[WORKING];
  gram_cplx_t gram_s1[PAIRS];
  logic s1_done_q;
  logic s1_active_q;
  logic [WORKING-1:0] s1_slot_en_q;

  logic [RSQRT_IN_W-1:0] norm_s2;
  gram_cplx_t [REMAIN-1:0] gram_s2;
  logic [SLOT_W-1:0] pivot_s2;
  logic s2_done_q;
  logic s2_active_q;

  logic [WORKING-1:0] win;
  logic [SLOT_W-1:0] pivot;
  gram_cplx_t [REMAIN-1:0] gram_row;

  // round norms to the rsqrt input and Gram entries to 12 fraction bits
  for (genvar slot = 0; slot < WORKING; slot++) begin : g_norm_round
    logic signed [ACC_W-1:0] rounded;
    assign rounded = (norm_acc_g2[slot] + ACC_W'(1 << 5)) >>> 6;

    always_ff @(posedge clk) begin
      if (g2_done_q && g2_slot_en_q[slot]) begin
        norm_s1[slot] <= (rounded > ACC_W'(X_MAX)) ? X_MAX : RSQRT_IN_W'(rounded);
      end
    end
  end

  if (WORKING == 1) begin : g_no_gram
    assign gram_s1[0] = '0;
  end

  for (genvar low = 0; low < WORKING; low++) begin : g_gram_low
    for (genvar high = low + 1; high < WORKING; high++) begin : g_gram_high
      localparam int unsigned Pair = pair_index(low, high);

      always_ff @(posedge clk) begin
        if (g2_done_q && g2_slot_en_q[high]) begin
          gram_s1[Pair].re <= GRAM_W'((cross_re_g2[Pair] + ACC_W'(1 << 11)) >>> 12);
          gram_s1[Pair].im <= GRAM_W'((cross_im_g2[Pair] + ACC_W'(1 << 11)) >>> 12);
        end
      end
    end
  end

  // pick the smallest norm, ties to the lowest slot
  always_comb begin
    for (int slot = 0; slot < WORKING; slot++) begin
      win[slot] = s1_slot_en_q[slot];
      for (int other = 0; other < WORKING; other++) begin
        if (other < slot && s1_slot_en_q[other] && !(norm_s1[slot] < norm_s1[other])) begin
          win[slot] = 1'b0;
        end
        if (other > slot && s1_slot_en_q[other] && (norm_s1[other] < norm_s1[slot])) begin
          win[slot] = 1'b0;
        end
      end
    end
    pivot = '0;
    for (int slot = WORKING - 1; slot >= 0; slot--) begin
      if (win[slot]) begin
        pivot = SLOT_W'(slot);
      end
    end
  end

  // Gram row of the pivot against the remaining slots
  always_comb begin
    gram_row = '0;
    for (int out_slot = 0; out_slot < REMAIN; out_slot++) begin
      for (int slot = 0; slot < WORKING; slot++) begin
        if (pivot == SLOT_W'(slot)) begin
          for (int other = 0; other < WORKING; other++) begin
            if (other == ((out_slot < slot) ? out_slot : out_slot + 1)) begin
              if (slot < other) begin
                gram_row[out_slot] = gram_s1[pair_index(slot, other)];
              end else if (other < slot) begin
                gram_row[out_slot].re = gram_s1[pair_index(other, slot)].re;
                gram_row[out_slot].im = -gram_s1[pair_index(other, slot)].im;
              end
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_done_q <= 1'b0;
      s1_active_q <= 1'b0;
      s1_slot_en_q <= '0;
      s2_done_q <= 1'b0;
      s2_active_q <= 1'b0;
    end else begin
      s1_done_q <= g2_done_q;
      if (g2_done_q) begin
        s1_active_q  <= g2_active_q;
        s1_slot_en_q <= g2_slot_en_q;
      end
      s2_done_q <= s1_done_q;
      if (s1_done_q) begin
        s2_active_q <= s1_active_q;
      end
    end
  end

  // The pivot registers are read again when the rsqrt returns, 5 cycles on.
  // Starts are at least 6 cycles apart, so the next pivot cannot overwrite them first.
  always_ff @(posedge clk) begin
    if (s1_done_q && s1_active_q) begin
      pivot_s2 <= pivot;
      norm_s2  <= norm_s1[pivot];
      gram_s2  <= gram_row;
    end
  end

  // Reciprocal square root of the pivot norm

  logic rsqrt_out_valid;
  logic [RSQRT_MANT_W-1:0] rsqrt_mant;
  logic signed [ARITH_EXP_W-1:0] rsqrt_exp;
  logic [RSQRT_LATENCY-1:0] wait_done_q;
  logic [RSQRT_LATENCY-1:0] wait_active_q;

  aly_rsqrt u_rsqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (s2_done_q && s2_active_q),
      .in_value (norm_s2),
      .out_valid(rsqrt_out_valid),
      .out_mant (rsqrt_mant),
      .out_exp  (rsqrt_exp)
  );

  // carry markers and idle steps past the rsqrt
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_done_q   <= '0;
      wait_active_q <= '0;
    end else begin
      wait_done_q   <= {wait_done_q[RSQRT_LATENCY-2:0], s2_done_q};
      wait_active_q <= {wait_active_q[RSQRT_LATENCY-2:0], s2_done_q && s2_active_q};
    end
  end

  // Scalars of the step

  logic signed [XPROD_W-1:0] diag_prod_p1;
  logic signed [GPROD_W-1:0] proj_re_p1[REMAIN];
  logic signed [GPROD_W-1:0] proj_im_p1[REMAIN];
  logic [RSQRT_MANT_W-1:0] mant_p1;
  logic [4:0] exp_p1;
  inv_t inv_p1;
  logic [SLOT_W-1:0] pivot_p1;
  logic p1_done_q;
  logic p1_active_q;

  tri_t diag_p2;
  proj_cplx_t [REMAIN-1:0] proj_p2;
  logic [RSQRT_MANT_W-1:0] mant_p2;
  logic [4:0] exp_p2;
  inv_t inv_p2;
  logic [SLOT_W-1:0] pivot_p2;
  logic p2_done_q;
  logic p2_active_q;

  logic [4:0] rsqrt_shift;
  logic [INV_SHIFT_W-1:0] inv_rounded;

  assign rsqrt_shift = 5'(rsqrt_exp);
  assign inv_rounded = INV_SHIFT_W'((INV_SHIFT_W'(rsqrt_mant) << 10)
      + ((rsqrt_shift == 0) ? '0 : INV_SHIFT_W'(1) << (rsqrt_shift - 1)) >> rsqrt_shift);

  // multiply by the rsqrt mantissa
  always_ff @(posedge clk) begin
    if (rsqrt_out_valid) begin
      diag_prod_p1 <= XPROD_W'({1'b0, norm_s2}) * XPROD_W'({1'b0, rsqrt_mant});
      for (int out_slot = 0; out_slot < REMAIN; out_slot++) begin
        proj_re_p1[out_slot] <= GPROD_W'(gram_s2[out_slot].re) * GPROD_W'({1'b0, rsqrt_mant});
        proj_im_p1[out_slot] <= GPROD_W'(gram_s2[out_slot].im) * GPROD_W'({1'b0, rsqrt_mant});
      end
      mant_p1  <= rsqrt_mant;
      exp_p1   <= rsqrt_shift;
      inv_p1   <= (inv_rounded > INV_SHIFT_W'(INV_MAX)) ? INV_MAX : inv_t'(inv_rounded);
      pivot_p1 <= pivot_s2;
    end
  end

  // round the diagonal and the projections
  wide_t diag_rounded;
  assign diag_rounded = saturate(round_shift(wide_t'(diag_prod_p1), 16 + 32'(exp_p1)), TRI_W);

  always_ff @(posedge clk) begin
    if (p1_done_q && p1_active_q) begin
      diag_p2 <= (diag_rounded < wide_t'(DIAG_MIN)) ? DIAG_MIN : tri_t'(diag_rounded);
      for (int out_slot = 0; out_slot < REMAIN; out_slot++) begin
        proj_p2[out_slot].re <= proj_t'(saturate(
            round_shift(wide_t'(proj_re_p1[out_slot]), 7 + 32'(exp_p1)), PROJ_W
        ));
        proj_p2[out_slot].im <= proj_t'(saturate(
            round_shift(wide_t'(proj_im_p1[out_slot]), 7 + 32'(exp_p1)), PROJ_W
        ));
      end
      mant_p2  <= mant_p1;
      exp_p2   <= exp_p1;
      inv_p2   <= inv_p1;
      pivot_p2 <= pivot_p1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_done_q   <= 1'b0;
      p1_active_q <= 1'b0;
      p2_done_q   <= 1'b0;
      p2_active_q <= 1'b0;
    end else begin
      p1_done_q <= wait_done_q[RSQRT_LATENCY-1];
      if (wait_done_q[RSQRT_LATENCY-1]) begin
        p1_active_q <= wait_active_q[RSQRT_LATENCY-1];
      end
      p2_done_q <= p1_done_q;
      if (p1_done_q) begin
        p2_active_q <= p1_active_q;
      end
    end
  end

  // Per-item state

  // The meta FIFO holds the tag, the layers of the working slots and the
  // results of the earlier steps only. The results of this and later steps
  // are zero until they are produced, so they are not stored.
  typedef struct packed {
    item_hdr_t hdr;
    layer_count_t layers;
  } meta_tag_t;

  typedef struct packed {
    logic [LAYER_W-1:0] perm;
    tri_t r_diag;
    inv_t r_diag_inv;
  } meta_pos_t;

  typedef tri_cplx_t [NUM_LAYERS-1:0] meta_row_t;

  localparam int unsigned META_TAG_W = $bits(meta_tag_t);
  localparam int unsigned META_RESULT_W = $bits(meta_pos_t) + $bits(meta_row_t);
  localparam int unsigned EARLIER_W = STEP * META_RESULT_W;
  localparam int unsigned HELD_W = META_TAG_W + WORKING * LAYER_W + EARLIER_W;
  localparam int unsigned OUT_SLOTS = WORKING - 1;
  localparam int unsigned NEW_ROW_W = (WORKING > 1) ? $bits(meta_row_t) : 0;
  localparam int unsigned OUT_W = META_TAG_W + OUT_SLOTS * LAYER_W + $bits(
      meta_pos_t
  ) + NEW_ROW_W + EARLIER_W;

  logic meta_out_valid;
  logic [HELD_W-1:0] held_in;
  logic [HELD_W-1:0] held_head;
  meta_tag_t head_tag;
  logic [WORKING-1:0][LAYER_W-1:0] head_slot_layer;
  meta_pos_t pos_next;
  logic [OUT_W-1:0] held_next;
  logic [OUT_W-1:0] out_held_q;
  meta_tag_t out_tag;
  logic [LAYERS_MAX-1:0][LAYER_W-1:0] out_slot_layer;
  meta_pos_t [LAYERS_MAX-1:0] out_pos;
  meta_row_t [LAYERS_MAX-2:0] out_row;

  // pack the fields this step needs
  assign held_in[HELD_W-1-:META_TAG_W] = {in_meta.hdr, in_meta.layers};
  for (genvar slot = 0; slot < WORKING; slot++) begin : g_held_slot
    assign held_in[EARLIER_W+slot*LAYER_W+:LAYER_W] = in_meta.slot_layer[slot];
  end
  for (genvar position = 0; position < STEP; position++) begin : g_held_position
    assign held_in[position*META_RESULT_W+:META_RESULT_W] = {
      in_meta.perm[position],
      in_meta.r_diag[position],
      in_meta.r_diag_inv[position],
      in_meta.r_row[position][NUM_LAYERS-1:0]
    };
  end

  aly_fifo #(
      .WIDTH(HELD_W),
      .DEPTH(META_DEPTH)
  ) u_meta_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid && in_first),
      .in_ready (),
      .in_data  (held_in),
      .out_valid(meta_out_valid),
      .out_ready(p2_done_q),
      .out_data (held_head),
      .count    ()
  );

  assign head_tag = held_head[HELD_W-1-:META_TAG_W];
  assign head_slot_layer = held_head[EARLIER_W+:WORKING*LAYER_W];

  // record the pivot column
  always_comb begin
    pos_next = '0;
    if (p2_active_q) begin
      for (int slot = 0; slot < WORKING; slot++) begin
        if (pivot_p2 == SLOT_W'(slot)) begin
          pos_next.perm = head_slot_layer[slot];
        end
      end
      pos_next.r_diag = diag_p2;
      pos_next.r_diag_inv = inv_p2;
    end
  end

  // close the gap in the slot layers and record the row of R
  if (WORKING > 1) begin : g_next_row
    logic [OUT_SLOTS-1:0][LAYER_W-1:0] slot_layer_next;
    meta_row_t row_next;

    always_comb begin
      slot_layer_next = head_slot_layer[OUT_SLOTS-1:0];
      row_next = '0;
      if (p2_active_q) begin
        for (int out_slot = 0; out_slot < OUT_SLOTS; out_slot++) begin
          for (int slot = 0; slot < WORKING; slot++) begin
            if (slot == ((SLOT_W'(out_slot) < pivot_p2) ? out_slot : out_slot + 1)) begin
              slot_layer_next[out_slot] = head_slot_layer[slot];
              for (int layer = 0; layer < NUM_LAYERS; layer++) begin
                if (head_slot_layer[slot] == layer_t'(layer)) begin
                  row_next[layer].re = tri_t'(saturate(round_shift(wide_t'(proj_p2[out_slot].re),
                                                                   WORK_FRAC - TRI_FRAC), TRI_W));
                  row_next[layer].im = tri_t'(saturate(round_shift(wide_t'(proj_p2[out_slot].im),
                                                                   WORK_FRAC - TRI_FRAC), TRI_W));
                end
              end
            end
          end
        end
      end
    end

    assign held_next[OUT_W-META_TAG_W-1-:OUT_SLOTS*LAYER_W] = slot_layer_next;
    assign held_next[EARLIER_W+:NEW_ROW_W] = row_next;
  end

  // pack what the later steps and the result queue read
  assign held_next[OUT_W-1-:META_TAG_W] = head_tag;
  assign held_next[EARLIER_W+NEW_ROW_W+:$bits(meta_pos_t)] = pos_next;
  if (STEP > 0) begin : g_next_earlier
    assign held_next[EARLIER_W-1:0] = held_head[EARLIER_W-1:0];
  end

  // The next step takes out_meta with the first output beat, 5 cycles after it loads,
  // and the next item loads it no sooner than 6 cycles later.
  always_ff @(posedge clk) begin
    if (p2_done_q) begin
      out_held_q <= held_next;
    end
  end

  // unpack for the next step, with every field not yet produced zero
  assign out_tag = out_held_q[OUT_W-1-:META_TAG_W];

  for (genvar slot = 0; slot < LAYERS_MAX; slot++) begin : g_out_slot
    if (slot < OUT_SLOTS) begin : g_held
      assign out_slot_layer[slot] = out_held_q[OUT_W-META_TAG_W-OUT_SLOTS*LAYER_W+slot*LAYER_W+:LAYER_W];
    end else begin : g_zero
      assign out_slot_layer[slot] = '0;
    end
  end

  for (genvar position = 0; position < LAYERS_MAX; position++) begin : g_out_position
    if (position < STEP) begin : g_held
      assign {out_pos[position], out_row[position]} =
          out_held_q[position*META_RESULT_W+:META_RESULT_W];
    end else if (position == STEP) begin : g_new
      assign out_pos[position] = out_held_q[EARLIER_W+NEW_ROW_W+:$bits(meta_pos_t)];
      if (WORKING > 1) begin : g_row
        assign out_row[position] = out_held_q[EARLIER_W+:NEW_ROW_W];
      end else if (position < LAYERS_MAX - 1) begin : g_row_zero
        assign out_row[position] = '0;
      end
    end else begin : g_zero
      assign out_pos[position] = '0;
      if (position < LAYERS_MAX - 1) begin : g_row_zero
        assign out_row[position] = '0;
      end
    end
  end

  always_comb begin
    out_meta = '0;
    out_meta.hdr = out_tag.hdr;
    out_meta.layers = out_tag.layers;
    out_meta.slot_layer = out_slot_layer;
    for (int position = 0; position < LAYERS_MAX; position++) begin
      out_meta.perm[position] = out_pos[position].perm;
      out_meta.r_diag[position] = out_pos[position].r_diag;
      out_meta.r_diag_inv[position] = out_pos[position].r_diag_inv;
    end
    for (int row = 0; row < LAYERS_MAX - 1; row++) begin
      out_meta.r_row[row][NUM_LAYERS-1:0] = out_row[row];
    end
  end

  // Row buffer

  logic [ROW_PTR_W-1:0] row_write_ptr_q;
  logic [ROW_PTR_W-1:0] row_read_ptr_q;
  logic row_write;
  logic row_read;
  qr_beat_t beat_u0;

  logic seq_busy_q;
  logic [BEAT_W-1:0] seq_beat_q;
  logic seq_marker_q;
  logic seq_beat;
  logic seq_first;
  logic seq_last;
  logic seq_marker;

  assign row_write  = in_valid && !in_marker;

  // replay the beats once the scalars are ready
  assign seq_first  = p2_done_q;
  assign seq_beat   = p2_done_q || seq_busy_q;
  assign seq_last   = seq_beat && (seq_beat_q == BEAT_W'(BEATS - 1));
  assign seq_marker = p2_done_q ? head_tag.hdr.marker : seq_marker_q;
  assign row_read   = seq_beat && !seq_marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_write_ptr_q <= '0;
      row_read_ptr_q <= '0;
      seq_busy_q <= 1'b0;
      seq_beat_q <= '0;
      seq_marker_q <= 1'b0;
    end else begin
      if (row_write) begin
        row_write_ptr_q <= (row_write_ptr_q == ROW_PTR_W'(ROW_DEPTH - 1)) ? '0 : row_write_ptr_q + 1'b1;
      end
      if (row_read) begin
        row_read_ptr_q <= (row_read_ptr_q == ROW_PTR_W'(ROW_DEPTH - 1)) ? '0 : row_read_ptr_q + 1'b1;
      end
      if (seq_beat) begin
        seq_busy_q <= !seq_last;
        seq_beat_q <= seq_last ? '0 : seq_beat_q + 1'b1;
      end
      if (p2_done_q) begin
        seq_marker_q <= head_tag.hdr.marker;
      end
    end
  end

  aly_ram_1r1w #(
      .DEPTH(ROW_DEPTH),
      .WIDTH($bits(qr_beat_t))
  ) u_row_ram (
      .clk         (clk),
      .write_enable(row_write),
      .write_addr  (row_write_ptr_q),
      .write_data  (in_beat),
      .read_enable (row_read),
      .read_addr   (row_read_ptr_q),
      .read_data   (beat_u0)
  );

  // Update pass

  logic [WORKING-1:0] seq_slot_en;
  logic update_busy;

  // slots that hold columns of the item being replayed
  always_comb begin
    for (int slot = 0; slot < WORKING; slot++) begin
      seq_slot_en[slot] = p2_active_q && (layer_count_t'(STEP + slot) < head_tag.layers);
    end
  end

  aly_qr_update #(
      .STEP      (STEP),
      .NUM_LAYERS(NUM_LAYERS)
  ) u_update (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (seq_beat),
      .in_first  (seq_first),
      .in_last   (seq_last),
      .in_antenna(!seq_marker && ((p2_done_q ? '0 : seq_beat_q) < BEAT_W'(ANT_BEATS))),
      .in_active (p2_active_q),
      .in_slot_en(seq_slot_en),
      .in_mant   (mant_p2),
      .in_exp    (exp_p2),
      .in_pivot  (pivot_p2),
      .in_proj   (proj_p2),
      .row_beat  (beat_u0),
      .out_valid (out_valid),
      .out_first (out_first),
      .out_last  (out_last),
      .out_beat  (out_beat),
      .busy      (update_busy)
  );

  assign busy = in_valid || g1_valid_q || g2_done_q || s1_done_q || s2_done_q
      || (wait_done_q != '0) || p1_done_q || p2_done_q || meta_out_valid || seq_busy_q
      || update_busy;

endmodule
