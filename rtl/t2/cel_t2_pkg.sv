package cel_t2_pkg;

  import cel_pkg::*;

  // number formats
  localparam int unsigned LLR_W = FB_LLR_W;
  localparam int unsigned APP_W = 8;
  localparam int unsigned STORE_W = 9;
  localparam int unsigned MSG_W = 6;
  localparam int unsigned Q_W = 9;
  localparam int unsigned MAG_W = 8;
  localparam int unsigned NORM_W = 4;
  localparam int unsigned RELAX_W = 2;
  localparam logic [APP_W-1:0] APP_MAX = 8'sd127;
  localparam logic [MAG_W-1:0] MAG_START = 8'd255;

  // pairs and banks
  localparam int unsigned SLOTS = 2;
  localparam int unsigned LIST_LEN = NB_MAX / SLOTS;
  localparam int unsigned LIST_COUNT_W = $clog2(LIST_LEN + 1);
  localparam int unsigned PAIR_W = $clog2(LIST_LEN);
  localparam int unsigned POS_W = PAIR_W + 1;
  localparam int unsigned BANK_WORDS = NB_MAX / SLOTS;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_WORDS);
  localparam int unsigned MSG_WORDS = (MAX_CIRC + 1) / SLOTS;
  localparam int unsigned MSG_ADDR_W = $clog2(MSG_WORDS);
  localparam int unsigned LIST_ENTRY_W = (COL_W - 1) + SHIFT_W;
  localparam int unsigned ROWS_W = $clog2(MB_MAX);

  // pass-1 values of one edge kept for pass 2, a row and one pair of the next layer
  localparam int unsigned EDGE_W = Q_W + STORE_W;
  localparam int unsigned FIFO_DEPTH = LIST_LEN + 1;
  localparam int unsigned FIFO_ADDR_W = $clog2(FIFO_DEPTH);

  // layer and iteration counters
  localparam int unsigned ITER_W = 8;
  localparam int unsigned LAYER_W = ITER_W + ROWS_W;

  // pipeline
  localparam int unsigned SHIFT_STAGES = 2;
  localparam int unsigned P1_STAGES = 7;
  localparam int unsigned P2_STAGES = 14;
  localparam int unsigned P2_DECIDE = 11;
  localparam int unsigned P2_WRITE = 13;
  localparam int unsigned READ_STAGE = 2;
  localparam int unsigned FIFO_STAGE = 4;
  localparam int unsigned FIFO_DATA_STAGE = 5;

  // The read of a pass-1 pair follows its issue by a cycle, so a column is released five stages
  // before its write and read no earlier than three cycles before it, which the bypass covers.
  localparam int unsigned P2_RELEASE = P2_WRITE - READ_STAGE - 3;
  localparam int unsigned PREFETCH_DEPTH = 5;
  localparam int unsigned REPLAY_DEPTH = 2 * LIST_LEN + PREFETCH_DEPTH;

  // frame context from the sequencer
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [CODE_W-1:0] code;
    logic [15:0]       payload_bits;
    logic              relaxed;
  } cel_t2_job_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              converged;
    logic              stopped;
    logic              ecc_fail;
    logic              load_ecc_fail;
    logic [7:0]        iterations;
    logic [15:0]       corrected_0to1;
    logic [15:0]       corrected_1to0;
  } cel_t2_result_t;

  // One issued pair, slot 0 on an even column and slot 1 on an odd one. The message of slot s
  // sits in bank s, or in bank 1 - s when mswap is set, at maddr of its bank.
  typedef struct packed {
    logic [LAYER_W-1:0]               layer;
    logic                             first_iter;
    logic                             first;
    logic                             last;
    logic [PAIR_W-1:0]                pair;
    logic [SLOTS-1:0]                 active;
    logic [SLOTS-1:0]                 tail;
    logic [SLOTS-1:0][COL_W-1:0]      col;
    logic [SLOTS-1:0][Z_W-1:0]        shift;
    logic                             mswap;
    logic [SLOTS-1:0][MSG_ADDR_W-1:0] maddr;
  } cel_t2_pair_t;

  // row result of pass 1, per check
  typedef struct packed {
    logic [MAG_W-1:0] min1;
    logic [MAG_W-1:0] min2;
    logic [POS_W-1:0] idx;
    logic             sign;
  } cel_t2_row_t;

  // message of a stored value, rounded to nearest with ties away from zero
  function automatic logic [MSG_W-1:0] message_of(logic [STORE_W-1:0] stored);
    logic [STORE_W-1:0] magnitude;
    logic [  MSG_W-1:0] rounded;
    magnitude = stored[STORE_W-1] ? -stored : stored;
    rounded   = MSG_W'((magnitude + STORE_W'(4)) >> 3);
    return stored[STORE_W-1] ? -rounded : rounded;
  endfunction

  // saturate a sum to the symmetric APP range
  function automatic logic [APP_W-1:0] app_of(logic signed [Q_W:0] sum);
    if (sum > 10'sd127) begin
      return APP_MAX;
    end else if (sum < -10'sd127) begin
      return -APP_MAX;
    end
    return sum[APP_W-1:0];
  endfunction

endpackage
