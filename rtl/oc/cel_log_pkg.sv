package cel_log_pkg;

  import cel_pkg::*;

  localparam int unsigned LOG_DEPTH = 32;
  localparam int unsigned LOG_COUNT_W = $clog2(LOG_DEPTH + 1);
  localparam int unsigned LOG_QUEUE_DEPTH = 2;
  localparam int unsigned LOG_TIERS = 2;
  localparam int unsigned LOG_BINS = 16;
  localparam int unsigned LOG_BIN_W = $clog2(LOG_BINS);
  localparam int unsigned LOG_RUNGS = 18;
  localparam int unsigned LOG_RUNG_W = $clog2(LOG_RUNGS);
  localparam int unsigned LOG_DIES = NUM_CHANNELS * DIES_PER_CHANNEL;
  localparam int unsigned LOG_DIE_W = $clog2(LOG_DIES);
  localparam int unsigned LOG_COUNTER_W = 32;

  localparam int unsigned LOG_MEMORY_W = 6;

  // Epoch of the slot hold, in cycles, for a merge of the given number of sources. A queued event
  // leaves the merge within LOG_QUEUE_DEPTH rounds of the round robin, and the lookups that follow
  // take two more cycles, so the epoch covers both with a few cycles to spare.
  function automatic int unsigned log_hold_epoch(input int unsigned merged);
    return LOG_QUEUE_DEPTH * merged + 4;
  endfunction

  typedef enum logic [3:0] {
    LOG_NONE          = 4'd0,
    LOG_MISCORRECTION = 4'd1,
    LOG_UNCORRECTABLE = 4'd2,
    LOG_ECC_CORRECTED = 4'd3,
    LOG_ECC_FAILED    = 4'd4,
    LOG_READ_ERROR    = 4'd5,
    LOG_BUS_ERROR     = 4'd6,
    LOG_TIMEOUT       = 4'd7,
    LOG_ABORT         = 4'd8,
    LOG_ECC_ERROR     = 4'd9,
    LOG_SKIP          = 4'd10,
    LOG_SOFT_REFUSED  = 4'd11,
    LOG_COPY_BAD      = 4'd12
  } cel_log_kind_e;

  // details and memories are set by the sources at the top level, never read in the log itself
  // verilator lint_off UNUSEDPARAM

  // detail of a read error, as the plane status of the channel port
  localparam logic [3:0] LOG_READ_FLAGGED = 4'd1;
  localparam logic [3:0] LOG_READ_LENGTH = 4'd2;

  // detail of a skip
  localparam logic [3:0] LOG_SKIP_TIER2 = 4'd0;
  localparam logic [3:0] LOG_SKIP_REREAD = 4'd1;

  // detail of a refused soft-data write, the AXI response
  localparam logic [3:0] LOG_SOFT_SLVERR = 4'd2;
  localparam logic [3:0] LOG_SOFT_DECERR = 4'd3;

  // detail of a bus error, timeout or abort reported by the job manager
  localparam logic [3:0] LOG_JOB_READ = 4'd0;
  localparam logic [3:0] LOG_JOB_WRITE = 4'd1;

  // protected memories; an engine or stream index is added to the first identifier of its group
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_FB = 6'd0;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_CODE_TABLE = 6'd12;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_T2_APP = 6'd13;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_T2_MESSAGE = 6'd14;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_T2_DECISION = 6'd15;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_COPY_ENCODER = 6'd16;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_COPY_PRECHECK = 6'd17;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_COPY_CHECKER = 6'd18;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_COPY_T2 = 6'd19;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_T2_EDGE_FIFO = 6'd20;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_T2_REPLAY = 6'd21;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_COPY_T1 = 6'd24;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_T1_EDGE = 6'd32;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_T1_FRAME = 6'd40;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_SEQ_CONTEXT = 6'd44;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_SEQ_STATE = 6'd45;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_SEQ_HOLD = 6'd46;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_SEQ_PENDING = 6'd48;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_ENC_OUT = 6'd56;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_JOB_ENTRY = 6'd57;
  localparam logic [LOG_MEMORY_W-1:0] LOG_MEM_JOB_STAMP = 6'd58;

  // verilator lint_on UNUSEDPARAM

  // tier of a result or an event: 0 when nothing was decoded
  typedef enum logic [1:0] {
    LOG_TIER_NONE = 2'd0,
    LOG_TIER_1    = 2'd1,
    LOG_TIER_2    = 2'd2
  } cel_log_tier_e;

  // one log entry, three register words
  typedef struct packed {
    logic [LOG_MEMORY_W-1:0] memory;
    cel_page_t               page;
    logic [15:0]             tag;
    logic [7:0]              rung;
    logic [2:0]              die;
    logic [2:0]              channel;
    cel_log_tier_e           tier;
    logic [3:0]              detail;
    cel_log_kind_e           kind;
  } cel_log_entry_t;

  localparam int unsigned LOG_ENTRY_W = $bits(cel_log_entry_t);

  // IRQ_STATUS causes of one source's event: [0] ECC corrected, [1] ECC uncorrectable
  function automatic logic [1:0] log_ecc_causes(input logic valid, input cel_log_kind_e kind);
    log_ecc_causes[0] = valid && (kind == LOG_ECC_CORRECTED);
    log_ecc_causes[1] = valid && (kind == LOG_ECC_FAILED);
  endfunction

  // event of a source; with slot_valid the channel, die, page and tag are looked up from the
  // job's slot, the page keeping the source's frame, and job_end also sets the detail of a write
  // job and empties the record
  typedef struct packed {
    cel_log_entry_t    entry;
    logic              slot_valid;
    logic              job_end;
    logic [SLOT_W-1:0] slot;
  } cel_log_event_t;

  // an event in the merge queues, its channel and die already taken from the job's record; the
  // tag and the page are read as it leaves
  typedef struct packed {
    cel_log_entry_t    entry;
    logic              tag_lookup;
    logic              page_lookup;
    logic [SLOT_W-1:0] slot;
  } cel_log_queued_t;

  // job frame held by a frame-buffer slot, given by the sequencer with each plane report
  typedef struct packed {
    cel_fb_slot_t      buffer;
    logic [SLOT_W-1:0] slot;
    logic              frame;
    logic [7:0]        rung;
  } cel_log_owner_t;

  // readers holding a code copy, in the order of the COPY_BAD registers
  // verilator lint_off UNUSEDPARAM
  localparam int unsigned LOG_COPY_ENCODER = 0;
  localparam int unsigned LOG_COPY_PRECHECK = 1;
  localparam int unsigned LOG_COPY_CHECKER = 2;
  localparam int unsigned LOG_COPY_T2 = 3;
  // verilator lint_on UNUSEDPARAM
  localparam int unsigned LOG_COPY_T1 = 4;
  localparam int unsigned LOG_COPIES = LOG_COPY_T1 + NUM_T1;

  function automatic logic [LOG_MEMORY_W-1:0] log_copy_memory(input int unsigned copy);
    if (copy >= LOG_COPY_T1) begin
      return LOG_MEM_COPY_T1 + LOG_MEMORY_W'(copy - LOG_COPY_T1);
    end
    return LOG_MEM_COPY_ENCODER + LOG_MEMORY_W'(copy);
  endfunction

  // result as the sequencer hands it to the job manager, with the tier that decoded it
  typedef struct packed {
    cel_result_t   result;
    cel_log_tier_e tier;
  } cel_log_result_t;

  // register window, offsets within 0x700 to 0x8FF
  localparam logic [APB_ADDR_W-1:0] LOG_A_STATUS = 16'h0700;
  localparam logic [APB_ADDR_W-1:0] LOG_A_DROPPED = 16'h0704;
  localparam logic [APB_ADDR_W-1:0] LOG_A_CTRL = 16'h0708;
  localparam logic [APB_ADDR_W-1:0] LOG_A_REFRESH = 16'h070C;
  localparam logic [APB_ADDR_W-1:0] LOG_A_HIST_CLEAR = 16'h0710;
  localparam logic [APB_ADDR_W-1:0] LOG_A_COPY_BAD0 = 16'h0714;
  localparam logic [APB_ADDR_W-1:0] LOG_A_COPY_BAD1 = 16'h0718;
  localparam logic [APB_ADDR_W-1:0] LOG_A_HEAD = 16'h0720;
  localparam logic [APB_ADDR_W-1:0] LOG_A_RUNG = 16'h0740;
  localparam logic [APB_ADDR_W-1:0] LOG_A_HIST = 16'h0800;
  localparam logic [APB_ADDR_W-1:0] LOG_A_HINTS = 16'h0880;

endpackage
