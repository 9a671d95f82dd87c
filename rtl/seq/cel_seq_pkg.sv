package cel_seq_pkg;

  import cel_pkg::*;
  import cel_oc_pkg::*;
  import cel_trk_pkg::*;
  import cel_log_pkg::*;

  localparam int unsigned ENGINE_W = (NUM_T1 > 1) ? $clog2(NUM_T1) : 1;
  localparam int unsigned RUNG_W = 5;
  localparam int unsigned RETRY_W = 4;
  localparam int unsigned ECC_COUNT_W = 2;
  localparam int unsigned WAIT_LIMIT_W = 5;
  localparam int unsigned RECOVERY_COUNT_W = $clog2(RECOVERY_SLOTS + 1);

  // frames handed to one engine whose result has not been taken: one decoding, one loading
  localparam int unsigned ENGINE_FRAMES = 2;
  localparam int unsigned ENGINE_COUNT_W = $clog2(ENGINE_FRAMES + 1);

  // queue depths
  localparam int unsigned PENDING_DEPTH = JOB_SLOTS;
  localparam int unsigned PENDING_FLOP_MAX_BITS = 1024;
  localparam int unsigned RELEASE_DEPTH = 64;
  localparam int unsigned DECODE_DEPTH = HARD_SLOTS;
  localparam int unsigned RETRY_DECODE_DEPTH = RECOVERY_SLOTS;
  localparam int unsigned T2_WAIT_DEPTH = HARD_SLOTS + RECOVERY_SLOTS;
  localparam int unsigned SLOT_WAIT_DEPTH = JOB_SLOTS * FRAMES_PER_SECTOR;
  localparam int unsigned RECOVERY_ISSUE_DEPTH = RECOVERY_SLOTS;
  localparam int unsigned CHECK_GRANTS = 9;
  localparam int unsigned CHECK_GRANT_W = $clog2(CHECK_GRANTS + 1);
  localparam int unsigned OUT_DEPTH = 5;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned STAMP_W = 8;

  // tier-2 memories that report SECDED events (APP, message, hard decisions)
  localparam int unsigned T2_MEMORIES = 3;

  // own memories that report SECDED events, in this order after the tier-2 ones
  localparam int unsigned SEQ_MEM_CONTEXT = 0;
  localparam int unsigned SEQ_MEM_STATE = 1;
  localparam int unsigned SEQ_MEM_HOLD = 2;
  localparam int unsigned SEQ_MEM_PENDING = 3;
  localparam int unsigned SEQ_MEMORIES = 4;

  // drop search, in groups of this many slots
  localparam int unsigned DROP_GROUP = 16;
  localparam int unsigned DROP_GROUPS = JOB_SLOTS / DROP_GROUP;

  typedef enum logic [3:0] {
    FS_QUEUED      = 4'd0,
    FS_READ        = 4'd1,
    FS_PRECHECK    = 4'd2,
    FS_DECODE_WAIT = 4'd3,
    FS_DECODE      = 4'd4,
    FS_CHECK       = 4'd5,
    FS_DONE        = 4'd6,
    FS_SLOT_WAIT   = 4'd7,
    FS_T2_WAIT     = 4'd8,
    FS_T2          = 4'd9
  } cel_seq_fstate_e;

  localparam int unsigned NUM_FSTATES = 10;

  // frame outcomes, the worse the higher
  typedef enum logic [2:0] {
    OUT_OK            = 3'd0,
    OUT_ERASED        = 3'd1,
    OUT_UNCORRECTABLE = 3'd2,
    OUT_ECC_ERROR     = 3'd3,
    OUT_BUS_ERROR     = 3'd4
  } cel_seq_outcome_e;

  // what a frame holds and where it waits, kept twice so that a job can be ended from either copy
  typedef struct packed {
    cel_seq_fstate_e               state;
    logic [RUNG_W-1:0]             rung;
    logic                          bound;
    logic [FB_HARD_SLOT_W-1:0]     hard_slot;
    logic [ENGINE_W-1:0]           engine;
    logic                          recovery_valid;
    logic [FB_RECOVERY_SLOT_W-1:0] recovery_slot;
    logic [PLANE_W-1:0]            planes_left;
    logic                          skip_held;
  } cel_seq_frame_hold_t;

  // ladder state of one frame
  typedef struct packed {
    cel_seq_frame_hold_t    hold;
    cel_seq_outcome_e       outcome;
    logic [ECC_COUNT_W-1:0] ecc_count;
    logic                   best_valid;
    logic [PC_WEIGHT_W-1:0] best_weight;
    logic [OFFSET_W-1:0]    best_offset;
    logic [OFFSET_W-1:0]    offset;
    logic                   read_failed;
    logic                   soft_valid;
    logic                   tier2;
    cel_log_tier_e          tier;
    logic                   miscorrection;
    logic                   dump;
    logic [7:0]             passes;
    logic [15:0]            corrected_0to1;
    logic [15:0]            corrected_1to0;
  } cel_seq_frame_t;

  typedef cel_seq_frame_t [FRAMES_PER_SECTOR-1:0] cel_seq_frames_t;

  typedef cel_seq_frame_hold_t [FRAMES_PER_SECTOR-1:0] cel_seq_frame_holds_t;

  // ladder state of one job
  typedef struct packed {
    logic [OFFSET_W-1:0]    base;
    logic [TRK_EPOCH_W-1:0] epoch;
    logic                   base_valid;
    logic                   first_out;
    logic [RETRY_W-1:0]     retries;
    logic [SOFT_W-1:0]      soft_count;
    cel_seq_frames_t        frame;
  } cel_seq_state_t;

  typedef struct packed {
    logic [CHAN_W-1:0]    channel;
    logic [RETRY_W-1:0]   retries;
    logic                 first_out;
    cel_seq_frame_holds_t frame;
  } cel_seq_hold_t;

  // descriptor fields kept for the life of the job
  typedef struct packed {
    logic                  gc;
    logic [CODE_W-1:0]     code;
    logic [CHAN_W-1:0]     channel;
    logic [DIE_W-1:0]      die;
    cel_page_t             page;
    logic [6:0]            meta_len;
    logic [AXI_ADDR_W-1:0] data_addr;
    logic [AXI_ADDR_W-1:0] meta_addr;
    logic [AXI_ADDR_W-1:0] soft_addr;
  } cel_seq_ctx_t;

  typedef enum logic [3:0] {
    EV_NONE        = 4'd0,
    EV_DROP        = 4'd1,
    EV_RELEASE     = 4'd2,
    EV_BIND        = 4'd3,
    EV_PLANE       = 4'd4,
    EV_CHECKED     = 4'd5,
    EV_DECODED     = 4'd6,
    EV_T2_DECODED  = 4'd7,
    EV_VERDICT     = 4'd8,
    EV_GRANT       = 4'd9,
    EV_T2_DISPATCH = 4'd10,
    EV_DISPATCH    = 4'd11,
    EV_ISSUE       = 4'd12,
    EV_JOB         = 4'd13
  } cel_seq_event_e;

  // one event of the table, with what its unit reported
  typedef struct packed {
    cel_seq_event_e                kind;
    logic [SLOT_W-1:0]             slot;
    logic                          frame;
    logic [CHAN_W-1:0]             channel;
    logic [ENGINE_W-1:0]           engine;
    logic                          reserved;
    logic                          recovery;
    logic [FB_HARD_SLOT_W-1:0]     buffer;
    logic [FB_RECOVERY_SLOT_W-1:0] recovery_slot;
    logic [PLANE_W-1:0]            plane;
    cel_plane_status_e             plane_status;
    logic                          plane_held;
    cel_pc_verdict_e               verdict;
    logic                          pc_ecc;
    logic [PC_WEIGHT_W-1:0]        weight;
    logic [PC_ONES_W-1:0]          ones;
    logic                          load_ecc;
    logic                          t2_ecc;
    logic                          converged;
    logic                          stopped;
    logic [7:0]                    passes;
    logic [15:0]                   corrected_0to1;
    logic [15:0]                   corrected_1to0;
    logic                          oc_success;
    logic                          oc_dropped;
    logic                          oc_miscorrection;
    logic                          oc_ecc;
    logic                          oc_bus_error;
    logic                          lost;
    logic                          oc_decerr;
  } cel_seq_event_t;

  // frame waiting for an engine
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              frame;
  } cel_seq_frame_ref_t;

  // frame waiting for a recovery slot, with the channel that the slot is charged to
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              frame;
    logic [CHAN_W-1:0] channel;
  } cel_seq_slot_wait_t;

  // one frame for the checker input, from the bypass stream or an engine unload
  typedef struct packed {
    logic                  bypass;
    logic                  tier2;
    logic                  dump;
    logic [AXI_ADDR_W-1:0] soft_addr;
    logic [ENGINE_W-1:0]   engine;
    logic                  forward;
    cel_oc_job_t           job;
  } cel_seq_grant_t;

  // job result before the frames are summed
  typedef struct packed {
    logic [SLOT_W-1:0]                  slot;
    cel_status_e                        status;
    logic                               poison;
    logic                               miscorrection;
    logic [RUNG_W-1:0]                  rung;
    logic [FRAMES_PER_SECTOR-1:0][7:0]  passes;
    logic [FRAMES_PER_SECTOR-1:0][15:0] corrected_0to1;
    logic [FRAMES_PER_SECTOR-1:0][15:0] corrected_1to0;
    cel_log_tier_e                      tier;
  } cel_seq_result_t;

  // a release waits until every plane report that left a channel port before it is taken
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [STAMP_W-1:0] stamp;
  } cel_seq_release_t;

  function automatic logic [15:0] seq_payload_bits(logic [6:0] meta_len);
    logic [6:0] meta;
    meta = (FRAMES_PER_SECTOR > 1) ? (meta_len >> 1) : meta_len;
    return 16'(8 * (FRAME_DATA_BYTES + CRC_BYTES)) + {6'd0, meta, 3'd0};
  endfunction

  // signed read-level offsets, saturated
  function automatic logic [OFFSET_W-1:0] seq_offset_add(logic [OFFSET_W-1:0] base,
                                                         logic [OFFSET_W-1:0] step);
    logic [OFFSET_W:0] sum;
    sum = {base[OFFSET_W-1], base} + {step[OFFSET_W-1], step};
    if (sum[OFFSET_W] != sum[OFFSET_W-1]) begin
      return {sum[OFFSET_W], {(OFFSET_W - 1) {!sum[OFFSET_W]}}};
    end
    return sum[OFFSET_W-1:0];
  endfunction

  function automatic cel_status_e seq_status(cel_seq_outcome_e outcome);
    case (outcome)
      OUT_OK: return ST_OK;
      OUT_ERASED: return ST_ERASED;
      OUT_ECC_ERROR: return ST_ECC_ERROR;
      OUT_BUS_ERROR: return ST_BUS_ERROR;
      default: return ST_UNCORRECTABLE;
    endcase
  endfunction

endpackage
