package cel_chan_pkg;

  import cel_pkg::*;

  // outstanding requests
  localparam int unsigned CHAN_OUT_DEPTH = 64;
  localparam int unsigned CHAN_OUT_PTR_W = $clog2(CHAN_OUT_DEPTH);
  localparam int unsigned CHAN_OUT_COUNT_W = CHAN_OUT_PTR_W + 1;

  // the read stream is handled in 32-bit units, the granularity of n_tx and P
  localparam int unsigned CHAN_DWORD_W = 32;
  localparam int unsigned CHAN_COL_DWORDS = Z / CHAN_DWORD_W;
  localparam int unsigned CHAN_DW_COUNT_W = 12;

  // one outstanding request
  typedef struct packed {
    logic [SLOT_W-1:0]          slot;
    cel_fb_target_t             target;
    logic [1:0]                 planes;
    logic [COL_W-1:0]           kb;
    logic [CHAN_DW_COUNT_W-1:0] payload_dwords;
    logic [CHAN_DW_COUNT_W-1:0] total_dwords;
    logic                       drop;
  } cel_chan_entry_t;

endpackage
