// Gram-Schmidt update pass

module aly_qr_update
  import aly_pkg::*;
  import aly_qr_pkg::*;
#(
    parameter int unsigned STEP = 0,
    parameter int unsigned NUM_LAYERS = LAYERS_MAX,
    localparam int unsigned WORKING = NUM_LAYERS - STEP,
    localparam int unsigned REMAIN = (WORKING > 1) ? WORKING - 1 : 1,
    localparam int unsigned SLOT_W = (WORKING > 1) ? $clog2(WORKING) : 1
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          in_valid,
    input  logic                          in_first,
    input  logic                          in_last,
    input  logic                          in_antenna,
    input  logic                          in_active,
    input  logic       [     WORKING-1:0] in_slot_en,
    input  logic       [RSQRT_MANT_W-1:0] in_mant,
    input  logic       [             4:0] in_exp,
    input  logic       [      SLOT_W-1:0] in_pivot,
    input  proj_cplx_t [      REMAIN-1:0] in_proj,
    input  qr_beat_t                      row_beat,
    output logic                          out_valid,
    output logic                          out_first,
    output logic                          out_last,
    output qr_beat_t                      out_beat,
    output logic                          busy
);

  localparam int unsigned QSLOT = WORKING - 1;
  localparam int unsigned QPROD_W = WORK_W + RSQRT_MANT_W;
  localparam int unsigned RQ_W = PROJ_W + QVEC_W + 1;

  logic u0_valid_q;
  logic u0_first_q;
  logic u0_last_q;
  logic u0_ant_q;
  logic u0_active_q;
  logic [WORKING-1:0] u0_slot_en_q;
  logic [RSQRT_MANT_W-1:0] mant_u0;
  logic [4:0] exp_u0;
  logic [SLOT_W-1:0] pivot_u0;
  proj_cplx_t [REMAIN-1:0] proj_u0;

  // align the flags and scalars with the row buffer output
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u0_valid_q <= 1'b0;
      u0_first_q <= 1'b0;
      u0_last_q <= 1'b0;
      u0_ant_q <= 1'b0;
      u0_active_q <= 1'b0;
      u0_slot_en_q <= '0;
    end else begin
      u0_valid_q <= in_valid;
      u0_first_q <= in_first;
      u0_last_q  <= in_last;
      if (in_valid) begin
        u0_ant_q <= in_antenna;
      end
      if (in_first) begin
        u0_active_q  <= in_active;
        u0_slot_en_q <= in_slot_en;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in_first && in_active) begin
      mant_u0  <= in_mant;
      exp_u0   <= in_exp;
      pivot_u0 <= in_pivot;
      proj_u0  <= in_proj;
    end
  end

  // scale the pivot column
  logic signed [QPROD_W-1:0] qprod_re_u1[BEAT_ROWS];
  logic signed [QPROD_W-1:0] qprod_im_u1[BEAT_ROWS];
  qr_beat_t beat_u1;
  logic u1_valid_q;
  logic u1_first_q;
  logic u1_last_q;
  logic u1_ant_q;
  logic u1_active_q;
  logic [WORKING-1:0] u1_slot_en_q;
  logic [4:0] exp_u1;
  logic [SLOT_W-1:0] pivot_u1;
  proj_cplx_t [REMAIN-1:0] proj_u1;
  work_cplx_t [BEAT_ROWS-1:0] pivot_entry;

  always_comb begin
    for (int row = 0; row < BEAT_ROWS; row++) begin
      pivot_entry[row] = row_beat.entry[row][0];
      for (int slot = 0; slot < WORKING; slot++) begin
        if (pivot_u0 == SLOT_W'(slot)) begin
          pivot_entry[row] = row_beat.entry[row][slot];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (u0_valid_q && u0_active_q) begin
      for (int row = 0; row < BEAT_ROWS; row++) begin
        qprod_re_u1[row] <= QPROD_W'(pivot_entry[row].re) * QPROD_W'({1'b0, mant_u0});
        qprod_im_u1[row] <= QPROD_W'(pivot_entry[row].im) * QPROD_W'({1'b0, mant_u0});
      end
    end
    if (u0_valid_q && u0_first_q && u0_active_q) begin
      exp_u1   <= exp_u0;
      pivot_u1 <= pivot_u0;
      proj_u1  <= proj_u0;
    end
  end

  // pass the slots on
  for (genvar slot = 0; slot < LAYERS_MAX; slot++) begin : g_u1_slot
    logic load;
    if (slot < WORKING) begin : g_work
      assign load = u0_valid_q && u0_slot_en_q[slot];
    end else begin : g_pass
      assign load = u0_valid_q && u0_ant_q && (slot < NUM_LAYERS);
    end
    always_ff @(posedge clk) begin
      if (load) begin
        for (int row = 0; row < BEAT_ROWS; row++) begin
          beat_u1.entry[row][slot] <= row_beat.entry[row][slot];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u1_valid_q <= 1'b0;
      u1_first_q <= 1'b0;
      u1_last_q <= 1'b0;
      u1_ant_q <= 1'b0;
      u1_active_q <= 1'b0;
      u1_slot_en_q <= '0;
    end else begin
      u1_valid_q <= u0_valid_q;
      u1_first_q <= u0_valid_q && u0_first_q;
      u1_last_q  <= u0_valid_q && u0_last_q;
      if (u0_valid_q) begin
        u1_ant_q <= u0_ant_q;
      end
      if (u0_valid_q && u0_first_q) begin
        u1_active_q  <= u0_active_q;
        u1_slot_en_q <= u0_slot_en_q;
      end
    end
  end

  // round the unit vector
  qvec_cplx_t [BEAT_ROWS-1:0] q_u2;
  qr_beat_t beat_u2;
  logic u2_valid_q;
  logic u2_first_q;
  logic u2_last_q;
  logic u2_ant_q;
  logic u2_active_q;
  logic [WORKING-1:0] u2_slot_en_q;
  logic [SLOT_W-1:0] pivot_u2;
  proj_cplx_t [REMAIN-1:0] proj_u2;

  always_ff @(posedge clk) begin
    if (u1_valid_q && u1_active_q) begin
      for (int row = 0; row < BEAT_ROWS; row++) begin
        q_u2[row].re <= qvec_t'(saturate(
            round_shift(wide_t'(qprod_re_u1[row]), 3 + 32'(exp_u1)), QVEC_W
        ));
        q_u2[row].im <= qvec_t'(saturate(
            round_shift(wide_t'(qprod_im_u1[row]), 3 + 32'(exp_u1)), QVEC_W
        ));
      end
    end
    if (u1_valid_q && u1_first_q && u1_active_q) begin
      pivot_u2 <= pivot_u1;
      proj_u2  <= proj_u1;
    end
  end

  for (genvar slot = 0; slot < LAYERS_MAX; slot++) begin : g_u2_slot
    logic load;
    if (slot < WORKING) begin : g_work
      assign load = u1_valid_q && u1_slot_en_q[slot];
    end else begin : g_pass
      assign load = u1_valid_q && u1_ant_q && (slot < NUM_LAYERS);
    end
    always_ff @(posedge clk) begin
      if (load) begin
        for (int row = 0; row < BEAT_ROWS; row++) begin
          beat_u2.entry[row][slot] <= beat_u1.entry[row][slot];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u2_valid_q <= 1'b0;
      u2_first_q <= 1'b0;
      u2_last_q <= 1'b0;
      u2_ant_q <= 1'b0;
      u2_active_q <= 1'b0;
      u2_slot_en_q <= '0;
    end else begin
      u2_valid_q <= u1_valid_q;
      u2_first_q <= u1_valid_q && u1_first_q;
      u2_last_q  <= u1_valid_q && u1_last_q;
      if (u1_valid_q) begin
        u2_ant_q <= u1_ant_q;
      end
      if (u1_valid_q && u1_first_q) begin
        u2_active_q  <= u1_active_q;
        u2_slot_en_q <= u1_slot_en_q;
      end
    end
  end

  // project the remaining columns and close the gap left by the pivot
  logic signed [RQ_W-1:0] rq_re_u3[BEAT_ROWS][REMAIN];
  logic signed [RQ_W-1:0] rq_im_u3[BEAT_ROWS][REMAIN];
  qr_beat_t beat_u3;
  logic u3_valid_q;
  logic u3_first_q;
  logic u3_last_q;
  logic u3_ant_q;
  logic [REMAIN-1:0] u3_remain_en_q;
  work_cplx_t [BEAT_ROWS-1:0][REMAIN-1:0] remain_u2;

  always_comb begin
    remain_u2 = '0;
    for (int row = 0; row < BEAT_ROWS; row++) begin
      for (int out_slot = 0; out_slot < REMAIN; out_slot++) begin
        for (int slot = 0; slot < WORKING; slot++) begin
          if (slot == ((SLOT_W'(out_slot) < pivot_u2) ? out_slot : out_slot + 1)) begin
            remain_u2[row][out_slot] = beat_u2.entry[row][slot];
          end
        end
      end
    end
  end

  for (genvar out_slot = 0; out_slot < WORKING - 1; out_slot++) begin : g_u3_remain
    always_ff @(posedge clk) begin
      if (u2_valid_q && u2_slot_en_q[out_slot+1]) begin
        for (int row = 0; row < BEAT_ROWS; row++) begin
          rq_re_u3[row][out_slot] <= RQ_W'(proj_u2[out_slot].re * q_u2[row].re)
              - RQ_W'(proj_u2[out_slot].im * q_u2[row].im);
          rq_im_u3[row][out_slot] <= RQ_W'(proj_u2[out_slot].re * q_u2[row].im)
              + RQ_W'(proj_u2[out_slot].im * q_u2[row].re);
          beat_u3.entry[row][out_slot] <= remain_u2[row][out_slot];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (u2_valid_q && u2_active_q && u2_ant_q) begin
      for (int row = 0; row < BEAT_ROWS; row++) begin
        beat_u3.entry[row][QSLOT].re <= work_t'(q_u2[row].re);
        beat_u3.entry[row][QSLOT].im <= work_t'(q_u2[row].im);
      end
    end
  end

  for (genvar slot = WORKING; slot < LAYERS_MAX; slot++) begin : g_u3_pass
    always_ff @(posedge clk) begin
      if (u2_valid_q && u2_ant_q && (slot < NUM_LAYERS)) begin
        for (int row = 0; row < BEAT_ROWS; row++) begin
          beat_u3.entry[row][slot] <= beat_u2.entry[row][slot];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      u3_valid_q <= 1'b0;
      u3_first_q <= 1'b0;
      u3_last_q <= 1'b0;
      u3_ant_q <= 1'b0;
      u3_remain_en_q <= '0;
    end else begin
      u3_valid_q <= u2_valid_q;
      u3_first_q <= u2_valid_q && u2_first_q;
      u3_last_q  <= u2_valid_q && u2_last_q;
      if (u2_valid_q) begin
        u3_ant_q <= u2_ant_q;
      end
      if (u2_valid_q && u2_first_q) begin
        u3_remain_en_q <= REMAIN'({1'b0, u2_slot_en_q} >> 1);
      end
    end
  end

  // subtract the projections
  for (genvar out_slot = 0; out_slot < WORKING - 1; out_slot++) begin : g_u4_remain
    always_ff @(posedge clk) begin
      if (u3_valid_q && u3_remain_en_q[out_slot]) begin
        for (int row = 0; row < BEAT_ROWS; row++) begin
          out_beat.entry[row][out_slot].re <= work_t'(saturate(
              wide_t'(beat_u3.entry[row][out_slot].re) - round_shift(
                  wide_t'(rq_re_u3[row][out_slot]), QVEC_FRAC
              ),
              WORK_W
          ));
          out_beat.entry[row][out_slot].im <= work_t'(saturate(
              wide_t'(beat_u3.entry[row][out_slot].im) - round_shift(
                  wide_t'(rq_im_u3[row][out_slot]), QVEC_FRAC
              ),
              WORK_W
          ));
        end
      end
    end
  end

  for (genvar slot = WORKING - 1; slot < LAYERS_MAX; slot++) begin : g_u4_pass
    always_ff @(posedge clk) begin
      if (u3_valid_q && u3_ant_q && (slot < NUM_LAYERS)) begin
        for (int row = 0; row < BEAT_ROWS; row++) begin
          out_beat.entry[row][slot] <= beat_u3.entry[row][slot];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_first <= 1'b0;
      out_last  <= 1'b0;
    end else begin
      out_valid <= u3_valid_q;
      out_first <= u3_valid_q && u3_first_q;
      out_last  <= u3_valid_q && u3_last_q;
    end
  end

  assign busy = u0_valid_q || u1_valid_q || u2_valid_q || u3_valid_q || out_valid;

endmodule
