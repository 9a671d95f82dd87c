package cel_pkg;

  // build parameters
`ifdef CEL_SMALL
  localparam int unsigned Z = 128;
  localparam int unsigned NUM_T1 = 1;
  localparam int unsigned NUM_CHANNELS = 2;
  localparam int unsigned AXI_DATA_W = 128;
  localparam int unsigned FRAMES_PER_SECTOR = 2;
  localparam int unsigned HARD_SLOTS = 4;
  localparam int unsigned RECOVERY_SLOTS = 2;
  localparam int unsigned JOB_SLOTS = 32;
`else
  localparam int unsigned Z = 256;
  localparam int unsigned NUM_T1 = 4;
  localparam int unsigned NUM_CHANNELS = 4;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned FRAMES_PER_SECTOR = 1;
  localparam int unsigned HARD_SLOTS = 16;
  localparam int unsigned RECOVERY_SLOTS = 8;
  localparam int unsigned JOB_SLOTS = 256;
`endif

  localparam int unsigned NUM_T2 = 1;
  localparam int unsigned DIES_PER_CHANNEL = 8;
  localparam int unsigned Z_W = $clog2(Z);
  localparam int unsigned CHAN_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam int unsigned DIE_W = $clog2(DIES_PER_CHANNEL);
  localparam int unsigned SLOT_W = $clog2(JOB_SLOTS);

  // code limits
  localparam int unsigned NUM_CODES = 8;
  localparam int unsigned CODE_W = $clog2(NUM_CODES);
  localparam int unsigned MB_MIN = 8;
  localparam int unsigned MB_MAX = 16;
  localparam int unsigned NB_MAX = 160;
  localparam int unsigned MAX_CIRC = 704;
  localparam int unsigned INFO_WEIGHT_MIN = 3;
  localparam int unsigned INFO_WEIGHT_MAX = 5;
  localparam int unsigned COL_WEIGHT_MAX = 5;
  localparam int unsigned ROW_W = 4;
  localparam int unsigned COL_W = 8;
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned MB_W = 5;
  localparam int unsigned CIRC_W = 10;

  // frame format
  localparam int unsigned SECTOR_BYTES = 4096;
  localparam int unsigned META_MAX_BYTES = 64;
  localparam int unsigned CRC_BYTES = 4;
  localparam int unsigned FRAME_DATA_BYTES = SECTOR_BYTES / FRAMES_PER_SECTOR;
  localparam int unsigned FRAME_META_MAX_BYTES = META_MAX_BYTES / FRAMES_PER_SECTOR;
  localparam int unsigned PAYLOAD_MAX_BITS =
      8 * (FRAME_DATA_BYTES + FRAME_META_MAX_BYTES + CRC_BYTES);
  localparam int unsigned PAYLOAD_MAX_COLS = (PAYLOAD_MAX_BITS + Z - 1) / Z;
  localparam int unsigned FRAME_MAX_BITS = PAYLOAD_MAX_BITS + MB_MAX * Z;
  localparam logic [31:0] SCRAMBLER_TAPS = 32'h8020_0003;
  localparam logic [31:0] CRC32C_POLY = 32'h1EDC_6F41;

  // external interfaces
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 64;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_BEAT_BYTES = AXI_DATA_W / 8;
  localparam int unsigned CHAN_DATA_W = 64;
  localparam int unsigned CHAN_KEEP_W = CHAN_DATA_W / 8;
  localparam int unsigned REQ_ID_W = 8;
  localparam int unsigned OFFSET_W = 8;
  localparam int unsigned SOFT_W = 2;
  localparam int unsigned PLANE_W = 2;

  // descriptor and completion sizes
  localparam int unsigned DESC_BYTES = 64;
  localparam int unsigned DESC_W = DESC_BYTES * 8;
  localparam int unsigned CPL_BYTES = 16;
  localparam int unsigned CPL_W = CPL_BYTES * 8;
  localparam int unsigned RING_LOG2_MIN = 2;
  localparam int unsigned RING_LOG2_MAX = 12;
  localparam int unsigned RING_IDX_W = 16;

  typedef enum logic [7:0] {
    OP_WRITE = 8'd1,
    OP_READ  = 8'd2
  } cel_opcode_e;

  typedef enum logic [7:0] {
    ST_OK             = 8'd0,
    ST_ERASED         = 8'd1,
    ST_UNCORRECTABLE  = 8'd2,
    ST_BAD_DESCRIPTOR = 8'd3,
    ST_BAD_CODE       = 8'd4,
    ST_BUS_ERROR      = 8'd5,
    ST_TIMEOUT        = 8'd6,
    ST_ABORTED        = 8'd7,
    ST_ECC_ERROR      = 8'd8
  } cel_status_e;

  // nand page address
  typedef struct packed {
    logic       frame;
    logic [2:0] unit;
    logic [1:0] page_type;
    logic [9:0] wordline;
    logic [15:0] block;
  } cel_page_t;

  // submission descriptor, byte 0 in bits [7:0]
  typedef struct packed {
    logic [191:0] reserved;
    logic [63:0]  soft_addr;
    logic [63:0]  meta_addr;
    logic [63:0]  data_addr;
    logic [31:0]  reserved_w3;
    cel_page_t    page;
    logic [7:0]   flags;
    logic [7:0]   meta_len;
    logic [15:0]  tag;
    logic [7:0]   die;
    logic [7:0]   channel;
    logic [7:0]   code_id;
    logic [7:0]   opcode;
  } cel_desc_t;

  // completion entry, byte 0 in bits [7:0]
  typedef struct packed {
    logic [31:0] reserved;
    logic [15:0] corrected_1to0;
    logic [15:0] corrected_0to1;
    logic [15:0] corrected_total;
    logic [7:0]  iterations;
    logic [7:0]  rung;
    logic [2:0]  flags_reserved;
    logic        gc;
    logic        refresh_hint;
    logic        miscorrection;
    logic        poison;
    logic        phase;
    logic [7:0]  status;
    logic [15:0] tag;
  } cel_cpl_t;

  localparam int unsigned CPL_INFO_W = 8 + 8 + 16 + 16 + 16 + 1 + 1 + 1;

  // completion request from a unit to the completion writer
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    cel_status_e       status;
    logic              poison;
    logic              miscorrection;
    logic              refresh_hint;
    logic [7:0]        rung;
    logic [7:0]        iterations;
    logic [15:0]       corrected_0to1;
    logic [15:0]       corrected_1to0;
  } cel_result_t;

  // write job handed to the encoder
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic [CODE_W-1:0]     code;
    logic [CHAN_W-1:0]     channel;
    logic [DIE_W-1:0]      die;
    cel_page_t             page;
    logic [6:0]            meta_len;
    logic [AXI_ADDR_W-1:0] data_addr;
    logic [AXI_ADDR_W-1:0] meta_addr;
  } cel_enc_job_t;

  // read job handed to the recovery sequencer
  typedef struct packed {
    logic [SLOT_W-1:0]     slot;
    logic                  gc;
    logic [CODE_W-1:0]     code;
    logic [CHAN_W-1:0]     channel;
    logic [DIE_W-1:0]      die;
    cel_page_t             page;
    logic [6:0]            meta_len;
    logic [AXI_ADDR_W-1:0] data_addr;
    logic [AXI_ADDR_W-1:0] meta_addr;
    logic [AXI_ADDR_W-1:0] soft_addr;
  } cel_read_job_t;

  // code-table broadcast beat
  typedef enum logic [1:0] {
    BC_HEADER = 2'd0,
    BC_ENTRY  = 2'd1,
    BC_COMMIT = 2'd2,
    BC_CANCEL = 2'd3
  } cel_bcast_kind_e;

  typedef struct packed {
    cel_bcast_kind_e    kind;
    logic [CODE_W-1:0]  code;
    logic [MB_W-1:0]    mb;
    logic [COL_W-1:0]   nb;
    logic [CIRC_W-1:0]  count;
    logic [ROW_W-1:0]   row;
    logic [COL_W-1:0]   col;
    logic [SHIFT_W-1:0] shift;
  } cel_bcast_t;

  // one block column of a code, as stored by column-order readers
  typedef struct packed {
    logic               valid;
    logic [ROW_W-1:0]   row;
    logic [SHIFT_W-1:0] shift;
  } cel_col_entry_t;

  typedef cel_col_entry_t [COL_WEIGHT_MAX-1:0] cel_col_word_t;

  typedef struct packed {
    logic [MB_W-1:0]   mb;
    logic [COL_W-1:0]  nb;
    logic [CIRC_W-1:0] count;
  } cel_code_dims_t;

  // read request to a channel sequencer
  typedef struct packed {
    logic [REQ_ID_W-1:0] id;
    logic [DIE_W-1:0]    die;
    cel_page_t           page;
    logic [OFFSET_W-1:0] offset;
    logic [SOFT_W-1:0]   soft_count;
  } cel_read_req_t;

  // read-data stream sideband
  typedef struct packed {
    logic              read_error;
    logic [PLANE_W-1:0] plane;
  } cel_rd_user_t;

  // encoded-data stream sideband
  typedef struct packed {
    logic             poison;
    logic [DIE_W-1:0] die;
    cel_page_t        page;
  } cel_wr_user_t;

  localparam int unsigned RD_USER_W = $bits(cel_rd_user_t);
  localparam int unsigned WR_USER_W = $bits(cel_wr_user_t);
  localparam int unsigned READ_REQ_W = $bits(cel_read_req_t);

  // axi manager client ports
  localparam int unsigned AXI_LEN_W = 12;

  typedef struct packed {
    logic [AXI_ADDR_W-1:0] addr;
    logic [AXI_LEN_W-1:0]  beats;
  } cel_axi_req_t;

  typedef enum logic [1:0] {
    RD_CLIENT_DESC = 2'd0,
    RD_CLIENT_ENC  = 2'd1
  } cel_rd_client_e;

  typedef enum logic [1:0] {
    WR_CLIENT_CPL  = 2'd0,
    WR_CLIENT_DATA = 2'd1,
    WR_CLIENT_SOFT = 2'd2
  } cel_wr_client_e;

  localparam int unsigned NUM_RD_CLIENTS = 2;
  localparam int unsigned NUM_WR_CLIENTS = 2;

  // register file outputs used across units
  typedef struct packed {
    logic [63:0] base;
    logic [3:0]  size_log2;
    logic [RING_IDX_W-1:0] tail;
    logic        enable;
  } cel_sq_cfg_t;

  typedef struct packed {
    logic [63:0] base;
    logic [3:0]  size_log2;
    logic [RING_IDX_W-1:0] head;
    logic        enable;
  } cel_cq_cfg_t;

  typedef struct packed {
    cel_sq_cfg_t host;
    cel_sq_cfg_t gc;
    cel_cq_cfg_t cpl;
    logic [7:0]  gc_guard;
    logic [15:0] timeout_prescale;
    logic [15:0] timeout_host;
    logic [15:0] timeout_gc;
  } cel_job_cfg_t;

  typedef struct packed {
    logic [RING_IDX_W-1:0] host_head;
    logic [RING_IDX_W-1:0] gc_head;
    logic [RING_IDX_W-1:0] cpl_tail;
    logic                  host_halted;
    logic                  gc_halted;
    logic                  cpl_halted;
    logic [SLOT_W:0]       jobs_active;
  } cel_job_status_t;

  // abort, flush and channel reset commands from the register file
  typedef struct packed {
    logic                    abort_tag;
    logic [15:0]             tag;
    logic                    abort_chan;
    logic [NUM_CHANNELS-1:0] chan_mask;
    logic                    flush;
  } cel_abort_cmd_t;

  // encoder result
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    cel_status_e       status;
    logic              dropped;
  } cel_enc_done_t;

  // one beat of a codeword on its way to a channel
  typedef struct packed {
    logic [CHAN_DATA_W-1:0] data;
    logic [CHAN_KEEP_W-1:0] keep;
    logic                   last;
    cel_wr_user_t           user;
  } cel_cw_beat_t;

  // read request from the recovery sequencer to a channel port
  typedef struct packed {
    logic [SLOT_W-1:0]   slot;
    logic [DIE_W-1:0]    die;
    cel_page_t           page;
    logic [OFFSET_W-1:0] offset;
    logic [SOFT_W-1:0]   soft_count;
    logic [15:0]         payload_bits;
    logic [COL_W-1:0]    kb;
    logic [MB_W-1:0]     mb;
  } cel_chan_req_t;

  // one block column of a plane on its way to the frame buffer
  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [PLANE_W-1:0] plane;
    logic [COL_W-1:0]   col;
    logic               last;
    logic [Z-1:0]       data;
  } cel_plane_word_t;

  typedef enum logic [1:0] {
    PLANE_OK        = 2'd0,
    PLANE_READ_ERR  = 2'd1,
    PLANE_LEN_ERR   = 2'd2,
    PLANE_SKIPPED   = 2'd3
  } cel_plane_status_e;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [PLANE_W-1:0] plane;
    cel_plane_status_e  status;
  } cel_plane_done_t;

  // tier-1 frame context and result
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [CODE_W-1:0] code;
    logic [DIE_W-1:0]  die;
    cel_page_t         page;
    logic [7:0]        attempt;
    logic [15:0]       payload_bits;
  } cel_t1_job_t;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              converged;
    logic              stopped;
    logic [7:0]        passes;
    logic [15:0]       corrected_0to1;
    logic [15:0]       corrected_1to0;
  } cel_t1_result_t;

  // read path
  localparam int unsigned FB_BANKS = 8;
  localparam int unsigned FB_PLANE_WORDS = PAYLOAD_MAX_COLS + MB_MAX;
  localparam int unsigned FB_WORD_W = $clog2(FB_PLANE_WORDS + 1);
  localparam int unsigned FB_PLANES = HARD_SLOTS + 3 * RECOVERY_SLOTS;
  localparam int unsigned FB_HARD_SLOT_W = $clog2(HARD_SLOTS);
  localparam int unsigned FB_HARD_COUNT_W = $clog2(HARD_SLOTS + 1);
  localparam int unsigned FB_RECOVERY_SLOT_W = (RECOVERY_SLOTS > 1) ? $clog2(RECOVERY_SLOTS) : 1;
  localparam int unsigned FB_SLOT_W =
      (FB_HARD_SLOT_W > FB_RECOVERY_SLOT_W) ? FB_HARD_SLOT_W : FB_RECOVERY_SLOT_W;
  localparam int unsigned FB_LLR_W = 4;
  localparam int unsigned FB_STREAM_PC = 0;
  localparam int unsigned FB_STREAM_CHECK = 1;
  localparam int unsigned FB_STREAM_SOFT = 2;
  localparam int unsigned FB_STREAM_T1 = 3;
  localparam int unsigned FB_STREAMS = FB_STREAM_T1 + NUM_T1;
  localparam int unsigned PC_ONES_W = 16;
  localparam int unsigned PC_WEIGHT_W = $clog2(MB_MAX * Z + 1);

  // plane destination, carried by the channel port from the request to every word and done
  typedef struct packed {
    logic                          recovery;
    logic [FB_RECOVERY_SLOT_W-1:0] slot;
  } cel_fb_target_t;

  typedef struct packed {
    logic                 recovery;
    logic [FB_SLOT_W-1:0] index;
  } cel_fb_slot_t;

  typedef struct packed {
    logic [SLOT_W-1:0]         slot;
    logic [FB_HARD_SLOT_W-1:0] hard_slot;
  } cel_fb_bind_t;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [PLANE_W-1:0] plane;
    cel_plane_status_e  status;
    logic               held;
    cel_fb_slot_t       buffer;
  } cel_fb_done_t;

  typedef struct packed {
    cel_fb_slot_t       buffer;
    logic [PLANE_W-1:0] plane;
    logic [15:0]        payload_bits;
    logic [COL_W-1:0]   kb;
    logic [MB_W-1:0]    mb;
    logic               free_at_end;
  } cel_fb_rd_req_t;

  typedef struct packed {
    logic [COL_W-1:0] col;
    logic             last;
    logic             ecc_fail;
    logic [Z-1:0]     data;
  } cel_fb_word_t;

  typedef struct packed {
    cel_fb_slot_t      buffer;
    logic [1:0]        planes;
    logic [15:0]       payload_bits;
    logic [COL_W-1:0]  kb;
    logic [MB_W-1:0]   mb;
    logic [CHAN_W-1:0] channel;
    logic [DIE_W-1:0]  die;
    logic              free_at_end;
  } cel_fb_soft_req_t;

  typedef struct packed {
    logic [COL_W-1:0]           col;
    logic                       last;
    logic                       ecc_fail;
    logic [Z-1:0][FB_LLR_W-1:0] llr;
  } cel_fb_llr_word_t;

  typedef enum logic [1:0] {
    PC_DECODE = 2'd0,
    PC_BYPASS = 2'd1,
    PC_SKIP   = 2'd2,
    PC_ERASED = 2'd3
  } cel_pc_verdict_e;

  typedef struct packed {
    logic [SLOT_W-1:0]  slot;
    logic [CODE_W-1:0]  code;
    cel_fb_slot_t       buffer;
    logic [PLANE_W-1:0] plane;
    logic [15:0]        payload_bits;
  } cel_pc_job_t;

  typedef struct packed {
    logic [SLOT_W-1:0]      slot;
    cel_fb_slot_t           buffer;
    cel_pc_verdict_e        verdict;
    logic                   ecc_fail;
    logic [PC_ONES_W-1:0]   ones;
    logic [PC_WEIGHT_W-1:0] weight;
  } cel_pc_result_t;

endpackage
