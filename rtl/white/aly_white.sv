// DFT-spread whitening

module aly_white
  import aly_pkg::*;
  import aly_white_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     gate_open,
    output logic                     busy,
    input  job_t       [NUM_CTX-1:0] cfg_all_job,
    input  logic                     mmse_white_valid,
    output logic                     mmse_white_ready,
    input  ginv_item_t               mmse_white_item,
    input  logic                     idft_white_valid,
    output logic                     idft_white_ready,
    input  idft_item_t               idft_white_item,
    output logic                     white_qr_chan_valid,
    input  logic                     white_qr_chan_ready,
    output chan_item_t               white_qr_chan_item,
    output logic                     white_qr_re_valid,
    input  logic                     white_qr_re_ready,
    output re_item_t                 white_qr_re_item,
    output logic                     white_lin_valid,
    input  logic                     white_lin_ready,
    output eq_item_t                 white_lin_item
);

  localparam int unsigned SLOTS = 2;
  localparam int unsigned STAGES = 7;
  localparam int unsigned INFLIGHT_W = $clog2(STAGES + 1);
  localparam int unsigned OUT_DEPTH = 32;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  // Hold both slots' channel groups and the marker. After an abort the
  // groups of symbols that aly_idft dropped stay here until the job's marker
  // entry at the merge, and that entry needs the group marker to get in.
  localparam int unsigned CHAN_DEPTH = 2 * LAYERS_MAX + 1;
  localparam int unsigned CHAN_COUNT_W = $clog2(CHAN_DEPTH + 1);
  localparam int unsigned SLOT_COUNT_W = 2;

  // whitened sample as stored, without the antenna lanes beyond the layers
  typedef struct packed {
    item_hdr_t hdr;
    subcarrier_t subcarrier;
    sample_cplx_t [LAYERS_MAX-1:0] y;
  } white_re_t;

  logic alive_q;
  logic split_q;

  // group sums of the symbol being accumulated
  logic acc_active_q;
  logic acc_full_q;
  ctx_t acc_ctx_q;
  symbol_t acc_symbol_q;
  logic [COUNT_W-1:0] acc_count_q;
  sum_diag_t [LAYERS_MAX-1:0] acc_diag_q;
  sum_cplx_t [OFF_DIAG_MAX-1:0] acc_off_q;

  // group-side marker waiting for the sample-side one
  logic pending_valid_q;
  ctx_t pending_ctx_q;

  // solved symbols, oldest at the head
  slot_t [SLOTS-1:0] slot_q;
  logic [SLOTS-1:0] slot_ready_q;
  logic [SLOTS-1:0] slot_started_q;
  logic head_q;
  logic oldest_q;
  logic tail_q;
  logic fill_q;
  logic [SLOT_COUNT_W-1:0] slot_count_q;

  // load enables of the per-layer registers
  logic [LAYERS_MAX-1:0] acc_diag_load;
  logic [OFF_DIAG_MAX-1:0] acc_off_load;
  logic [SLOTS-1:0] slot_load;
  logic [LAYERS_MAX-1:0] slot_lane_load;
  logic [LAYERS_MAX-1:0] slot_diag_load;
  logic [OFF_DIAG_MAX-1:0] slot_off_load;

  layer_count_t group_layers;
  logic group_data;
  logic group_marker;
  logic group_accept;
  logic group_first;
  logic marker_take;
  logic solve_start;
  logic solve_release;
  logic solve_busy;
  ctx_t solve_ctx;
  logic solve_chan_valid;
  logic solve_chan_ready;
  chan_item_t solve_chan_item;
  logic solve_done;
  slot_t solve_slot;
  logic pivot_valid;
  logic [RSQRT_IN_W-1:0] pivot_value;

  logic sample_data;
  logic sample_marker;
  logic head_ready;
  logic head_drop;
  logic ctx_held;
  logic marker_join;
  logic sample_accept;
  logic apply_valid;
  logic credit_ok;
  logic [INFLIGHT_W-1:0] inflight;
  logic out_valid;
  re_item_t out_re_item;
  eq_item_t out_lin_item;
  logic release_valid;
  logic release_index;
  logic head_advance;
  logic slot_free;

  logic chan_push;
  chan_item_t chan_in_item;
  logic chan_in_ready;
  logic [CHAN_COUNT_W-1:0] chan_count;
  white_re_t re_in_item;
  white_re_t re_out_item;
  logic re_in_ready;
  logic lin_in_ready;
  logic [OUT_COUNT_W-1:0] re_count;
  logic [OUT_COUNT_W-1:0] lin_count;

  // The gate is open during reset, so the inputs also wait for the first
  // edge after reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // group input
  assign group_layers = cfg_all_job[mmse_white_item.hdr.ctx].layers;
  assign group_data = mmse_white_valid && !mmse_white_item.hdr.marker;
  assign group_marker = mmse_white_valid && mmse_white_item.hdr.marker;

  // A group marker waits until every symbol before it has left the solver,
  // so its channel marker follows their channel groups.
  assign marker_take = group_marker && gate_open && alive_q && !pending_valid_q && !acc_full_q
      && !solve_busy && !solve_start && chan_in_ready;
  assign mmse_white_ready = gate_open && alive_q
      && (mmse_white_item.hdr.marker ? marker_take : !acc_full_q);
  assign group_accept = group_data && mmse_white_ready;
  assign group_first = group_accept && mmse_white_item.hdr.symbol_first;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_active_q <= 1'b0;
      acc_full_q <= 1'b0;
      acc_count_q <= '0;
      pending_valid_q <= 1'b0;
    end else begin
      if (group_accept) begin
        acc_active_q <= !mmse_white_item.hdr.symbol_last;
        acc_full_q   <= mmse_white_item.hdr.symbol_last;
        acc_count_q  <= mmse_white_item.hdr.symbol_first ? COUNT_W'(1) : acc_count_q + 1'b1;
      end else if (solve_release) begin
        acc_full_q <= 1'b0;
      end else if (marker_take) begin
        acc_active_q <= 1'b0;
      end
      if (marker_take) begin
        pending_valid_q <= 1'b1;
      end else if (marker_join) begin
        pending_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (marker_take) begin
      pending_ctx_q <= mmse_white_item.hdr.ctx;
    end
    if (group_first) begin
      acc_ctx_q <= mmse_white_item.hdr.ctx;
      acc_symbol_q <= mmse_white_item.hdr.symbol;
    end
  end

  // lanes of the group sums
  always_comb begin
    acc_diag_load = '0;
    acc_off_load  = '0;
    for (int l = 0; l < NUM_LAYERS; l++) begin
      acc_diag_load[l] = group_accept && l < int'(group_layers);
    end
    for (int row = 0; row < NUM_LAYERS; row++) begin
      for (int col = row + 1; col < NUM_LAYERS; col++) begin
        acc_off_load[off_index(row, col)] = group_accept && col < int'(group_layers);
      end
    end
  end

  // add the group into the symbol sums
  always_ff @(posedge clk) begin
    for (int l = 0; l < NUM_LAYERS; l++) begin
      if (acc_diag_load[l]) begin
        if (mmse_white_item.hdr.symbol_first) begin
          acc_diag_q[l] <= sum_diag_t'(mmse_white_item.diag[l]);
        end else begin
          acc_diag_q[l] <= acc_diag_q[l] + sum_diag_t'(mmse_white_item.diag[l]);
        end
      end
    end
    for (int row = 0; row < NUM_LAYERS; row++) begin
      for (int col = row + 1; col < NUM_LAYERS; col++) begin
        int unsigned e;
        e = off_index(row, col);
        if (acc_off_load[e]) begin
          if (mmse_white_item.hdr.symbol_first) begin
            acc_off_q[e].re <= sum_off_t'(mmse_white_item.off[e].re);
            acc_off_q[e].im <= sum_off_t'(mmse_white_item.off[e].im);
          end else begin
            acc_off_q[e].re <= acc_off_q[e].re + sum_off_t'(mmse_white_item.off[e].re);
            acc_off_q[e].im <= acc_off_q[e].im + sum_off_t'(mmse_white_item.off[e].im);
          end
        end
      end
    end
  end

  // start the solver on a complete symbol when a slot is free
  assign solve_start = acc_full_q && !solve_busy && (slot_count_q < SLOT_COUNT_W'(SLOTS));

  aly_white_solve u_solve (
      .clk(clk),
      .rst_n(rst_n),
      .start(solve_start),
      .start_ctx(acc_ctx_q),
      .start_symbol(acc_symbol_q),
      .start_layers(cfg_all_job[acc_ctx_q].layers),
      .start_whiten     (!cfg_all_job[acc_ctx_q].det_linear
                         && cfg_all_job[acc_ctx_q].layers > layer_count_t'(1)),
      .start_lin_payload(cfg_all_job[acc_ctx_q].det_linear
                         || cfg_all_job[acc_ctx_q].layers == layer_count_t'(1)
                         || cfg_all_job[acc_ctx_q].seed_en),
      .start_size(SUBCARRIER_W'(cfg_all_job[acc_ctx_q].num_prb) * SUBCARRIER_W'(12)),
      .start_groups(acc_count_q),
      .sum_diag(acc_diag_q),
      .sum_off(acc_off_q),
      .sums_release(solve_release),
      .busy(solve_busy),
      .busy_ctx(solve_ctx),
      .pivot_valid(pivot_valid),
      .pivot_value(pivot_value),
      .chan_valid(solve_chan_valid),
      .chan_ready(solve_chan_ready),
      .chan_item(solve_chan_item),
      .done(solve_done),
      .done_slot(solve_slot)
  );

  // Slots are reserved at solve start and freed in the same order. The head
  // moves on once the last sample of its symbol is taken, while the slot
  // stays reserved until that sample leaves the apply stage, which reads it.
  assign head_advance = (sample_accept && sample_data && idft_white_item.hdr.symbol_last)
      || head_drop;
  assign slot_free = release_valid || head_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ready_q <= '0;
      slot_started_q <= '0;
      head_q <= 1'b0;
      oldest_q <= 1'b0;
      tail_q <= 1'b0;
      fill_q <= 1'b0;
      slot_count_q <= '0;
    end else begin
      if (solve_start) begin
        fill_q <= tail_q;
        tail_q <= !tail_q;
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (slot_load[s]) begin
          slot_ready_q[s]   <= 1'b1;
          slot_started_q[s] <= 1'b0;
        end
      end
      if (sample_accept && sample_data) begin
        slot_started_q[head_q] <= 1'b1;
      end
      if (head_advance) begin
        slot_ready_q[head_q] <= 1'b0;
        head_q <= !head_q;
      end
      if (slot_free) begin
        oldest_q <= !oldest_q;
      end
      if (solve_start && !slot_free) begin
        slot_count_q <= slot_count_q + 1'b1;
      end else if (slot_free && !solve_start) begin
        slot_count_q <= slot_count_q - 1'b1;
      end
    end
  end

  // Keep slot_load the only reader of fill_q, because the equivalence proof
  // of mutant M32 compares slot_load alone.
  always_comb begin
    slot_lane_load = '0;
    slot_diag_load = '0;
    slot_off_load  = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_load[slot] = solve_done && fill_q == 1'(slot);
    end
    for (int l = 0; l < NUM_LAYERS; l++) begin
      slot_lane_load[l] = solve_done && l < int'(solve_slot.layers);
      slot_diag_load[l] = slot_lane_load[l] && solve_slot.whiten;
    end
    for (int row = 0; row < NUM_LAYERS; row++) begin
      for (int col = row + 1; col < NUM_LAYERS; col++) begin
        slot_off_load[off_index(row, col)] = solve_done && solve_slot.whiten &&
            col < int'(solve_slot.layers);
      end
    end
  end

  // load the solved symbol, factor only for whitening and lanes below L
  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (slot_load[slot]) begin
        slot_q[slot].ctx <= solve_slot.ctx;
        slot_q[slot].symbol <= solve_slot.symbol;
        slot_q[slot].whiten <= solve_slot.whiten;
        slot_q[slot].lin_payload <= solve_slot.lin_payload;
        slot_q[slot].layers <= solve_slot.layers;
        slot_q[slot].root_mant <= solve_slot.root_mant;
        slot_q[slot].root_exp <= solve_slot.root_exp;
      end
      for (int l = 0; l < NUM_LAYERS; l++) begin
        if (slot_load[slot] && slot_lane_load[l]) begin
          slot_q[slot].bias[l] <= solve_slot.bias[l];
          slot_q[slot].gain[l] <= solve_slot.gain[l];
        end
        if (slot_load[slot] && slot_diag_load[l]) begin
          slot_q[slot].v_diag[l] <= solve_slot.v_diag[l];
        end
      end
      for (int e = 0; e < OFF_DIAG_MAX; e++) begin
        if (slot_load[slot] && slot_off_load[e]) begin
          slot_q[slot].v_off[e] <= solve_slot.v_off[e];
        end
      end
    end
  end

  // sample input
  assign sample_data = idft_white_valid && !idft_white_item.hdr.marker;
  assign sample_marker = idft_white_valid && idft_white_item.hdr.marker;
  assign head_ready = slot_ready_q[head_q];

  // drop a solved symbol that aly_idft will never drain
  assign head_drop = sample_marker && head_ready && !slot_started_q[head_q]
      && (oldest_q == head_q) && (slot_q[head_q].ctx == idft_white_item.hdr.ctx);

  always_comb begin
    ctx_held = (acc_full_q && acc_ctx_q == idft_white_item.hdr.ctx)
        || (solve_busy && solve_ctx == idft_white_item.hdr.ctx);
    for (int s = 0; s < SLOTS; s++) begin
      if (slot_ready_q[s] && slot_q[s].ctx == idft_white_item.hdr.ctx) begin
        ctx_held = 1'b1;
      end
    end
  end

  assign credit_ok = (32'(re_count) + 32'(inflight)) < OUT_DEPTH
      && (32'(lin_count) + 32'(inflight)) < OUT_DEPTH;

  // both markers of a job leave together once nothing of the job is held
  assign marker_join = sample_marker && gate_open && alive_q && credit_ok && !split_q && pending_valid_q
      && pending_ctx_q == idft_white_item.hdr.ctx && !ctx_held;

  assign idft_white_ready = gate_open && alive_q && credit_ok && !split_q
      && (idft_white_item.hdr.marker ? marker_join : head_ready);
  assign sample_accept = idft_white_valid && idft_white_ready;
  assign apply_valid = sample_accept;

  // A whitened sample holds the apply multipliers for two cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_q <= 1'b0;
    end else begin
      split_q <= sample_accept && sample_data && slot_q[head_q].whiten;
    end
  end

  aly_white_apply #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_apply (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (apply_valid),
      .in_item           (idft_white_item),
      .in_whiten         (slot_q[head_q].whiten),
      .in_lin_payload    (slot_q[head_q].lin_payload),
      .in_layers         (slot_q[head_q].layers),
      .in_slot           (head_q),
      .slot              (slot_q),
      .inflight          (inflight),
      .out_valid         (out_valid),
      .out_re_item       (out_re_item),
      .out_lin_item      (out_lin_item),
      .slot_release      (release_valid),
      .slot_release_index(release_index)
  );

  // channel groups from the solver and channel markers
  assign chan_push = solve_chan_valid || marker_take;
  assign solve_chan_ready = chan_in_ready;

  always_comb begin
    chan_in_item = solve_chan_item;
    if (marker_take) begin
      chan_in_item = '0;
      chan_in_item.hdr = mmse_white_item.hdr;
    end
  end

  aly_fifo #(
      .WIDTH($bits(chan_item_t)),
      .DEPTH(CHAN_DEPTH)
  ) u_chan_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (chan_push),
      .in_ready (chan_in_ready),
      .in_data  (chan_in_item),
      .out_valid(white_qr_chan_valid),
      .out_ready(white_qr_chan_ready),
      .out_data (white_qr_chan_item),
      .count    (chan_count)
  );

  // sample FIFOs in RAM
  always_comb begin
    re_in_item.hdr = out_re_item.hdr;
    re_in_item.subcarrier = out_re_item.subcarrier;
    re_in_item.y = out_re_item.y[LAYERS_MAX-1:0];
  end

  aly_fifo_ram #(
      .WIDTH($bits(white_re_t)),
      .DEPTH(OUT_DEPTH)
  ) u_re_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid),
      .in_ready (re_in_ready),
      .in_data  (re_in_item),
      .out_valid(white_qr_re_valid),
      .out_ready(white_qr_re_ready),
      .out_data (re_out_item),
      .count    (re_count)
  );

  always_comb begin
    white_qr_re_item = '0;
    white_qr_re_item.hdr = re_out_item.hdr;
    white_qr_re_item.subcarrier = re_out_item.subcarrier;
    white_qr_re_item.y[LAYERS_MAX-1:0] = re_out_item.y;
  end

  aly_fifo_ram #(
      .WIDTH($bits(eq_item_t)),
      .DEPTH(OUT_DEPTH)
  ) u_lin_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_valid),
      .in_ready (lin_in_ready),
      .in_data  (out_lin_item),
      .out_valid(white_lin_valid),
      .out_ready(white_lin_ready),
      .out_data (white_lin_item),
      .count    (lin_count)
  );

  assign busy = acc_active_q || acc_full_q || pending_valid_q || solve_busy
      || (slot_count_q != '0) || (inflight != '0) || (chan_count != '0) || (re_count != '0)
      || (lin_count != '0);

endmodule
