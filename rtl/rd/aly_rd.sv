// AXI4 read master and input stage

module aly_rd
  import aly_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = 4,
    parameter int unsigned NUM_ANTENNAS = 8,
    localparam int unsigned TAKE_W = 6
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic                        gate_open,
    output logic                        busy,
    input  job_t       [   NUM_CTX-1:0] cfg_all_job,
    // job starts
    input  logic                        cfg_rd_start_valid,
    output logic                        cfg_rd_start_ready,
    input  ctx_t                        cfg_rd_start_ctx,
    // input credit
    input  logic       [  CREDIT_W-1:0] cfg_rd_credit,
    output logic                        rd_cfg_credit_take_valid,
    output logic       [    TAKE_W-1:0] rd_cfg_credit_take_count,
    // abort
    input  logic                        cfg_rd_abort,
    output logic                        rd_cfg_abort_done,
    // noise floor
    input  logic       [    MANT_W-1:0] cfg_all_noise_floor_mant,
    input  logic       [     EXP_W-1:0] cfg_all_noise_floor_exp,
    // AXI4 read address
    output logic       [  AXI_ID_W-1:0] m_axi_arid,
    output addr_t                       m_axi_araddr,
    output logic       [ AXI_LEN_W-1:0] m_axi_arlen,
    output logic       [           2:0] m_axi_arsize,
    output logic       [           1:0] m_axi_arburst,
    output logic                        m_axi_arlock,
    output logic       [           3:0] m_axi_arcache,
    output logic       [           2:0] m_axi_arprot,
    output logic       [           3:0] m_axi_arqos,
    output logic                        m_axi_arvalid,
    input  logic                        m_axi_arready,
    // AXI4 read data
    input  logic       [  AXI_ID_W-1:0] m_axi_rid,
    input  logic       [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic       [           1:0] m_axi_rresp,
    input  logic                        m_axi_rlast,
    input  logic                        m_axi_rvalid,
    output logic                        m_axi_rready,
    // channel stream
    output logic                        rd_chan_valid,
    input  logic                        rd_chan_ready,
    output chan_item_t                  rd_chan_item,
    // RE stream
    output logic                        rd_re_valid,
    input  logic                        rd_re_ready,
    output re_item_t                    rd_re_item
);

  localparam int unsigned PTR_W = CTX_W + 2;
  localparam int unsigned BURST_LEN_W = 5;
  localparam int unsigned PENDING_W = 5;
  localparam int unsigned BURST_COUNT_W = 5;
  localparam int unsigned NORM_LEFT_W = 5;
  localparam int unsigned NORM_RIGHT_W = 6;

  // The staging layout holds one or two whole records per 32-byte beat.
  if (NUM_ANTENNAS != 8 && NUM_ANTENNAS != 4) begin : g_antennas_check
    $error("aly_rd supports 4 or 8 antennas");
  end
  if (NUM_LAYERS < 1 || NUM_LAYERS > LAYERS_MAX) begin : g_layers_check
    $error("aly_rd supports 1 to LAYERS_MAX layers");
  end

  // job queue
  ctx_t [NUM_CTX-1:0] queue_ctx_q;
  logic [PTR_W-1:0] queue_wr_ptr_q;
  logic [PTR_W-1:0] chan_done_ptr_q;
  logic [PTR_W-1:0] re_done_ptr_q;
  logic [PTR_W-1:0] chan_occupancy;
  logic [PTR_W-1:0] re_occupancy;
  logic ready_q;
  logic start;

  // per-context state
  logic [NUM_CTX-1:0] active_q;
  logic [NUM_CTX-1:0] aborted_q;
  logic [NUM_CTX-1:0] error_q;
  logic [NUM_CTX-1:0] chan_issued_q;
  logic [NUM_CTX-1:0] re_issued_q;
  logic [NUM_CTX-1:0] chan_data_done_q;
  logic [NUM_CTX-1:0] re_data_done_q;
  logic [NUM_CTX-1:0] chan_sent_q;
  logic [NUM_CTX-1:0] re_sent_q;
  logic [PENDING_W-1:0] pending_q[NUM_CTX];
  logic [NUM_CTX-1:0] received;
  logic [NUM_CTX-1:0] drained;

  // abort
  logic abort_seen_q;
  logic abort_done_q;
  logic abort_done_sent_q;
  logic abort_take;
  logic abort_finished;
  logic stage_clear;

  // unit connections
  logic chan_fetch_valid;
  addr_t chan_fetch_addr;
  logic [BURST_LEN_W-1:0] chan_fetch_len;
  ctx_t chan_fetch_ctx;
  logic fetch_chan_pick;
  logic chan_top_issued_valid;
  ctx_t chan_top_issued_ctx;
  logic re_fetch_valid;
  addr_t re_fetch_addr;
  logic [BURST_LEN_W-1:0] re_fetch_len;
  ctx_t re_fetch_ctx;
  logic re_fetch_paced;
  logic [TAKE_W-1:0] re_fetch_records;
  logic fetch_re_pick;
  logic [PTR_W-1:0] re_chan_ptr;
  symbol_t re_chan_symbol;
  logic re_chan_started;
  logic re_chan_loaded;
  logic re_top_issued_valid;
  ctx_t re_top_issued_ctx;
  logic fetch_chan_avail;
  logic chan_fetch_read;
  logic chan_fetch_release;
  logic [AXI_DATA_W-1:0] fetch_chan_data;
  logic fetch_re_avail;
  logic re_fetch_read;
  logic re_fetch_release;
  logic [AXI_DATA_W-1:0] fetch_re_data;
  logic fetch_top_pick_valid;
  ctx_t fetch_top_pick_ctx;
  logic fetch_top_burst_done;
  logic fetch_top_error_valid;
  ctx_t fetch_top_burst_ctx;
  logic [BURST_COUNT_W-1:0] fetch_top_outstanding;
  logic fetch_busy;
  logic chan_hdr_valid;
  logic [39:0] chan_hdr_fields;
  logic hdr_param_valid;
  logic [RSQRT_MANT_W-1:0] hdr_param_mant;
  logic [NORM_LEFT_W-1:0] hdr_chan_left;
  logic [NORM_RIGHT_W-1:0] hdr_chan_right;
  logic [NORM_LEFT_W-1:0] hdr_re_left;
  logic [NORM_RIGHT_W-1:0] hdr_re_right;
  logic hdr_busy;
  logic re_chan_param_space;
  logic re_top_param_empty;
  logic chan_top_data_done;
  logic chan_top_marker_sent;
  ctx_t chan_top_ctx;
  ctx_t chan_top_marker_ctx;
  logic chan_busy;
  logic re_top_data_done;
  logic re_top_marker_sent;
  ctx_t re_top_ctx;
  ctx_t re_top_marker_ctx;
  logic re_busy;

  // accept starts in order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  assign chan_occupancy = queue_wr_ptr_q - chan_done_ptr_q;
  assign re_occupancy = queue_wr_ptr_q - re_done_ptr_q;
  assign cfg_rd_start_ready = gate_open && ready_q
      && (chan_occupancy < PTR_W'(NUM_CTX)) && (re_occupancy < PTR_W'(NUM_CTX));
  assign start = cfg_rd_start_valid && cfg_rd_start_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_ptr_q  <= '0;
      chan_done_ptr_q <= '0;
      re_done_ptr_q   <= '0;
    end else begin
      if (start) begin
        queue_wr_ptr_q <= queue_wr_ptr_q + 1'b1;
      end
      if (chan_top_marker_sent) begin
        chan_done_ptr_q <= chan_done_ptr_q + 1'b1;
      end
      if (re_top_marker_sent) begin
        re_done_ptr_q <= re_done_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_ctx_q <= '0;
    end else if (start) begin
      queue_ctx_q[queue_wr_ptr_q[CTX_W-1:0]] <= cfg_rd_start_ctx;
    end
  end

  // A job is aborted when the abort finds data of it still unsent in either
  // stream. Jobs started during the abort are aborted at once.
  assign abort_take = cfg_rd_abort && !abort_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= '0;
      aborted_q <= '0;
      error_q <= '0;
      chan_issued_q <= '0;
      re_issued_q <= '0;
      chan_data_done_q <= '0;
      re_data_done_q <= '0;
      chan_sent_q <= '0;
      re_sent_q <= '0;
      for (int c = 0; c < NUM_CTX; c++) begin
        pending_q[c] <= '0;
      end
    end else begin
      for (int c = 0; c < NUM_CTX; c++) begin
        if (start && (cfg_rd_start_ctx == ctx_t'(c))) begin
          active_q[c] <= 1'b1;
          aborted_q[c] <= cfg_rd_abort && !cfg_all_job[c].invalid;
          error_q[c] <= 1'b0;
          chan_issued_q[c] <= cfg_all_job[c].invalid;
          re_issued_q[c] <= cfg_all_job[c].invalid;
          chan_data_done_q[c] <= cfg_all_job[c].invalid;
          re_data_done_q[c] <= cfg_all_job[c].invalid;
          chan_sent_q[c] <= 1'b0;
          re_sent_q[c] <= 1'b0;
        end else begin
          if (abort_take && active_q[c] && !(chan_data_done_q[c] && re_data_done_q[c])) begin
            aborted_q[c] <= 1'b1;
          end
          if (fetch_top_error_valid && (fetch_top_burst_ctx == ctx_t'(c))) begin
            error_q[c] <= 1'b1;
          end
          if (chan_top_issued_valid && (chan_top_issued_ctx == ctx_t'(c))) begin
            chan_issued_q[c] <= 1'b1;
          end
          if (re_top_issued_valid && (re_top_issued_ctx == ctx_t'(c))) begin
            re_issued_q[c] <= 1'b1;
          end
          if (chan_top_data_done && (chan_top_ctx == ctx_t'(c))) begin
            chan_data_done_q[c] <= 1'b1;
          end
          if (re_top_data_done && (re_top_ctx == ctx_t'(c))) begin
            re_data_done_q[c] <= 1'b1;
          end
          if (chan_top_marker_sent && (chan_top_marker_ctx == ctx_t'(c))) begin
            chan_sent_q[c] <= 1'b1;
          end
          if (re_top_marker_sent && (re_top_marker_ctx == ctx_t'(c))) begin
            re_sent_q[c] <= 1'b1;
          end
          if ((chan_sent_q[c] || (chan_top_marker_sent && (chan_top_marker_ctx == ctx_t'(c))))
              && (re_sent_q[c] || (re_top_marker_sent && (re_top_marker_ctx == ctx_t'(c)))))
          begin
            active_q[c] <= 1'b0;
          end
        end
        pending_q[c] <= pending_q[c]
            + PENDING_W'(fetch_top_pick_valid && (fetch_top_pick_ctx == ctx_t'(c)))
            - PENDING_W'(fetch_top_burst_done && (fetch_top_burst_ctx == ctx_t'(c)));
      end
    end
  end

  // every read of the job has been issued and returned
  always_comb begin
    for (int c = 0; c < NUM_CTX; c++) begin
      drained[c]  = pending_q[c] == '0;
      received[c] = chan_issued_q[c] && re_issued_q[c] && drained[c];
    end
  end

  // finish the abort once markers are out and bursts have drained
  assign stage_clear = cfg_rd_abort && !fetch_busy;
  assign abort_finished = cfg_rd_abort && !abort_done_sent_q && !cfg_rd_start_valid
      && (active_q == '0) && !fetch_busy && !hdr_busy && re_top_param_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_seen_q <= 1'b0;
      abort_done_q <= 1'b0;
      abort_done_sent_q <= 1'b0;
    end else begin
      abort_seen_q <= cfg_rd_abort;
      abort_done_q <= abort_finished;
      abort_done_sent_q <= cfg_rd_abort && (abort_done_sent_q || abort_finished);
    end
  end

  assign rd_cfg_abort_done = abort_done_q;

  aly_rd_chan_cursor #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_chan_cursor (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_all_job          (cfg_all_job),
      .queue_ctx            (queue_ctx_q),
      .queue_wr_ptr         (queue_wr_ptr_q),
      .abort                (cfg_rd_abort),
      .re_ptr               (re_chan_ptr),
      .re_symbol            (re_chan_symbol),
      .re_started           (re_chan_started),
      .re_loaded            (re_chan_loaded),
      .fetch_chan_pick      (fetch_chan_pick),
      .chan_fetch_valid     (chan_fetch_valid),
      .chan_fetch_addr      (chan_fetch_addr),
      .chan_fetch_len       (chan_fetch_len),
      .chan_fetch_ctx       (chan_fetch_ctx),
      .chan_top_issued_valid(chan_top_issued_valid),
      .chan_top_issued_ctx  (chan_top_issued_ctx)
  );

  aly_rd_re_cursor #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_re_cursor (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_all_job        (cfg_all_job),
      .queue_ctx          (queue_ctx_q),
      .queue_wr_ptr       (queue_wr_ptr_q),
      .abort              (cfg_rd_abort),
      .cfg_rd_credit      (cfg_rd_credit),
      .fetch_re_pick      (fetch_re_pick),
      .re_fetch_valid     (re_fetch_valid),
      .re_fetch_addr      (re_fetch_addr),
      .re_fetch_len       (re_fetch_len),
      .re_fetch_ctx       (re_fetch_ctx),
      .re_fetch_paced     (re_fetch_paced),
      .re_fetch_records   (re_fetch_records),
      .re_chan_ptr        (re_chan_ptr),
      .re_chan_symbol     (re_chan_symbol),
      .re_chan_started    (re_chan_started),
      .re_chan_loaded     (re_chan_loaded),
      .re_top_issued_valid(re_top_issued_valid),
      .re_top_issued_ctx  (re_top_issued_ctx)
  );

  aly_rd_fetch u_fetch (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .abort                   (cfg_rd_abort),
      .stage_clear             (stage_clear),
      .chan_fetch_valid        (chan_fetch_valid),
      .chan_fetch_addr         (chan_fetch_addr),
      .chan_fetch_len          (chan_fetch_len),
      .chan_fetch_ctx          (chan_fetch_ctx),
      .fetch_chan_pick         (fetch_chan_pick),
      .re_fetch_valid          (re_fetch_valid),
      .re_fetch_addr           (re_fetch_addr),
      .re_fetch_len            (re_fetch_len),
      .re_fetch_ctx            (re_fetch_ctx),
      .re_fetch_paced          (re_fetch_paced),
      .re_fetch_records        (re_fetch_records),
      .fetch_re_pick           (fetch_re_pick),
      .rd_cfg_credit_take_valid(rd_cfg_credit_take_valid),
      .rd_cfg_credit_take_count(rd_cfg_credit_take_count),
      .m_axi_arid              (m_axi_arid),
      .m_axi_araddr            (m_axi_araddr),
      .m_axi_arlen             (m_axi_arlen),
      .m_axi_arsize            (m_axi_arsize),
      .m_axi_arburst           (m_axi_arburst),
      .m_axi_arlock            (m_axi_arlock),
      .m_axi_arcache           (m_axi_arcache),
      .m_axi_arprot            (m_axi_arprot),
      .m_axi_arqos             (m_axi_arqos),
      .m_axi_arvalid           (m_axi_arvalid),
      .m_axi_arready           (m_axi_arready),
      .m_axi_rid               (m_axi_rid),
      .m_axi_rdata             (m_axi_rdata),
      .m_axi_rresp             (m_axi_rresp),
      .m_axi_rlast             (m_axi_rlast),
      .m_axi_rvalid            (m_axi_rvalid),
      .m_axi_rready            (m_axi_rready),
      .fetch_chan_avail        (fetch_chan_avail),
      .chan_fetch_read         (chan_fetch_read),
      .chan_fetch_release      (chan_fetch_release),
      .fetch_chan_data         (fetch_chan_data),
      .fetch_re_avail          (fetch_re_avail),
      .re_fetch_read           (re_fetch_read),
      .re_fetch_release        (re_fetch_release),
      .fetch_re_data           (fetch_re_data),
      .fetch_top_pick_valid    (fetch_top_pick_valid),
      .fetch_top_pick_ctx      (fetch_top_pick_ctx),
      .fetch_top_burst_done    (fetch_top_burst_done),
      .fetch_top_error_valid   (fetch_top_error_valid),
      .fetch_top_burst_ctx     (fetch_top_burst_ctx),
      .fetch_top_outstanding   (fetch_top_outstanding),
      .busy                    (fetch_busy)
  );

  aly_rd_hdr u_hdr (
      .clk            (clk),
      .rst_n          (rst_n),
      .chan_hdr_valid (chan_hdr_valid),
      .chan_hdr_fields(chan_hdr_fields),
      .cfg_floor_mant (cfg_all_noise_floor_mant),
      .cfg_floor_exp  (cfg_all_noise_floor_exp),
      .abort          (cfg_rd_abort),
      .hdr_param_valid(hdr_param_valid),
      .hdr_param_mant (hdr_param_mant),
      .hdr_chan_left  (hdr_chan_left),
      .hdr_chan_right (hdr_chan_right),
      .hdr_re_left    (hdr_re_left),
      .hdr_re_right   (hdr_re_right),
      .busy           (hdr_busy)
  );

  aly_rd_chan #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_chan (
      .clk                 (clk),
      .rst_n               (rst_n),
      .cfg_all_job         (cfg_all_job),
      .queue_ctx           (queue_ctx_q),
      .queue_wr_ptr        (queue_wr_ptr_q),
      .top_chan_aborted    (aborted_q),
      .top_chan_received   (received),
      .top_chan_drained    (drained),
      .top_chan_error      (error_q),
      .fetch_chan_avail    (fetch_chan_avail),
      .chan_fetch_read     (chan_fetch_read),
      .chan_fetch_release  (chan_fetch_release),
      .fetch_chan_data     (fetch_chan_data),
      .chan_hdr_valid      (chan_hdr_valid),
      .chan_hdr_fields     (chan_hdr_fields),
      .hdr_param_valid     (hdr_param_valid),
      .hdr_param_mant      (hdr_param_mant),
      .hdr_chan_left       (hdr_chan_left),
      .hdr_chan_right      (hdr_chan_right),
      .re_chan_param_space (re_chan_param_space),
      .rd_chan_valid       (rd_chan_valid),
      .rd_chan_ready       (rd_chan_ready),
      .rd_chan_item        (rd_chan_item),
      .chan_top_data_done  (chan_top_data_done),
      .chan_top_marker_sent(chan_top_marker_sent),
      .chan_top_ctx        (chan_top_ctx),
      .chan_top_marker_ctx (chan_top_marker_ctx),
      .busy                (chan_busy)
  );

  aly_rd_re #(
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_re (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_all_job        (cfg_all_job),
      .queue_ctx          (queue_ctx_q),
      .queue_wr_ptr       (queue_wr_ptr_q),
      .abort              (cfg_rd_abort),
      .top_re_aborted     (aborted_q),
      .top_re_received    (received),
      .top_re_drained     (drained),
      .top_re_error       (error_q),
      .fetch_re_avail     (fetch_re_avail),
      .re_fetch_read      (re_fetch_read),
      .re_fetch_release   (re_fetch_release),
      .fetch_re_data      (fetch_re_data),
      .hdr_param_valid    (hdr_param_valid),
      .hdr_param_mant     (hdr_param_mant),
      .hdr_re_left        (hdr_re_left),
      .hdr_re_right       (hdr_re_right),
      .re_chan_param_space(re_chan_param_space),
      .re_top_param_empty (re_top_param_empty),
      .rd_re_valid        (rd_re_valid),
      .rd_re_ready        (rd_re_ready),
      .rd_re_item         (rd_re_item),
      .re_top_data_done   (re_top_data_done),
      .re_top_marker_sent (re_top_marker_sent),
      .re_top_ctx         (re_top_ctx),
      .re_top_marker_ctx  (re_top_marker_ctx),
      .busy               (re_busy)
  );

  assign busy = (active_q != '0) || fetch_busy || hdr_busy || chan_busy || re_busy
      || (cfg_rd_abort && !abort_done_sent_q) || abort_done_q;

endmodule
