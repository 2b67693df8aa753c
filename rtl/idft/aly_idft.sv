// Mixed-radix inverse DFT

module aly_idft
  import aly_pkg::*;
  import aly_idft_pkg::*;
  import aly_idft_tables_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = LAYERS_MAX
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     gate_open,
    output logic                     busy,
    input  job_t       [NUM_CTX-1:0] cfg_all_job,
    input  logic                     mmse_idft_valid,
    output logic                     mmse_idft_ready,
    input  eq_item_t                 mmse_idft_item,
    output logic                     idft_white_valid,
    input  logic                     idft_white_ready,
    output idft_item_t               idft_white_item
);

  localparam int unsigned ORDER_DEPTH = 4;
  localparam int unsigned OUT_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);

  typedef enum logic [2:0] {
    BANK_FREE,
    BANK_FILL,
    BANK_FULL,
    BANK_XFORM,
    BANK_DONE,
    BANK_DRAIN
  } bank_state_e;

  // a filled bank or a marker, in output order
  typedef struct packed {
    logic marker;
    logic bank;
    item_hdr_t hdr;
  } order_t;

  logic alive_q;
  logic port_open;

  bank_state_e bank_state_q[BANKS];
  logic [BANKS-1:0] bank_drop_q;
  item_hdr_t bank_hdr_q[BANKS];
  idft_plan_t bank_plan_q[BANKS];
  layer_count_t bank_layers_q[BANKS];
  row_t [NUM_LAYERS-1:0] bank_base_q[BANKS];
  peak_t [NUM_LAYERS-1:0] bank_peak_q[BANKS];
  idft_exp_t [NUM_LAYERS-1:0] bank_exponent_q[BANKS];

  // input side
  job_t in_job;
  idft_plan_t in_plan;
  layer_count_t in_layers;
  logic in_marker;
  logic in_first;
  logic in_last;
  logic in_accept;
  logic data_accept;
  logic marker_accept;
  logic order_ready;
  logic fill_bank_q;
  hi_t fill_hi_q;
  lo_t fill_lo_q;
  logic fill_open;

  // fill write stage
  logic write_valid_q;
  logic write_bank_q;
  logic write_first_q;
  hi_t write_hi_q;
  lo_t write_lo_q;
  eq_cplx_t [NUM_LAYERS-1:0] write_point_q;
  logic [NUM_LAYERS-1:0] write_lane_load;
  access_t [LANES-1:0] fill_access;
  idft_cplx_t [LANES-1:0] fill_data;

  // order queue
  order_t order_in;
  order_t order_head;
  logic order_push;
  logic order_valid;
  logic order_pop;
  logic [$clog2(ORDER_DEPTH+1)-1:0] order_count;

  // engine
  logic xform_bank_q;
  logic engine_start;
  logic engine_skip;
  logic engine_done;
  logic engine_active;
  access_t [LANES-1:0] engine_read;
  access_t [LANES-1:0] engine_write;
  idft_cplx_t [LANES-1:0] engine_write_data;
  idft_exp_t [NUM_LAYERS-1:0] engine_exponent;

  // drain and output
  logic drain_bank_q;
  logic first_pending_q;
  logic drain_start;
  logic drain_active;
  logic drain_done;
  logic drain_push;
  idft_item_t drain_item;
  access_t [LANES-1:0] drain_read;
  logic marker_out;
  logic free_dropped;
  logic out_push;
  idft_item_t out_in;
  logic out_ready;
  logic [OUT_COUNT_W-1:0] out_count;

  // bank ports
  access_t [LANES-1:0] bank_read[BANKS];
  access_t [LANES-1:0] bank_write[BANKS];
  idft_cplx_t [LANES-1:0] bank_write_data[BANKS];
  idft_cplx_t [SUB_BANKS-1:0] bank_read_data[BANKS];

  // The gate is open during reset, so the input also waits for the first
  // edge after reset to avoid a handshake that the unit does not see.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  assign port_open = gate_open && alive_q;

  // ---------------------------------------------------------------------------
  // Input and fill

  assign in_job = cfg_all_job[mmse_idft_item.hdr.ctx];
  assign in_plan = idft_plan(in_job.num_prb);
  assign in_layers = (in_job.layers > layer_count_t'(NUM_LAYERS)) ? layer_count_t'(NUM_LAYERS) : in_job.layers;
  assign in_marker = mmse_idft_item.hdr.marker;
  assign in_first = mmse_idft_item.hdr.symbol_first;
  assign in_last = mmse_idft_item.hdr.symbol_last;

  // A symbol starts in a free bank and continues in the bank it started in.
  // Its last item and every marker need a slot in the order queue.
  assign fill_open = in_first ? (bank_state_q[fill_bank_q] == BANK_FREE)
      : (bank_state_q[fill_bank_q] == BANK_FILL);

  // An ABORTED marker also waits on the cycle the drain takes a bank,
  // because first_pending_q only rises on the next edge and the abort would
  // otherwise mark a bank that is already draining.
  always_comb begin
    if (in_marker) begin
      mmse_idft_ready = port_open && order_ready
          && !((first_pending_q || drain_start) && (mmse_idft_item.hdr.status == STATUS_ABORTED));
    end else begin
      mmse_idft_ready = port_open && fill_open && (!in_last || order_ready);
    end
  end

  assign in_accept = mmse_idft_valid && mmse_idft_ready;
  assign data_accept = in_accept && !in_marker;
  assign marker_accept = in_accept && in_marker;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_bank_q <= 1'b0;
    end else if (data_accept && in_last) begin
      fill_bank_q <= !fill_bank_q;
    end
  end

  always_ff @(posedge clk) begin
    if (data_accept) begin
      if (in_first) begin
        fill_hi_q <= '0;
        fill_lo_q <= lo_t'(1);
      end else if (fill_lo_q == bank_plan_q[fill_bank_q].lo_size - lo_t'(1)) begin
        fill_hi_q <= fill_hi_q + hi_t'(1);
        fill_lo_q <= '0;
      end else begin
        fill_lo_q <= fill_lo_q + lo_t'(1);
      end
    end
  end

  // symbol parameters, looked up once at its first item
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (data_accept && in_first && (fill_bank_q == 1'(bank))) begin
        bank_hdr_q[bank] <= mmse_idft_item.hdr;
        bank_plan_q[bank] <= in_plan;
        bank_layers_q[bank] <= in_layers;
        for (int layer = 0; layer < NUM_LAYERS; layer++) begin
          bank_base_q[bank][layer] <= row_t'(layer) * row_t'(in_plan.quarter);
        end
      end
    end
  end

  // the fill writes one point of every layer a cycle after it is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= data_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (data_accept) begin
      write_bank_q  <= fill_bank_q;
      write_first_q <= in_first;
      write_hi_q    <= in_first ? '0 : fill_hi_q;
      write_lo_q    <= in_first ? '0 : fill_lo_q;
    end
  end

  // only the job's layers load
  always_comb begin
    layer_count_t fill_layers;
    fill_layers = in_first ? in_layers : bank_layers_q[fill_bank_q];
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      write_lane_load[layer] = data_accept && (3'(layer) < fill_layers);
    end
  end

  always_ff @(posedge clk) begin
    for (int layer = 0; layer < NUM_LAYERS; layer++) begin
      if (write_lane_load[layer]) begin
        write_point_q[layer] <= mmse_idft_item.x_eq[layer];
      end
    end
  end

  always_comb begin
    idft_plan_t plan;
    plan = bank_plan_q[write_bank_q];
    fill_access = '0;
    fill_data = '0;
    for (int lane = 0; lane < NUM_LAYERS; lane++) begin
      fill_access[lane].valid = write_valid_q && (3'(lane) < bank_layers_q[write_bank_q]);
      fill_access[lane].sub_bank = sub_bank_of(write_hi_q[3:0], write_lo_q[1:0], plan.hi_bits[0],
                                               plan.lo_size[1:0], layer_t'(lane));
      fill_access[lane].row =
          row_of(write_hi_q, write_lo_q, plan.hi_bits, bank_base_q[write_bank_q][lane]);
      fill_data[lane] = '{
          re: idft_t'(write_point_q[lane].re),
          im: idft_t'(write_point_q[lane].im)
      };
    end
  end

  // peak of the loaded input per layer
  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int layer = 0; layer < NUM_LAYERS; layer++) begin
        if (write_valid_q && (write_bank_q == 1'(bank))) begin
          peak_t magnitude;
          magnitude = fill_access[layer].valid ? magnitude_of(fill_data[layer]) : '0;
          if (write_first_q || (magnitude > bank_peak_q[bank][layer])) begin
            bank_peak_q[bank][layer] <= magnitude;
          end
        end
      end
    end
  end

  function automatic peak_t magnitude_of(idft_cplx_t point);
    peak_t magnitude_re;
    peak_t magnitude_im;
    magnitude_re = peak_t'(point.re[IDFT_W-1] ? -point.re : point.re);
    magnitude_im = peak_t'(point.im[IDFT_W-1] ? -point.im : point.im);
    return (magnitude_re > magnitude_im) ? magnitude_re : magnitude_im;
  endfunction

  // ---------------------------------------------------------------------------
  // Bank states

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_state_q[bank] <= BANK_FREE;
      end
      bank_drop_q <= '0;
    end else begin
      for (int bank = 0; bank < BANKS; bank++) begin
        // fill, drop of a partial fill by any marker
        if (data_accept && (fill_bank_q == 1'(bank))) begin
          bank_state_q[bank] <= in_last ? BANK_FULL : BANK_FILL;
        end else if (marker_accept && (bank_state_q[bank] == BANK_FILL)) begin
          bank_state_q[bank] <= BANK_FREE;
        end else if ((engine_start || engine_skip) && (xform_bank_q == 1'(bank))) begin
          bank_state_q[bank] <= engine_skip ? BANK_DONE : BANK_XFORM;
        end else if (engine_done && (xform_bank_q == 1'(bank))) begin
          bank_state_q[bank] <= BANK_DONE;
        end else if (drain_start && (order_head.bank == 1'(bank))) begin
          bank_state_q[bank] <= BANK_DRAIN;
        end else if (free_dropped && (order_head.bank == 1'(bank))) begin
          bank_state_q[bank] <= BANK_FREE;
        end else if (drain_done && (drain_bank_q == 1'(bank))) begin
          bank_state_q[bank] <= BANK_FREE;
        end

        // an abort drops every symbol of its context that is not draining
        if (bank_state_q[bank] == BANK_FREE) begin
          bank_drop_q[bank] <= 1'b0;
        end else if (marker_accept && (mmse_idft_item.hdr.status == STATUS_ABORTED)
            && (bank_hdr_q[bank].ctx == mmse_idft_item.hdr.ctx)
            && ((bank_state_q[bank] == BANK_FULL) || (bank_state_q[bank] == BANK_XFORM)
            || (bank_state_q[bank] == BANK_DONE))) begin
          bank_drop_q[bank] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Order queue

  assign order_push = marker_accept || (data_accept && in_last);
  assign order_in   = '{marker: in_marker, bank: fill_bank_q, hdr: mmse_idft_item.hdr};

  aly_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (order_push),
      .in_ready (order_ready),
      .in_data  (order_in),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_head),
      .count    (order_count)
  );

  // ---------------------------------------------------------------------------
  // Transform, banks in fill order

  assign engine_skip = !engine_active && (bank_state_q[xform_bank_q] == BANK_FULL) && bank_drop_q[xform_bank_q];
  assign engine_start = !engine_active && (bank_state_q[xform_bank_q] == BANK_FULL) && !bank_drop_q[xform_bank_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xform_bank_q <= 1'b0;
    end else if (engine_done || engine_skip) begin
      xform_bank_q <= !xform_bank_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int bank = 0; bank < BANKS; bank++) begin
      if (engine_done && (xform_bank_q == 1'(bank))) begin
        bank_exponent_q[bank] <= engine_exponent;
      end
    end
  end

  aly_idft_engine #(
      .NUM_LAYERS(NUM_LAYERS)
  ) u_engine (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (engine_start),
      .cancel      (bank_drop_q[xform_bank_q]),
      .plan        (bank_plan_q[xform_bank_q]),
      .layers      (bank_layers_q[xform_bank_q]),
      .layer_base  (bank_base_q[xform_bank_q]),
      .fill_peak   (bank_peak_q[xform_bank_q]),
      .read_access (engine_read),
      .read_data   (bank_read_data[xform_bank_q]),
      .write_access(engine_write),
      .write_data  (engine_write_data),
      .done        (engine_done),
      .exponent    (engine_exponent),
      .active      (engine_active)
  );

  // ---------------------------------------------------------------------------
  // Banks

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      for (int lane = 0; lane < LANES; lane++) begin
        bank_read[bank][lane] = '0;
        bank_write[bank][lane] = '0;
        bank_write_data[bank][lane] = '0;
        if (engine_read[lane].valid && (xform_bank_q == 1'(bank))) begin
          bank_read[bank][lane] = engine_read[lane];
        end else if (drain_read[lane].valid && (drain_bank_q == 1'(bank))) begin
          bank_read[bank][lane] = drain_read[lane];
        end
        if (engine_write[lane].valid && (xform_bank_q == 1'(bank))) begin
          bank_write[bank][lane] = engine_write[lane];
          bank_write_data[bank][lane] = engine_write_data[lane];
        end else if (fill_access[lane].valid && (write_bank_q == 1'(bank))) begin
          bank_write[bank][lane] = fill_access[lane];
          bank_write_data[bank][lane] = fill_data[lane];
        end
      end
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    aly_idft_bank u_bank (
        .clk         (clk),
        .read_access (bank_read[bank]),
        .read_data   (bank_read_data[bank]),
        .write_access(bank_write[bank]),
        .write_data  (bank_write_data[bank])
    );
  end

  // ---------------------------------------------------------------------------
  // Drain and output, in the order of the queue

  assign drain_start = order_valid && !order_head.marker && !drain_active
      && (bank_state_q[order_head.bank] == BANK_DONE) && !bank_drop_q[order_head.bank];
  assign free_dropped = order_valid && !order_head.marker && !drain_active
      && (bank_state_q[order_head.bank] == BANK_DONE) && bank_drop_q[order_head.bank];
  assign marker_out = order_valid && order_head.marker && !drain_active && out_ready;
  assign order_pop = drain_start || free_dropped || marker_out;

  // An ABORTED marker waits while a symbol has started to drain but its
  // first sample has not been presented yet, so that a symbol counts as
  // draining exactly from the cycle its t = 0 item is presented.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_pending_q <= 1'b0;
    end else if (drain_start) begin
      first_pending_q <= 1'b1;
    end else if (idft_white_valid && !idft_white_item.hdr.marker && idft_white_item.hdr.symbol_first) begin
      first_pending_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_bank_q <= 1'b0;
    end else if (drain_start) begin
      drain_bank_q <= order_head.bank;
    end
  end

  aly_idft_drain #(
      .NUM_LAYERS(NUM_LAYERS),
      .OUT_DEPTH (OUT_DEPTH)
  ) u_drain (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (drain_start),
      .plan       (bank_plan_q[drain_bank_q]),
      .layers     (bank_layers_q[drain_bank_q]),
      .layer_base (bank_base_q[drain_bank_q]),
      .exponent   (bank_exponent_q[drain_bank_q]),
      .hdr        (bank_hdr_q[drain_bank_q]),
      .out_count  (out_count),
      .read_access(drain_read),
      .read_data  (bank_read_data[drain_bank_q]),
      .out_push   (drain_push),
      .out_item   (drain_item),
      .active     (drain_active),
      .done       (drain_done)
  );

  always_comb begin
    out_in = drain_item;
    if (marker_out) begin
      out_in = '0;
      out_in.hdr = order_head.hdr;
    end
  end

  assign out_push = drain_push || marker_out;

  aly_fifo #(
      .WIDTH($bits(idft_item_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push),
      .in_ready (out_ready),
      .in_data  (out_in),
      .out_valid(idft_white_valid),
      .out_ready(idft_white_ready),
      .out_data (idft_white_item),
      .count    (out_count)
  );

  always_comb begin
    busy = write_valid_q || engine_active || drain_active || order_valid || idft_white_valid;
    for (int bank = 0; bank < BANKS; bank++) begin
      if (bank_state_q[bank] != BANK_FREE) begin
        busy = 1'b1;
      end
    end
  end

endmodule
