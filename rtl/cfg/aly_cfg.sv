// Register block and job ring

module aly_cfg
  import aly_pkg::*;
#(
    parameter int unsigned NUM_LAYERS = 4,
    parameter int unsigned NUM_ANTENNAS = 8,
    parameter int unsigned NUM_ENGINES = 2,
    parameter int unsigned KBEST_MAX = 16,
    parameter int unsigned PRB_LIMIT = 273,
    parameter bit DFTS_EN = 1'b1,
    localparam int unsigned LLR_CLIP_W = LLR_W - 1,
    localparam int unsigned PM_IDLE_W = 16,
    localparam int unsigned PM_THRESH_W = 16,
    localparam int unsigned ENGINE_MODE_W = 2,
    localparam int unsigned ENGINE_COUNT_W = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr,
    input  logic [            2:0] s_axil_awprot,
    input  logic                   s_axil_awvalid,
    output logic                   s_axil_awready,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb,
    input  logic                   s_axil_wvalid,
    output logic                   s_axil_wready,
    output logic [            1:0] s_axil_bresp,
    output logic                   s_axil_bvalid,
    input  logic                   s_axil_bready,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr,
    input  logic [            2:0] s_axil_arprot,
    input  logic                   s_axil_arvalid,
    output logic                   s_axil_arready,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata,
    output logic [            1:0] s_axil_rresp,
    output logic                   s_axil_rvalid,
    input  logic                   s_axil_rready,

    output logic irq_done,
    output logic irq_error,

    output job_t [NUM_CTX-1:0] cfg_all_job,
    output logic [NUM_CTX-1:0] cfg_all_ctx_busy,

    output logic                cfg_rd_start_valid,
    input  logic                cfg_rd_start_ready,
    output ctx_t                cfg_rd_start_ctx,
    output logic [CREDIT_W-1:0] cfg_rd_credit,
    input  logic                rd_cfg_credit_take_valid,
    input  logic [         5:0] rd_cfg_credit_take_count,
    output logic                cfg_rd_abort,
    input  logic                rd_cfg_abort_done,

    output logic [MANT_W-1:0] cfg_all_noise_floor_mant,
    output logic [EXP_W-1:0] cfg_all_noise_floor_exp,
    output logic [LLR_CLIP_W-1:0] cfg_llr_clip,

    input  logic                   wr_cfg_done_valid,
    input  done_t                  wr_cfg_done,
    output addr_t                  cfg_wr_comp_base,
    output logic  [RING_IDX_W-1:0] cfg_wr_comp_slot,

    output logic [ ENGINE_MODE_W-1:0] cfg_pm_engine_mode,
    output logic                      cfg_pm_gate_en,
    output logic [     PM_IDLE_W-1:0] cfg_pm_idle,
    output logic [   PM_THRESH_W-1:0] cfg_pm_thresh_low,
    output logic [   PM_THRESH_W-1:0] cfg_pm_thresh_high,
    input  logic [     NUM_GATED-1:0] pm_cfg_gate_open,
    input  logic [ENGINE_COUNT_W-1:0] pm_cfg_engines_active,
    input  logic                      pm_cfg_quiesce,
    input  logic                      pm_all_dfts_enable,
    input  logic                      pm_cfg_load_high
);

  localparam int unsigned WORD_ADDR_W = AXIL_ADDR_W - 2;
  localparam int unsigned RING_RAM_ADDR_W = $clog2(RING_WORDS / 2);
  localparam int unsigned IRQ_W = 5;
  localparam int unsigned CREDIT_SUM_W = CREDIT_W + 1;
  localparam int unsigned COMP_BASE_LSB = $clog2(RECORD_BYTES);

  // register offsets
  localparam logic [AXIL_ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] REG_BUILD = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] REG_VERSION = 12'h008;
  localparam logic [AXIL_ADDR_W-1:0] REG_CTRL = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] REG_STATUS = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_HEAD = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] REG_RING_TAIL = 12'h024;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMP_BASE = 12'h028;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMP_WR = 12'h02C;
  localparam logic [AXIL_ADDR_W-1:0] REG_COMP_RD = 12'h030;
  localparam logic [AXIL_ADDR_W-1:0] REG_INPUT_CREDIT = 12'h034;
  localparam logic [AXIL_ADDR_W-1:0] REG_JOB_SEQ = 12'h038;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_STATUS = 12'h040;
  localparam logic [AXIL_ADDR_W-1:0] REG_IRQ_ENABLE = 12'h044;
  localparam logic [AXIL_ADDR_W-1:0] REG_ERROR_INFO = 12'h048;
  localparam logic [AXIL_ADDR_W-1:0] REG_NOISE_FLOOR = 12'h050;
  localparam logic [AXIL_ADDR_W-1:0] REG_LLR_CLIP = 12'h054;
  localparam logic [AXIL_ADDR_W-1:0] REG_PM_CTRL = 12'h060;
  localparam logic [AXIL_ADDR_W-1:0] REG_PM_IDLE = 12'h064;
  localparam logic [AXIL_ADDR_W-1:0] REG_PM_THRESH = 12'h068;
  localparam logic [AXIL_ADDR_W-1:0] REG_PM_STATUS = 12'h06C;

  // constant and reset values
  localparam logic [AXIL_DATA_W-1:0] ID_VALUE = 32'h414C_5944;
  localparam logic [AXIL_DATA_W-1:0] VERSION_VALUE = 32'h0001_0000;
  localparam logic [MANT_W-1:0] NOISE_MANT_RESET = 16'h0001;
  localparam logic [EXP_W-1:0] NOISE_EXP_RESET = 8'hE2;
  localparam logic [LLR_CLIP_W-1:0] LLR_CLIP_RESET = 7'h7F;
  localparam logic [ENGINE_MODE_W-1:0] ENGINE_MODE_RESET = 2'd2;
  localparam logic [PM_IDLE_W-1:0] PM_IDLE_RESET = 16'd16;
  localparam logic [PM_THRESH_W-1:0] PM_THRESH_LOW_RESET = 16'h0010;
  localparam logic [PM_THRESH_W-1:0] PM_THRESH_HIGH_RESET = 16'h0040;
  localparam logic [CREDIT_W-1:0] CREDIT_MAX = '1;

  // IRQ_STATUS bits
  localparam int unsigned IRQ_DONE = 0;
  localparam int unsigned IRQ_ERROR = 1;
  localparam int unsigned IRQ_ABORT_DONE = 2;
  localparam int unsigned IRQ_RING_ERROR = 3;
  localparam int unsigned IRQ_COMP_ERROR = 4;
  localparam logic [IRQ_W-1:0] IRQ_DONE_MASK = 5'b00101;
  localparam logic [IRQ_W-1:0] IRQ_ERROR_MASK = 5'b11010;

  // CTRL and PM_CTRL bits
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned PM_GATE_EN = 4;
  localparam logic [ENGINE_MODE_W-1:0] ENGINE_MODE_ALL = 2'd2;

  // PM_STATUS bits
  localparam int unsigned PM_STATUS_ENGINES = 16;
  localparam int unsigned PM_STATUS_QUIESCE = 20;
  localparam int unsigned PM_STATUS_DFTS_ON = 21;
  localparam int unsigned PM_STATUS_LOAD_HIGH = 22;

  localparam logic [AXIL_DATA_W-1:0] BUILD_VALUE = {
    16'(PRB_LIMIT),
    2'b00,
    KBEST_MAX >= 16,
    DFTS_EN,
    2'b00,
    2'(NUM_ENGINES),
    4'(NUM_ANTENNAS),
    1'b0,
    3'(NUM_LAYERS)
  };

  logic port_regs_write_valid;
  logic [WORD_ADDR_W-1:0] port_regs_write_addr;
  logic [AXIL_DATA_W-1:0] port_regs_write_data;
  logic regs_port_write_mapped;
  logic [WORD_ADDR_W-1:0] port_regs_read_addr;
  logic [AXIL_DATA_W-1:0] regs_port_read_data;
  logic regs_port_read_mapped;
  logic [1:0] ring_port_bank_free;
  logic [1:0] port_ring_enable;
  logic port_ring_write;
  logic [RING_RAM_ADDR_W-1:0] port_ring_addr;
  logic [AXIL_DATA_W-1:0] port_ring_write_data;
  logic [1:0][AXIL_DATA_W-1:0] ring_port_read_data;

  logic jobs_ring_fetch_start;
  logic [RING_IDX_W-1:0] jobs_ring_fetch_slot;
  ctx_t jobs_ring_fetch_ctx;
  logic jobs_ring_cancel;
  logic ring_jobs_fetch_ready;
  logic ring_check_desc_valid;
  logic [DESC_WORDS-1:0][AXIL_DATA_W-1:0] ring_check_desc;
  logic [RING_IDX_W-1:0] ring_check_slot;
  ctx_t ring_check_ctx;
  logic check_jobs_valid;
  ctx_t check_jobs_ctx;
  job_t check_jobs_job;

  logic [RING_PTR_W-1:0] jobs_regs_head;
  logic [SEQ_W-1:0] jobs_regs_job_seq;
  logic [COMP_PTR_W-1:0] jobs_regs_comp_wr;
  logic jobs_regs_aborting;
  logic jobs_regs_abort_done;
  logic jobs_regs_done;
  logic jobs_regs_error;
  status_e jobs_regs_error_status;
  field_e jobs_regs_error_field;
  logic [RING_IDX_W-1:0] jobs_regs_error_slot;

  logic enable_q;
  logic [RING_PTR_W-1:0] tail_q;
  logic [AXIL_DATA_W-1:COMP_BASE_LSB] comp_base_q;
  logic [COMP_PTR_W-1:0] comp_rd_q;
  logic [CREDIT_W-1:0] credit_q;
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;
  status_e error_status_q;
  field_e error_field_q;
  logic [RING_IDX_W-1:0] error_slot_q;
  logic [MANT_W-1:0] noise_mant_q;
  logic [EXP_W-1:0] noise_exp_q;
  logic [LLR_CLIP_W-1:0] llr_clip_q;
  logic [ENGINE_MODE_W-1:0] engine_mode_q;
  logic gate_en_q;
  logic [ENGINE_MODE_W-1:0] engine_mode_write;
  logic [PM_IDLE_W-1:0] pm_idle_q;
  logic [PM_THRESH_W-1:0] thresh_low_q;
  logic [PM_THRESH_W-1:0] thresh_high_q;
  logic irq_done_q;
  logic irq_error_q;

  logic [AXIL_ADDR_W-1:0] write_offset;
  logic [AXIL_ADDR_W-1:0] read_offset;
  logic write_ctrl;
  logic write_tail;
  logic write_comp_rd;
  logic write_credit;
  logic write_irq_status;
  logic write_irq_enable;
  logic [RING_PTR_W-1:0] new_tail;
  logic [RING_PTR_W-1:0] new_tail_span;
  logic [RING_PTR_W-1:0] old_tail_span;
  logic tail_accept;
  logic [COMP_PTR_W-1:0] new_comp_rd;
  logic comp_rd_accept;
  logic [CREDIT_W-1:0] credit_add;
  logic [CREDIT_W-1:0] credit_take;
  logic [CREDIT_SUM_W-1:0] credit_sum;
  logic [IRQ_W-1:0] irq_set;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_status_next;
  logic [IRQ_W-1:0] irq_enable_next;
  logic ring_empty;
  logic ring_full;

  // AXI4-Lite front end
  aly_cfg_port u_port (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .s_axil_awaddr         (s_axil_awaddr),
      .s_axil_awprot         (s_axil_awprot),
      .s_axil_awvalid        (s_axil_awvalid),
      .s_axil_awready        (s_axil_awready),
      .s_axil_wdata          (s_axil_wdata),
      .s_axil_wstrb          (s_axil_wstrb),
      .s_axil_wvalid         (s_axil_wvalid),
      .s_axil_wready         (s_axil_wready),
      .s_axil_bresp          (s_axil_bresp),
      .s_axil_bvalid         (s_axil_bvalid),
      .s_axil_bready         (s_axil_bready),
      .s_axil_araddr         (s_axil_araddr),
      .s_axil_arprot         (s_axil_arprot),
      .s_axil_arvalid        (s_axil_arvalid),
      .s_axil_arready        (s_axil_arready),
      .s_axil_rdata          (s_axil_rdata),
      .s_axil_rresp          (s_axil_rresp),
      .s_axil_rvalid         (s_axil_rvalid),
      .s_axil_rready         (s_axil_rready),
      .port_regs_write_valid (port_regs_write_valid),
      .port_regs_write_addr  (port_regs_write_addr),
      .port_regs_write_data  (port_regs_write_data),
      .regs_port_write_mapped(regs_port_write_mapped),
      .port_regs_read_addr   (port_regs_read_addr),
      .regs_port_read_data   (regs_port_read_data),
      .regs_port_read_mapped (regs_port_read_mapped),
      .ring_port_bank_free   (ring_port_bank_free),
      .port_ring_enable      (port_ring_enable),
      .port_ring_write       (port_ring_write),
      .port_ring_addr        (port_ring_addr),
      .port_ring_write_data  (port_ring_write_data),
      .ring_port_read_data   (ring_port_read_data)
  );

  // ring RAM and descriptor copy
  aly_cfg_ring u_ring (
      .clk                  (clk),
      .rst_n                (rst_n),
      .jobs_ring_fetch_start(jobs_ring_fetch_start),
      .jobs_ring_fetch_slot (jobs_ring_fetch_slot),
      .jobs_ring_fetch_ctx  (jobs_ring_fetch_ctx),
      .jobs_ring_cancel     (jobs_ring_cancel),
      .ring_jobs_fetch_ready(ring_jobs_fetch_ready),
      .ring_check_desc_valid(ring_check_desc_valid),
      .ring_check_desc      (ring_check_desc),
      .ring_check_slot      (ring_check_slot),
      .ring_check_ctx       (ring_check_ctx),
      .ring_port_bank_free  (ring_port_bank_free),
      .port_ring_enable     (port_ring_enable),
      .port_ring_write      (port_ring_write),
      .port_ring_addr       (port_ring_addr),
      .port_ring_write_data (port_ring_write_data),
      .ring_port_read_data  (ring_port_read_data)
  );

  // descriptor validation
  aly_cfg_check #(
      .NUM_LAYERS(NUM_LAYERS),
      .KBEST_MAX (KBEST_MAX),
      .PRB_LIMIT (PRB_LIMIT),
      .DFTS_EN   (DFTS_EN)
  ) u_check (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ring_check_desc_valid(ring_check_desc_valid),
      .ring_check_desc      (ring_check_desc),
      .ring_check_slot      (ring_check_slot),
      .ring_check_ctx       (ring_check_ctx),
      .jobs_check_cancel    (jobs_ring_cancel),
      .check_jobs_valid     (check_jobs_valid),
      .check_jobs_ctx       (check_jobs_ctx),
      .check_jobs_job       (check_jobs_job)
  );

  // job start, contexts and abort
  aly_cfg_jobs u_jobs (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_jobs_enable       (enable_q),
      .regs_jobs_tail         (tail_q),
      .regs_jobs_comp_rd      (comp_rd_q),
      .regs_jobs_abort_request(write_ctrl && port_regs_write_data[CTRL_ABORT]),
      .jobs_regs_head         (jobs_regs_head),
      .jobs_regs_job_seq      (jobs_regs_job_seq),
      .jobs_regs_comp_wr      (jobs_regs_comp_wr),
      .jobs_regs_aborting     (jobs_regs_aborting),
      .jobs_regs_abort_done   (jobs_regs_abort_done),
      .jobs_regs_done         (jobs_regs_done),
      .jobs_regs_error        (jobs_regs_error),
      .jobs_regs_error_status (jobs_regs_error_status),
      .jobs_regs_error_field  (jobs_regs_error_field),
      .jobs_regs_error_slot   (jobs_regs_error_slot),
      .jobs_ring_fetch_start  (jobs_ring_fetch_start),
      .jobs_ring_fetch_slot   (jobs_ring_fetch_slot),
      .jobs_ring_fetch_ctx    (jobs_ring_fetch_ctx),
      .jobs_ring_cancel       (jobs_ring_cancel),
      .ring_jobs_fetch_ready  (ring_jobs_fetch_ready),
      .check_jobs_valid       (check_jobs_valid),
      .check_jobs_ctx         (check_jobs_ctx),
      .check_jobs_job         (check_jobs_job),
      .cfg_all_job            (cfg_all_job),
      .cfg_all_ctx_busy       (cfg_all_ctx_busy),
      .cfg_rd_start_valid     (cfg_rd_start_valid),
      .cfg_rd_start_ready     (cfg_rd_start_ready),
      .cfg_rd_start_ctx       (cfg_rd_start_ctx),
      .cfg_rd_abort           (cfg_rd_abort),
      .rd_cfg_abort_done      (rd_cfg_abort_done),
      .wr_cfg_done_valid      (wr_cfg_done_valid),
      .wr_cfg_done            (wr_cfg_done)
  );

  // write decode
  assign write_offset = {port_regs_write_addr, 2'b00};
  assign write_ctrl = port_regs_write_valid && (write_offset == REG_CTRL);
  assign write_tail = port_regs_write_valid && (write_offset == REG_RING_TAIL);
  assign write_comp_rd = port_regs_write_valid && (write_offset == REG_COMP_RD);
  assign write_credit = port_regs_write_valid && (write_offset == REG_INPUT_CREDIT);
  assign write_irq_status = port_regs_write_valid && (write_offset == REG_IRQ_STATUS);
  assign write_irq_enable = port_regs_write_valid && (write_offset == REG_IRQ_ENABLE);

  always_comb begin
    case (write_offset)
      REG_ID, REG_BUILD, REG_VERSION, REG_CTRL, REG_STATUS, REG_RING_HEAD, REG_RING_TAIL,
      REG_COMP_BASE, REG_COMP_WR, REG_COMP_RD, REG_INPUT_CREDIT, REG_JOB_SEQ, REG_IRQ_STATUS,
      REG_IRQ_ENABLE, REG_ERROR_INFO, REG_NOISE_FLOOR, REG_LLR_CLIP, REG_PM_CTRL, REG_PM_IDLE,
      REG_PM_THRESH, REG_PM_STATUS:
      regs_port_write_mapped = 1'b1;
      default: regs_port_write_mapped = 1'b0;
    endcase
  end

  // tail write acceptance against the current head
  assign new_tail = port_regs_write_data[RING_PTR_W-1:0];
  assign new_tail_span = new_tail - jobs_regs_head;
  assign old_tail_span = tail_q - jobs_regs_head;
  assign tail_accept = (new_tail_span <= RING_PTR_W'(RING_ENTRIES)) &&
      (new_tail_span >= old_tail_span);

  // COMP_RD moves forward, never past COMP_WR
  assign new_comp_rd = port_regs_write_data[COMP_PTR_W-1:0];
  assign comp_rd_accept = (new_comp_rd - comp_rd_q) <= (jobs_regs_comp_wr - comp_rd_q);

  // store ENGINE_MODE 3 as 2
  assign engine_mode_write = (port_regs_write_data[ENGINE_MODE_W-1:0] == '1) ? ENGINE_MODE_ALL :
      port_regs_write_data[ENGINE_MODE_W-1:0];

  // control registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_q <= 1'b0;
      tail_q <= '0;
      comp_base_q <= '0;
      comp_rd_q <= '0;
      noise_mant_q <= NOISE_MANT_RESET;
      noise_exp_q <= NOISE_EXP_RESET;
      llr_clip_q <= LLR_CLIP_RESET;
      engine_mode_q <= ENGINE_MODE_RESET;
      gate_en_q <= 1'b1;
      pm_idle_q <= PM_IDLE_RESET;
      thresh_low_q <= PM_THRESH_LOW_RESET;
      thresh_high_q <= PM_THRESH_HIGH_RESET;
    end else if (port_regs_write_valid) begin
      case (write_offset)
        REG_CTRL: enable_q <= port_regs_write_data[CTRL_ENABLE];
        REG_RING_TAIL: begin
          if (tail_accept) begin
            tail_q <= new_tail;
          end
        end
        REG_COMP_BASE: comp_base_q <= port_regs_write_data[AXIL_DATA_W-1:COMP_BASE_LSB];
        REG_COMP_RD: begin
          if (comp_rd_accept) begin
            comp_rd_q <= new_comp_rd;
          end
        end
        REG_NOISE_FLOOR: begin
          noise_mant_q <= port_regs_write_data[MANT_W-1:0];
          noise_exp_q  <= port_regs_write_data[MANT_W+:EXP_W];
        end
        REG_LLR_CLIP: llr_clip_q <= port_regs_write_data[LLR_CLIP_W-1:0];
        REG_PM_CTRL: begin
          engine_mode_q <= engine_mode_write;
          gate_en_q <= port_regs_write_data[PM_GATE_EN];
        end
        REG_PM_IDLE: pm_idle_q <= port_regs_write_data[PM_IDLE_W-1:0];
        REG_PM_THRESH: begin
          thresh_low_q  <= port_regs_write_data[PM_THRESH_W-1:0];
          thresh_high_q <= port_regs_write_data[PM_THRESH_W+:PM_THRESH_W];
        end
        default: ;
      endcase
    end
  end

  // Credit taken and credit written in one cycle both apply. The take never
  // exceeds the credit, so only the add can saturate. A completed abort
  // clears the old credit but keeps a write of the same cycle.
  assign credit_add  = write_credit ? port_regs_write_data[CREDIT_W-1:0] : '0;
  assign credit_take = rd_cfg_credit_take_valid ? CREDIT_W'(rd_cfg_credit_take_count) : '0;
  assign credit_sum  = CREDIT_SUM_W'(credit_q - credit_take) + CREDIT_SUM_W'(credit_add);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (jobs_regs_abort_done) begin
      credit_q <= credit_add;
    end else if (write_credit || rd_cfg_credit_take_valid) begin
      credit_q <= credit_sum[CREDIT_W] ? CREDIT_MAX : credit_sum[CREDIT_W-1:0];
    end
  end

  // interrupt status, a new event wins over a clear
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DONE] = jobs_regs_done;
    irq_set[IRQ_ERROR] = jobs_regs_error;
    irq_set[IRQ_ABORT_DONE] = jobs_regs_abort_done;
    irq_set[IRQ_RING_ERROR] = write_tail && !tail_accept;
    irq_set[IRQ_COMP_ERROR] = write_comp_rd && !comp_rd_accept;
  end

  assign irq_clear = write_irq_status ? port_regs_write_data[IRQ_W-1:0] : '0;
  assign irq_status_next = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_next = write_irq_enable ? port_regs_write_data[IRQ_W-1:0] : irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_done_q   <= 1'b0;
      irq_error_q  <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_done_q   <= |(irq_status_next & irq_enable_next & IRQ_DONE_MASK);
      irq_error_q  <= |(irq_status_next & irq_enable_next & IRQ_ERROR_MASK);
    end
  end

  // last record with a status other than OK
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_status_q <= STATUS_OK;
      error_field_q  <= FIELD_NONE;
      error_slot_q   <= '0;
    end else if (jobs_regs_error) begin
      error_status_q <= jobs_regs_error_status;
      error_field_q  <= jobs_regs_error_field;
      error_slot_q   <= jobs_regs_error_slot;
    end
  end

  // read mux
  assign read_offset = {port_regs_read_addr, 2'b00};
  assign ring_empty  = jobs_regs_head == tail_q;
  assign ring_full   = (tail_q - jobs_regs_head) == RING_PTR_W'(RING_ENTRIES);

  always_comb begin
    regs_port_read_mapped = 1'b1;
    regs_port_read_data   = '0;
    case (read_offset)
      REG_ID: regs_port_read_data = ID_VALUE;
      REG_BUILD: regs_port_read_data = BUILD_VALUE;
      REG_VERSION: regs_port_read_data = VERSION_VALUE;
      REG_CTRL: regs_port_read_data[CTRL_ENABLE] = enable_q;
      REG_STATUS: begin
        regs_port_read_data[0] = |cfg_all_ctx_busy;
        regs_port_read_data[1] = jobs_regs_aborting;
        regs_port_read_data[2] = ring_empty;
        regs_port_read_data[3] = ring_full;
        regs_port_read_data[8+:NUM_CTX] = cfg_all_ctx_busy;
      end
      REG_RING_HEAD: regs_port_read_data[RING_PTR_W-1:0] = jobs_regs_head;
      REG_RING_TAIL: regs_port_read_data[RING_PTR_W-1:0] = tail_q;
      REG_COMP_BASE: regs_port_read_data[AXIL_DATA_W-1:COMP_BASE_LSB] = comp_base_q;
      REG_COMP_WR: regs_port_read_data[COMP_PTR_W-1:0] = jobs_regs_comp_wr;
      REG_COMP_RD: regs_port_read_data[COMP_PTR_W-1:0] = comp_rd_q;
      REG_INPUT_CREDIT: regs_port_read_data[CREDIT_W-1:0] = credit_q;
      REG_JOB_SEQ: regs_port_read_data = jobs_regs_job_seq;
      REG_IRQ_STATUS: regs_port_read_data[IRQ_W-1:0] = irq_status_q;
      REG_IRQ_ENABLE: regs_port_read_data[IRQ_W-1:0] = irq_enable_q;
      REG_ERROR_INFO: begin
        regs_port_read_data[2:0] = error_status_q;
        regs_port_read_data[15:8] = error_field_q;
        regs_port_read_data[16+:RING_IDX_W] = error_slot_q;
      end
      REG_NOISE_FLOOR: regs_port_read_data[MANT_W+EXP_W-1:0] = {noise_exp_q, noise_mant_q};
      REG_LLR_CLIP: regs_port_read_data[LLR_CLIP_W-1:0] = llr_clip_q;
      REG_PM_CTRL: begin
        regs_port_read_data[ENGINE_MODE_W-1:0] = engine_mode_q;
        regs_port_read_data[PM_GATE_EN] = gate_en_q;
      end
      REG_PM_IDLE: regs_port_read_data[PM_IDLE_W-1:0] = pm_idle_q;
      REG_PM_THRESH: regs_port_read_data = {thresh_high_q, thresh_low_q};
      REG_PM_STATUS: begin
        regs_port_read_data[NUM_GATED-1:0] = pm_cfg_gate_open;
        regs_port_read_data[PM_STATUS_ENGINES+:ENGINE_COUNT_W] = pm_cfg_engines_active;
        regs_port_read_data[PM_STATUS_QUIESCE] = pm_cfg_quiesce;
        regs_port_read_data[PM_STATUS_DFTS_ON] = pm_all_dfts_enable;
        regs_port_read_data[PM_STATUS_LOAD_HIGH] = pm_cfg_load_high;
      end
      default: regs_port_read_mapped = 1'b0;
    endcase
  end

  // outputs
  assign irq_done = irq_done_q;
  assign irq_error = irq_error_q;
  assign cfg_rd_credit = credit_q;
  assign cfg_all_noise_floor_mant = noise_mant_q;
  assign cfg_all_noise_floor_exp = noise_exp_q;
  assign cfg_llr_clip = llr_clip_q;
  assign cfg_wr_comp_base = {comp_base_q, COMP_BASE_LSB'(0)};
  assign cfg_wr_comp_slot = jobs_regs_comp_wr[RING_IDX_W-1:0];
  assign cfg_pm_engine_mode = engine_mode_q;
  assign cfg_pm_gate_en = gate_en_q;
  assign cfg_pm_idle = pm_idle_q;
  assign cfg_pm_thresh_low = thresh_low_q;
  assign cfg_pm_thresh_high = thresh_high_q;

endmodule
