// Sorted QR decomposition and rotator

module aly_qr
  import aly_pkg::*;
  import aly_qr_pkg::*;
#(
    parameter int unsigned NUM_LAYERS   = LAYERS_MAX,
    parameter int unsigned NUM_ANTENNAS = ANTENNAS_MAX
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     gate_open,
    output logic                     busy,
    input  job_t       [NUM_CTX-1:0] cfg_all_job,
    input  logic                     rd_qr_chan_valid,
    output logic                     rd_qr_chan_ready,
    input  chan_item_t               rd_qr_chan_item,
    input  logic                     rd_qr_re_valid,
    output logic                     rd_qr_re_ready,
    input  re_item_t                 rd_qr_re_item,
    output logic                     qr_disp_valid,
    input  logic                     qr_disp_ready,
    output rot_item_t                qr_disp_item
);

  // Result queue depth: decompositions in flight over one every 6 cycles, plus margin
  localparam int unsigned BEATS = (NUM_ANTENNAS + NUM_LAYERS + BEAT_ROWS - 1) / BEAT_ROWS;
  localparam int unsigned STEP_LATENCY = BEATS + 15 + gram_delay(BEATS);
  localparam int unsigned LATENCY = NUM_LAYERS * STEP_LATENCY + NUM_ANTENNAS / BEAT_ROWS + 3;
  localparam int unsigned RESULT_DEPTH = (LATENCY + DECOMP_INTERVAL - 1) / DECOMP_INTERVAL + 2;

  logic [NUM_LAYERS:0] step_valid;
  logic [NUM_LAYERS:0] step_first;
  logic [NUM_LAYERS:0] step_last;
  qr_beat_t step_beat[NUM_LAYERS+1];
  qr_meta_t step_meta[NUM_LAYERS+1];
  logic [NUM_LAYERS-1:0] step_busy;

  logic run_q;
  logic accept_open;
  logic head_valid;
  qr_result_t head;
  logic head_release;
  logic front_busy;
  logic result_busy;
  logic rotate_busy;

  // hold both readies low until the first edge after reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  assign accept_open = gate_open && run_q;

  aly_qr_front #(
      .NUM_LAYERS  (NUM_LAYERS),
      .NUM_ANTENNAS(NUM_ANTENNAS),
      .RESULT_DEPTH(RESULT_DEPTH)
  ) u_front (
      .clk                 (clk),
      .rst_n               (rst_n),
      .gate_open           (accept_open),
      .cfg_all_job         (cfg_all_job),
      .rd_qr_chan_valid    (rd_qr_chan_valid),
      .rd_qr_chan_ready    (rd_qr_chan_ready),
      .rd_qr_chan_item     (rd_qr_chan_item),
      .result_front_release(head_release),
      .front_step_valid    (step_valid[0]),
      .front_step_first    (step_first[0]),
      .front_step_last     (step_last[0]),
      .front_step_beat     (step_beat[0]),
      .front_step_meta     (step_meta[0]),
      .busy                (front_busy)
  );

  // one stage per sorted position
  for (genvar step = 0; step < NUM_LAYERS; step++) begin : g_step
    aly_qr_step #(
        .STEP        (step),
        .NUM_LAYERS  (NUM_LAYERS),
        .NUM_ANTENNAS(NUM_ANTENNAS)
    ) u_step (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (step_valid[step]),
        .in_first (step_first[step]),
        .in_last  (step_last[step]),
        .in_beat  (step_beat[step]),
        .in_meta  (step_meta[step]),
        .out_valid(step_valid[step+1]),
        .out_first(step_first[step+1]),
        .out_last (step_last[step+1]),
        .out_beat (step_beat[step+1]),
        .out_meta (step_meta[step+1]),
        .busy     (step_busy[step])
    );
  end

  aly_qr_result #(
      .NUM_LAYERS  (NUM_LAYERS),
      .NUM_ANTENNAS(NUM_ANTENNAS),
      .RESULT_DEPTH(RESULT_DEPTH)
  ) u_result (
      .clk         (clk),
      .rst_n       (rst_n),
      .in_valid    (step_valid[NUM_LAYERS]),
      .in_first    (step_first[NUM_LAYERS]),
      .in_beat     (step_beat[NUM_LAYERS]),
      .in_meta     (step_meta[NUM_LAYERS]),
      .head_valid  (head_valid),
      .head        (head),
      .head_release(head_release),
      .busy        (result_busy)
  );

  aly_qr_rotate #(
      .NUM_LAYERS  (NUM_LAYERS),
      .NUM_ANTENNAS(NUM_ANTENNAS)
  ) u_rotate (
      .clk             (clk),
      .rst_n           (rst_n),
      .gate_open       (accept_open),
      .cfg_all_job     (cfg_all_job),
      .rd_qr_chan_valid(rd_qr_chan_valid),
      .rd_qr_chan_ready(rd_qr_chan_ready),
      .rd_qr_chan_item (rd_qr_chan_item),
      .rd_qr_re_valid  (rd_qr_re_valid),
      .rd_qr_re_ready  (rd_qr_re_ready),
      .rd_qr_re_item   (rd_qr_re_item),
      .head_valid      (head_valid),
      .head            (head),
      .head_release    (head_release),
      .qr_disp_valid   (qr_disp_valid),
      .qr_disp_ready   (qr_disp_ready),
      .qr_disp_item    (qr_disp_item),
      .busy            (rotate_busy)
  );

  assign busy = front_busy || (step_busy != '0) || result_busy || rotate_busy;

endmodule
