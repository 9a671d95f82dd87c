package cel_trk_pkg;

  import cel_pkg::*;

  localparam int unsigned TRK_PAGE_TYPES = 4;
  localparam int unsigned TRK_BITS_W = 16;
  localparam int unsigned TRK_COUNT_W = 16;
  localparam int unsigned TRK_THRESHOLD_W = 16;
  localparam int unsigned TRK_DISPARITY_W = TRK_THRESHOLD_W + 1;
  localparam int unsigned TRK_TERM_W = TRK_THRESHOLD_W + 2;
  localparam int unsigned TRK_SUM_W = TRK_TERM_W + 2;
  localparam int unsigned TRK_EPOCH_W = 4;
  localparam int unsigned TRK_STEPS_MAX = 7;
  localparam int unsigned TRK_STEP_W = $clog2(TRK_STEPS_MAX + 1);

  // The lower page is read at one level and the middle and upper pages at two and four, so only
  // the lower page moves the tracker. Its cells below the level read 1, which makes a surplus of
  // ones mean a level that is too high.
  localparam logic [TRK_PAGE_TYPES-1:0] TRK_PAGE_ODD = 4'b0001;
  localparam logic [TRK_PAGE_TYPES-1:0] TRK_PAGE_INVERTED = 4'b0000;

  // TRACKER fields in the low 28 bits, then the thresholds of steps 2 to 7 from TRACKER_STEP0
  // to TRACKER_STEP2
  typedef struct packed {
    logic [TRK_STEPS_MAX-2:0][TRK_THRESHOLD_W-1:0] step_threshold;
    logic [TRK_STEP_W-1:0]                         max_step;
    logic                       ones_enable;
    logic [3:0]                 ones_shift;
    logic [2:0]                 corrected_shift;
    logic                       enable;
    logic [TRK_THRESHOLD_W-1:0] threshold;
  } cel_trk_cfg_t;

  // a hard read with its precheck verdict
  typedef struct packed {
    logic [CHAN_W-1:0]      channel;
    logic [DIE_W-1:0]       die;
    logic [1:0]             page_type;
    logic [OFFSET_W-1:0]    offset;
    logic [TRK_COUNT_W-1:0] ones;
    logic [TRK_BITS_W-1:0]  bits;
    logic                   erased;
    logic                   failed;
  } cel_trk_read_t;

  // a successful decode of a hard read; retry marks a read-level retry rung, and epoch is the
  // die's epoch latched with the job's base
  typedef struct packed {
    logic [CHAN_W-1:0]      channel;
    logic [DIE_W-1:0]       die;
    logic [1:0]             page_type;
    logic [OFFSET_W-1:0]    offset;
    logic                   retry;
    logic [TRK_EPOCH_W-1:0] epoch;
    logic [TRK_COUNT_W-1:0] corrected_0to1;
    logic [TRK_COUNT_W-1:0] corrected_1to0;
  } cel_trk_success_t;

endpackage
