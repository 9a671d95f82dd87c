package cel_enc_pkg;

  import cel_pkg::*;

  // output buffer: two sectors per channel, one context each
  localparam int unsigned BUF_SLOTS = 2;
  localparam int unsigned NUM_CTX = NUM_CHANNELS * BUF_SLOTS;
  localparam int unsigned CTX_W = $clog2(NUM_CTX);
  localparam int unsigned FRAME_W = (FRAMES_PER_SECTOR > 1) ? $clog2(FRAMES_PER_SECTOR) : 1;
  localparam int unsigned BUF_DEPTH = PAYLOAD_MAX_COLS + MB_MAX;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);

  // column geometry
  localparam int unsigned COL_BYTES = Z / 8;
  localparam int unsigned COL_BYTES_LOG2 = $clog2(COL_BYTES);
  localparam int unsigned COL_BYTES_W = $clog2(COL_BYTES + 1);
  localparam int unsigned DATA_COLS = FRAME_DATA_BYTES / COL_BYTES;
  localparam int unsigned LANE_BITS = 32;
  localparam int unsigned LANES = Z / LANE_BITS;
  localparam int unsigned LANE_W = $clog2(LANES + 1);
  localparam int unsigned BEATS_PER_WORD = Z / CHAN_DATA_W;
  localparam int unsigned BEAT_W = (BEATS_PER_WORD > 1) ? $clog2(BEATS_PER_WORD) : 1;

  // metadata and crc past the data columns
  localparam int unsigned META_W = 7;
  localparam int unsigned META_COLS_MAX =
      (FRAME_META_MAX_BYTES + CRC_BYTES + COL_BYTES - 1) / COL_BYTES;
  localparam int unsigned META_COLS_W = $clog2(META_COLS_MAX + 1);
  localparam int unsigned META_SLOTS_W = $clog2(META_COLS_MAX + 2);
  localparam int unsigned META_OFFSET_W = (COL_BYTES_LOG2 > 0) ? COL_BYTES_LOG2 : 1;

  localparam int unsigned ACCUM_STAGES = 2;
  localparam int unsigned COLMEM_LATENCY = 2;

  typedef enum logic [2:0] {
    CTX_FREE   = 3'd0,
    CTX_QUEUED = 3'd1,
    CTX_ENCODE = 3'd2,
    CTX_READY  = 3'd3,
    CTX_SEND   = 3'd4,
    CTX_DRAIN  = 3'd5,
    CTX_DONE   = 3'd6
  } cel_enc_ctx_state_e;

  // what every stage needs to know about a sector in flight
  typedef struct packed {
    cel_enc_job_t           job;
    logic [MB_W-1:0]        mb;
    logic [SHIFT_W-1:0]     shift_a;
    logic [ROW_W-1:0]       row_mid;
    logic [META_W-1:0]      meta_bytes;
    logic [META_COLS_W-1:0] meta_cols;
    logic [LANE_W-1:0]      tail_lanes;
  } cel_enc_ctx_t;

  // one frame as the fetch issued it
  typedef struct packed {
    logic [CTX_W-1:0]         ctx;
    logic [FRAME_W-1:0]       frame;
    logic [META_W-1:0]        meta_bytes;
    logic [META_OFFSET_W-1:0] meta_offset;
    logic [META_SLOTS_W-1:0]  meta_beats;
    logic [META_SLOTS_W-1:0]  meta_slots;
    logic                     meta_skew;
    logic [META_COLS_W-1:0]   meta_cols;
  } cel_enc_frame_t;

  // payload column position
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [FRAME_W-1:0] frame;
    logic [COL_W-1:0]   col;
    logic               first;
    logic               tail;
    logic               err;
  } cel_enc_col_tag_t;

  // one output-buffer write
  typedef struct packed {
    logic [CTX_W-1:0]      ctx;
    logic [FRAME_W-1:0]    frame;
    logic [BUF_ADDR_W-1:0] addr;
    logic [Z-1:0]          data;
  } cel_enc_buf_wr_t;

  // a frame whose codeword sits complete in its buffer
  typedef struct packed {
    logic [CTX_W-1:0]   ctx;
    logic [FRAME_W-1:0] frame;
    logic               err;
  } cel_enc_commit_t;

endpackage
