// Write unit types

package aly_wr_pkg;

  import aly_pkg::*;

  // beats and bursts
  localparam int unsigned BEAT_BYTES = AXI_STRB_W;
  localparam int unsigned BEAT_OFFSET_W = $clog2(BEAT_BYTES);
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_OFFSET_W;
  localparam int unsigned PAGE_BEATS_W = 12 - BEAT_OFFSET_W;
  localparam int unsigned BURST_LEN_W = $clog2(AXI_BURST_MAX);
  localparam int unsigned BEAT_DEPTH = 2 * AXI_BURST_MAX;
  localparam int unsigned BURST_FIFO_DEPTH = 8;
  localparam int unsigned JOB_FIFO_DEPTH = 4;
  localparam int unsigned WRITES_MAX = 16;
  localparam int unsigned WRITE_COUNT_W = 8;

  // codeword byte streams
  localparam int unsigned CW0_BYTES_MAX = LAYERS_MAX * QM_MAX;
  localparam int unsigned CW1_BYTES_MAX = (LAYERS_MAX - LAYERS_MAX / 2) * QM_MAX;
  localparam int unsigned CW_COUNT_W = $clog2(CW0_BYTES_MAX + 1);
  localparam int unsigned BYTE_COUNT_W = 21;

  typedef logic [BEAT_ADDR_W-1:0] beat_addr_t;
  typedef logic [BYTE_COUNT_W-1:0] byte_count_t;

  typedef enum logic [1:0] {
    WRITE_CW0 = 2'd0,
    WRITE_CW1 = 2'd1,
    WRITE_RECORD = 2'd2
  } write_kind_e;

  // one beat as held in a beat buffer, strobed from byte first to byte last
  typedef struct packed {
    logic [BEAT_OFFSET_W-1:0] first;
    logic [BEAT_OFFSET_W-1:0] last;
    logic [AXI_DATA_W-1:0] data;
  } beat_t;

  // a closed burst, or the end-of-job token of a codeword stream
  typedef struct packed {
    logic job_end;
    ctx_t ctx;
    beat_addr_t addr;
    logic [BURST_LEN_W-1:0] last_beat;
  } burst_t;

  // write state of one codeword of a job between its symbols
  typedef struct packed {
    beat_addr_t addr;
    logic [BEAT_OFFSET_W-1:0] fill;
    byte_count_t count;
  } cw_state_t;

  // a demapped item
  typedef struct packed {
    logic marker;
    logic symbol_last;
    ctx_t ctx;
    status_e status;
    field_e field;
    logic [CW_COUNT_W-1:0] count0;
    logic [CW_COUNT_W-1:0] count1;
    llr_t [CW0_BYTES_MAX-1:0] bytes0;
    llr_t [CW1_BYTES_MAX-1:0] bytes1;
  } demap_t;

  // a finished job waiting for its record
  typedef struct packed {
    ctx_t ctx;
    status_e status;
    field_e field;
    byte_count_t bytes0;
    byte_count_t bytes1;
  } job_end_t;

  // completion record contents not held in the context table
  typedef struct packed {
    ctx_t ctx;
    status_e status;
    field_e field;
    logic [2:0] flags;
    byte_count_t bytes0;
    byte_count_t bytes1;
  } record_t;

  // one outstanding write, in issue order
  typedef struct packed {
    logic record;
    ctx_t ctx;
    status_e status;
  } write_tag_t;

endpackage
