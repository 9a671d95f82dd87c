module cel_top
  import cel_pkg::*;
  import cel_oc_pkg::*;
  import cel_trk_pkg::*;
  import cel_log_pkg::*;
  import cel_t2_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_irq,

    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_awlock,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    output logic                  o_axi_arlock,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    output logic [NUM_CHANNELS-1:0]                  o_rreq_valid,
    input  logic [NUM_CHANNELS-1:0]                  i_rreq_ready,
    output logic [NUM_CHANNELS-1:0][   REQ_ID_W-1:0] o_rreq_id,
    output logic [NUM_CHANNELS-1:0][      DIE_W-1:0] o_rreq_die,
    output logic [NUM_CHANNELS-1:0][           31:0] o_rreq_page,
    output logic [NUM_CHANNELS-1:0][   OFFSET_W-1:0] o_rreq_offset,
    output logic [NUM_CHANNELS-1:0][     SOFT_W-1:0] o_rreq_soft,
    input  logic [NUM_CHANNELS-1:0]                  i_rd_tvalid,
    output logic [NUM_CHANNELS-1:0]                  o_rd_tready,
    input  logic [NUM_CHANNELS-1:0][CHAN_DATA_W-1:0] i_rd_tdata,
    input  logic [NUM_CHANNELS-1:0]                  i_rd_tlast,
    input  logic [NUM_CHANNELS-1:0][   REQ_ID_W-1:0] i_rd_tid,
    input  logic [NUM_CHANNELS-1:0][  RD_USER_W-1:0] i_rd_tuser,
    output logic [NUM_CHANNELS-1:0]                  o_wr_tvalid,
    input  logic [NUM_CHANNELS-1:0]                  i_wr_tready,
    output logic [NUM_CHANNELS-1:0][CHAN_DATA_W-1:0] o_wr_tdata,
    output logic [NUM_CHANNELS-1:0][CHAN_KEEP_W-1:0] o_wr_tkeep,
    output logic [NUM_CHANNELS-1:0]                  o_wr_tlast,
    output logic [NUM_CHANNELS-1:0][  WR_USER_W-1:0] o_wr_tuser
);

  // code-copy readers
  localparam int unsigned READER_ENC = 0;
  localparam int unsigned READER_PC = 1;
  localparam int unsigned READER_OC = 2;
  localparam int unsigned READER_T1 = 3;
  localparam int unsigned READER_T2 = READER_T1 + NUM_T1;
  localparam int unsigned NUM_READERS = READER_T2 + 1;

  // axi client indices
  localparam int unsigned RD_DESC = 32'(RD_CLIENT_DESC);
  localparam int unsigned RD_ENC = 32'(RD_CLIENT_ENC);
  localparam int unsigned WR_CPL = 32'(WR_CLIENT_CPL);
  localparam int unsigned WR_DATA = 32'(WR_CLIENT_DATA);

  // error log sources: the sequencer with the tier-2 memories and its own, each frame-buffer
  // reader, the encoder, the job manager's tables and job ends, each tier-1 engine, the tier-2
  // code copy, edge FIFO and replay queue
  localparam int unsigned LOG_SRC_SEQ = 0;
  localparam int unsigned T2_MEMORIES = cel_seq_pkg::T2_MEMORIES;
  localparam int unsigned SEQ_MEMORIES = cel_seq_pkg::SEQ_MEMORIES;
  localparam int unsigned LOG_SEQ_EVENTS = 1 + T2_MEMORIES + SEQ_MEMORIES;
  localparam int unsigned LOG_SRC_FB = LOG_SRC_SEQ + LOG_SEQ_EVENTS;
  localparam int unsigned LOG_SRC_ENC_COPY = LOG_SRC_FB + FB_STREAMS;
  localparam int unsigned LOG_SRC_ENC_BUF = LOG_SRC_ENC_COPY + 1;
  localparam int unsigned LOG_SRC_PC_COPY = LOG_SRC_ENC_BUF + 1;
  localparam int unsigned LOG_SRC_OC_COPY = LOG_SRC_PC_COPY + 1;
  localparam int unsigned LOG_SRC_CODE = LOG_SRC_OC_COPY + 1;
  localparam int unsigned LOG_SRC_JOB_ENTRY = LOG_SRC_CODE + 1;
  localparam int unsigned LOG_SRC_JOB_STAMP = LOG_SRC_JOB_ENTRY + 1;
  localparam int unsigned LOG_SRC_JOB_END = LOG_SRC_JOB_STAMP + 1;
  localparam int unsigned LOG_SRC_T1 = LOG_SRC_JOB_END + 1;
  localparam int unsigned LOG_T1_EVENTS = 3;
  localparam int unsigned LOG_SRC_T2_COPY = LOG_SRC_T1 + LOG_T1_EVENTS * NUM_T1;
  localparam int unsigned LOG_SRC_T2_QUEUE = LOG_SRC_T2_COPY + 1;
  localparam int unsigned LOG_SOURCES = LOG_SRC_T2_QUEUE + 2;

  // register file
  logic                                                       ct_valid;
  logic                                                       ct_write;
  logic             [         APB_ADDR_W-1:0]                 ct_addr;
  logic             [         APB_DATA_W-1:0]                 ct_wdata;
  logic                                                       ct_ready;
  logic             [         APB_DATA_W-1:0]                 ct_rdata;
  logic                                                       ct_err;
  cel_job_cfg_t                                               job_cfg;
  cel_job_status_t                                            job_status;
  cel_abort_cmd_t                                             abort;
  logic             [       NUM_CHANNELS-1:0]                 chan_reset;
  logic             [                    5:0]                 chan_credits;
  logic             [                    9:0]                 irq_events;
  logic             [                    3:0]                 job_irq_events;

  // decode settings
  logic             [                    2:0]                 t1_k;
  logic             [                    1:0]                 t1_beta;
  logic             [                    2:0]                 t1_alpha;
  logic             [                    7:0]                 t1_iter_cap;
  logic             [                   31:0]                 t1_seed;
  logic             [                   15:0]                 erased_threshold;
  logic             [                   15:0]                 skip_threshold;
  logic             [                   31:0]                 llr_table          [NUM_CHANNELS] [8];
  logic             [                    7:0]                 rl_offset          [NUM_CHANNELS] [8];
  logic             [                   15:0]                 t2_ctrl;
  logic             [                    4:0]                 t2_wait_limit;
  logic             [      FB_HARD_COUNT_W-1:0]                 hard_share;
  logic             [                   15:0]                 ladder;
  logic             [                    7:0]                 retry_table        [          16];

  // code table
  logic                                                       bcast_valid;
  cel_bcast_t                                                 bcast;
  logic             [        NUM_READERS-1:0]                 bcast_ack;
  logic             [          NUM_CODES-1:0]                 code_enabled;
  cel_code_dims_t                                             code_dims          [   NUM_CODES];
  logic                                                       code_refused;
  logic                                                       inuse_inc;
  logic             [             CODE_W-1:0]                 inuse_inc_code;
  logic                                                       inuse_dec;
  logic             [             CODE_W-1:0]                 inuse_dec_code;

  // axi clients
  logic             [     NUM_RD_CLIENTS-1:0]                 rd_req_valid;
  logic             [     NUM_RD_CLIENTS-1:0]                 rd_req_ready;
  cel_axi_req_t     [     NUM_RD_CLIENTS-1:0]                 rd_req;
  logic             [     NUM_RD_CLIENTS-1:0]                 rd_valid;
  logic             [         AXI_DATA_W-1:0]                 rd_data;
  logic             [     NUM_RD_CLIENTS-1:0]                 rd_last;
  logic                                                       rd_err;
  logic             [     NUM_WR_CLIENTS-1:0]                 wr_req_valid;
  logic             [     NUM_WR_CLIENTS-1:0]                 wr_req_ready;
  cel_axi_req_t     [     NUM_WR_CLIENTS-1:0]                 wr_req;
  logic             [     NUM_WR_CLIENTS-1:0]                 wr_dvalid;
  logic             [     NUM_WR_CLIENTS-1:0]                 wr_dready;
  logic             [     NUM_WR_CLIENTS-1:0][AXI_DATA_W-1:0] wr_data;
  logic             [     NUM_WR_CLIENTS-1:0][AXI_STRB_W-1:0] wr_strb;
  logic             [     NUM_WR_CLIENTS-1:0]                 wr_dlast;
  logic             [     NUM_WR_CLIENTS-1:0]                 wr_resp_valid;
  logic             [     NUM_WR_CLIENTS-1:0]                 wr_resp_ready;
  logic             [     NUM_WR_CLIENTS-1:0]                 wr_resp_err;
  logic             [     NUM_WR_CLIENTS-1:0]                 wr_resp_decerr;
  logic                                                       axi_busy;

  // write jobs
  logic                                                       enc_job_valid;
  logic                                                       enc_job_ready;
  cel_enc_job_t                                               enc_job;
  logic                                                       enc_drop;
  logic             [             SLOT_W-1:0]                 enc_drop_slot;
  logic                                                       enc_done_valid;
  logic                                                       enc_done_ready;
  cel_enc_done_t                                              enc_done;
  logic             [       NUM_CHANNELS-1:0]                 cw_valid;
  logic             [       NUM_CHANNELS-1:0]                 cw_ready;
  cel_cw_beat_t     [       NUM_CHANNELS-1:0]                 cw;
  logic             [       NUM_CHANNELS-1:0]                 cw_sent;

  // read jobs
  logic                                                       rd_job_valid;
  logic                                                       rd_job_ready;
  cel_read_job_t                                              rd_job;
  logic                                                       rd_drop;
  logic             [             SLOT_W-1:0]                 rd_drop_slot;
  logic                                                       rd_result_valid;
  logic                                                       rd_result_ready;
  cel_result_t                                                rd_result;

  // read requests and planes
  logic             [       NUM_CHANNELS-1:0]                 chan_req_valid;
  logic             [       NUM_CHANNELS-1:0]                 chan_req_ready;
  cel_chan_req_t    [       NUM_CHANNELS-1:0]                 chan_req;
  cel_fb_target_t   [       NUM_CHANNELS-1:0]                 chan_req_target;
  logic             [       NUM_CHANNELS-1:0]                 chan_drop;
  logic             [       NUM_CHANNELS-1:0][    SLOT_W-1:0] chan_drop_slot;
  logic             [       NUM_CHANNELS-1:0]                 drop_release;
  logic             [       NUM_CHANNELS-1:0][    SLOT_W-1:0] drop_release_slot;
  logic             [       NUM_CHANNELS-1:0]                 plane_word_valid;
  logic             [       NUM_CHANNELS-1:0]                 plane_word_ready;
  cel_plane_word_t  [       NUM_CHANNELS-1:0]                 plane_word;
  cel_fb_target_t   [       NUM_CHANNELS-1:0]                 plane_word_target;
  logic             [       NUM_CHANNELS-1:0]                 port_done_valid;
  logic             [       NUM_CHANNELS-1:0]                 port_done_ready;
  cel_plane_done_t  [       NUM_CHANNELS-1:0]                 port_done;
  cel_fb_target_t   [       NUM_CHANNELS-1:0]                 port_done_target;

  // frame buffer reports and streams
  logic                                                       binding_valid;
  logic                                                       binding_ready;
  cel_fb_bind_t                                               binding;
  logic                                                       plane_valid;
  logic                                                       plane_ready;
  cel_fb_done_t                                               plane;
  logic                                                       free_valid;
  logic                                                       free_ready;
  logic             [     FB_HARD_SLOT_W-1:0]                 free_slot;
  logic                                                       fb_pc_req_valid;
  logic                                                       fb_pc_req_ready;
  cel_fb_rd_req_t                                             fb_pc_req;
  logic                                                       fb_pc_valid;
  logic                                                       fb_pc_ready;
  cel_fb_word_t                                               fb_pc;
  logic             [             NUM_T1-1:0]                 fb_t1_req_valid;
  logic             [             NUM_T1-1:0]                 fb_t1_req_ready;
  cel_fb_rd_req_t   [             NUM_T1-1:0]                 fb_t1_req;
  logic             [             NUM_T1-1:0]                 fb_t1_valid;
  logic             [             NUM_T1-1:0]                 fb_t1_ready;
  cel_fb_word_t     [             NUM_T1-1:0]                 fb_t1;
  logic                                                       fb_check_req_valid;
  logic                                                       fb_check_req_ready;
  cel_fb_rd_req_t                                             fb_check_req;
  logic                                                       fb_check_valid;
  logic                                                       fb_check_ready;
  cel_fb_word_t                                               fb_check;
  logic                                                       fb_soft_req_valid;
  logic                                                       fb_soft_req_ready;
  cel_fb_soft_req_t                                           fb_soft_req;
  logic                                                       fb_soft_valid;
  logic                                                       fb_soft_ready;
  cel_fb_llr_word_t                                           fb_soft;
  logic             [         FB_STREAMS-1:0]                 ecc_corrected;
  logic             [         FB_STREAMS-1:0]                 ecc_uncorrectable;
  cel_fb_slot_t     [         FB_STREAMS-1:0]                 ecc_buffer;

  // ecc events by memory
  logic                                                       enc_copy_corrected;
  logic                                                       enc_copy_failed;
  logic             [          NUM_CODES-1:0]                 enc_copy_bad;
  logic             [             SLOT_W-1:0]                 enc_copy_slot;
  logic                                                       enc_buf_corrected;
  logic                                                       enc_buf_failed;
  logic                                                       pc_copy_corrected;
  logic                                                       pc_copy_failed;
  logic             [          NUM_CODES-1:0]                 pc_copy_bad;
  cel_fb_slot_t                                               pc_copy_buffer;
  logic             [             SLOT_W-1:0]                 pc_copy_slot;
  logic                                                       pc_copy_frame;
  logic             [                    7:0]                 pc_copy_rung;
  logic                                                       oc_copy_corrected;
  logic                                                       oc_copy_failed;
  logic             [          NUM_CODES-1:0]                 oc_copy_bad;
  logic             [             SLOT_W-1:0]                 oc_copy_slot;
  logic                                                       oc_copy_frame;
  logic             [                    7:0]                 oc_copy_rung;
  logic                                                       code_ecc_corrected;
  logic                                                       code_ecc_failed;
  logic             [             CODE_W-1:0]                 code_ecc_code;
  logic                                                       job_entry_ecc_corrected;
  logic                                                       job_entry_ecc_failed;
  logic             [             SLOT_W-1:0]                 job_entry_ecc_slot;
  logic                                                       job_stamp_ecc_corrected;
  logic                                                       job_stamp_ecc_failed;
  logic             [             NUM_T1-1:0]                 t1_edge_error;
  logic             [             NUM_T1-1:0]                 t1_frame_error;
  logic             [             NUM_T1-1:0]                 t1_copy_corrected;
  logic             [             NUM_T1-1:0]                 t1_copy_failed;
  logic             [             NUM_T1-1:0][ NUM_CODES-1:0] t1_copy_bad;
  logic             [             NUM_T1-1:0][    SLOT_W-1:0] t1_copy_slot;
  logic             [             NUM_T1-1:0]                 t1_copy_frame;
  logic             [             NUM_T1-1:0][           7:0] t1_copy_rung;
  logic                                                       t2_copy_corrected;
  logic                                                       t2_copy_failed;
  logic             [          NUM_CODES-1:0]                 t2_copy_bad;
  logic             [                    1:0]                 t2_queue_corrected;
  logic             [                    1:0]                 t2_queue_failed;
  logic                                                       job_end_valid;
  logic             [             SLOT_W-1:0]                 job_end_slot;
  cel_status_e                                                job_end_status;
  logic             [                    7:0]                 job_end_rung;
  logic                                                       job_end_write;

  // precheck
  logic                                                       pc_job_valid;
  logic                                                       pc_job_ready;
  cel_pc_job_t                                                pc_job;
  logic                                                       pc_result_valid;
  logic                                                       pc_result_ready;
  cel_pc_result_t                                             pc_result;

  // tier-1 engines
  logic             [             NUM_T1-1:0]                 t1_load_valid;
  logic             [             NUM_T1-1:0]                 t1_load_ready;
  cel_t1_job_t      [             NUM_T1-1:0]                 t1_load_job;
  logic             [             NUM_T1-1:0][           7:0] t1_load_col;
  logic             [             NUM_T1-1:0][         Z-1:0] t1_load_data;
  logic             [             NUM_T1-1:0]                 t1_load_last;
  logic             [             NUM_T1-1:0]                 t1_stop;
  logic             [             NUM_T1-1:0][    SLOT_W-1:0] t1_stop_slot;
  logic             [             NUM_T1-1:0]                 t1_result_valid;
  logic             [             NUM_T1-1:0]                 t1_result_ready;
  cel_t1_result_t   [             NUM_T1-1:0]                 t1_result;
  logic             [             NUM_T1-1:0]                 t1_unload_valid;
  logic             [             NUM_T1-1:0]                 t1_unload_ready;
  logic             [             NUM_T1-1:0][         Z-1:0] t1_unload_data;
  logic             [             NUM_T1-1:0]                 t1_unload_last;
  logic             [             NUM_T1-1:0][    SLOT_W-1:0] t1_unload_slot;

  // tier-2 engine
  logic                                                       t2_load_valid;
  logic                                                       t2_load_ready;
  cel_t2_job_t                                                t2_load_job;
  cel_fb_llr_word_t                                           t2_load_word;
  logic                                                       t2_stop;
  logic             [             SLOT_W-1:0]                 t2_stop_slot;
  logic                                                       t2_result_valid;
  logic                                                       t2_result_ready;
  cel_t2_result_t                                             t2_result;
  logic                                                       t2_unload_valid;
  logic                                                       t2_unload_ready;
  logic             [                  Z-1:0]                 t2_unload_data;
  logic                                                       t2_unload_last;
  logic             [             SLOT_W-1:0]                 t2_unload_slot;
  logic                                                       t2_unload_ecc_fail;

  // output checker
  logic                                                       oc_word_valid;
  logic                                                       oc_word_ready;
  cel_oc_word_t                                               oc_word;
  cel_oc_job_t                                                oc_job;
  logic                                                       oc_drop;
  logic             [             SLOT_W-1:0]                 oc_drop_slot;
  logic                                                       oc_result_valid;
  logic                                                       oc_result_ready;
  cel_oc_result_t                                             oc_result;
  logic                                                       miscorrection;

  // read-level tracker and error log
  cel_trk_cfg_t                                               tracker_cfg;
  logic             [        TRK_EPOCH_W-1:0]                 rl_epoch       [NUM_CHANNELS][8];
  logic                                                       trk_read_valid;
  cel_trk_read_t                                              trk_read;
  logic                                                       trk_success_valid;
  cel_trk_success_t                                           trk_success;
  logic             [     LOG_SEQ_EVENTS-1:0]                 seq_log_valid;
  cel_log_event_t                                             seq_log_event  [LOG_SEQ_EVENTS];
  logic                                                       fb_owner_valid;
  cel_log_owner_t                                             fb_owner;
  logic             [         FB_STREAMS-1:0]                 fb_log_valid;
  cel_log_event_t                                             fb_log_event   [FB_STREAMS];
  cel_oc_dump_job_t                                           oc_dump_job;
  cel_fb_llr_word_t                                           oc_dump;
  logic             [        T2_MEMORIES-1:0]                 t2_ecc_corrected;
  logic             [        T2_MEMORIES-1:0]                 t2_ecc_failed;
  logic                                                       rl_write;
  logic             [             CHAN_W-1:0]                 rl_channel;
  logic             [              DIE_W-1:0]                 rl_die;
  logic             [           OFFSET_W-1:0]                 rl_value;
  logic                                                       log_reg_valid;
  logic                                                       log_reg_write;
  logic             [         APB_ADDR_W-1:0]                 log_reg_addr;
  logic             [         APB_DATA_W-1:0]                 log_reg_wdata;
  logic                                                       log_reg_ready;
  logic             [         APB_DATA_W-1:0]                 log_reg_rdata;
  logic                                                       log_reg_err;
  logic                                                       seq_valid;
  logic                                                       seq_ready;
  cel_log_result_t                                            seq_result;
  logic             [        LOG_SOURCES-1:0]                 log_valid;
  cel_log_event_t                                             log_event      [LOG_SOURCES];
  logic             [                    1:0]                 log_irq_events;
  logic             [                    1:0]                 ecc_causes;
  logic             [             SLOT_W-1:0]                 tag_slot;
  logic             [                   15:0]                 tag;
  logic                                                       job_post_valid;
  logic             [             SLOT_W-1:0]                 job_post_slot;
  logic                                                       job_alloc_valid;
  logic             [             SLOT_W-1:0]                 job_alloc_slot;
  logic             [          JOB_SLOTS-1:0]                 slot_draining;
  logic             [          NUM_CODES-1:0]                 copy_bad       [LOG_COPIES];
  cel_log_event_t                                             copy_job       [LOG_COPIES];
  cel_log_event_t                                             t2_frame;
  cel_log_event_t                                             oc_copy_job;
  cel_log_event_t                                             t1_copy_job    [NUM_T1];

  // external handshakes, checked for stability
  logic             [AXI_ID_W+AXI_ADDR_W+7:0]                 aw_payload;
  logic             [AXI_DATA_W+AXI_STRB_W:0]                 w_payload;
  logic             [AXI_ID_W+AXI_ADDR_W+7:0]                 ar_payload;

  assign aw_payload = {o_axi_awid, o_axi_awaddr, o_axi_awlen};
  assign w_payload  = {o_axi_wdata, o_axi_wstrb, o_axi_wlast};
  assign ar_payload = {o_axi_arid, o_axi_araddr, o_axi_arlen};

  // bits 11:10 of T2_CTRL are reserved
  logic unused_t2_ctrl;

  assign unused_t2_ctrl = ^t2_ctrl[11:10];

  // interrupt causes
  assign miscorrection = oc_result_valid && oc_result_ready && oc_result.miscorrection;
  assign irq_events = {
    log_irq_events, miscorrection, ecc_causes, code_refused, job_irq_events
  };

  cel_regs u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_pready          (o_pready),
      .o_prdata          (o_prdata),
      .o_pslverr         (o_pslverr),
      .o_ct_valid        (ct_valid),
      .o_ct_write        (ct_write),
      .o_ct_addr         (ct_addr),
      .o_ct_wdata        (ct_wdata),
      .i_ct_ready        (ct_ready),
      .i_ct_rdata        (ct_rdata),
      .i_ct_err          (ct_err),
      .o_log_valid       (log_reg_valid),
      .o_log_write       (log_reg_write),
      .o_log_addr        (log_reg_addr),
      .o_log_wdata       (log_reg_wdata),
      .i_log_ready       (log_reg_ready),
      .i_log_rdata       (log_reg_rdata),
      .i_log_err         (log_reg_err),
      .o_job_cfg         (job_cfg),
      .i_job_status      (job_status),
      .i_axi_busy        (axi_busy),
      .o_abort           (abort),
      .o_chan_reset      (chan_reset),
      .o_chan_credits    (chan_credits),
      .o_t1_k            (t1_k),
      .o_t1_beta         (t1_beta),
      .o_t1_alpha        (t1_alpha),
      .o_t1_iter_cap     (t1_iter_cap),
      .o_t1_seed         (t1_seed),
      .o_erased_threshold(erased_threshold),
      .o_skip_threshold  (skip_threshold),
      .o_llr_table       (llr_table),
      .o_tracker         (tracker_cfg),
      .i_rl_offset       (rl_offset),
      .o_rl_write_valid  (rl_write),
      .o_rl_write_channel(rl_channel),
      .o_rl_write_die    (rl_die),
      .o_rl_write_offset (rl_value),
      .o_t2_ctrl         (t2_ctrl),
      .o_t2_wait_limit   (t2_wait_limit),
      .o_hard_share      (hard_share),
      .o_ladder          (ladder),
      .o_retry_table     (retry_table),
      .i_irq_events      (irq_events),
      .o_irq             (o_irq)
  );

  cel_code_table #(
      .NUM_READERS(NUM_READERS)
  ) u_code_table (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ct_valid      (ct_valid),
      .i_ct_write      (ct_write),
      .i_ct_addr       (ct_addr),
      .i_ct_wdata      (ct_wdata),
      .o_ct_ready      (ct_ready),
      .o_ct_rdata      (ct_rdata),
      .o_ct_err        (ct_err),
      .o_bcast_valid   (bcast_valid),
      .o_bcast         (bcast),
      .i_bcast_ack     (bcast_ack),
      .o_code_enabled  (code_enabled),
      .o_code_dims     (code_dims),
      .i_inuse_inc     (inuse_inc),
      .i_inuse_inc_code(inuse_inc_code),
      .i_inuse_dec     (inuse_dec),
      .i_inuse_dec_code(inuse_dec_code),
      .o_refused       (code_refused),
      .o_ecc_corrected (code_ecc_corrected),
      .o_ecc_failed    (code_ecc_failed),
      .o_ecc_code      (code_ecc_code)
  );

  cel_job_mgr u_job_mgr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (job_cfg),
      .o_status         (job_status),
      .i_abort          (abort),
      .o_irq_events     (job_irq_events),
      .i_code_enabled   (code_enabled),
      .i_code_dims      (code_dims),
      .o_inuse_inc      (inuse_inc),
      .o_inuse_inc_code (inuse_inc_code),
      .o_inuse_dec      (inuse_dec),
      .o_inuse_dec_code (inuse_dec_code),
      .o_rd_req_valid   (rd_req_valid[RD_DESC]),
      .i_rd_req_ready   (rd_req_ready[RD_DESC]),
      .o_rd_req         (rd_req[RD_DESC]),
      .i_rd_valid       (rd_valid[RD_DESC]),
      .i_rd_data        (rd_data),
      .i_rd_last        (rd_last[RD_DESC]),
      .i_rd_err         (rd_err),
      .o_wr_req_valid   (wr_req_valid[WR_CPL]),
      .i_wr_req_ready   (wr_req_ready[WR_CPL]),
      .o_wr_req         (wr_req[WR_CPL]),
      .o_wr_dvalid      (wr_dvalid[WR_CPL]),
      .i_wr_dready      (wr_dready[WR_CPL]),
      .o_wr_data        (wr_data[WR_CPL]),
      .o_wr_strb        (wr_strb[WR_CPL]),
      .o_wr_dlast       (wr_dlast[WR_CPL]),
      .i_wr_resp_valid  (wr_resp_valid[WR_CPL]),
      .o_wr_resp_ready  (wr_resp_ready[WR_CPL]),
      .i_wr_resp_err    (wr_resp_err[WR_CPL]),
      .o_enc_job_valid  (enc_job_valid),
      .i_enc_job_ready  (enc_job_ready),
      .o_enc_job        (enc_job),
      .o_enc_drop       (enc_drop),
      .o_enc_drop_slot  (enc_drop_slot),
      .i_enc_done_valid (enc_done_valid),
      .o_enc_done_ready (enc_done_ready),
      .i_enc_done       (enc_done),
      .o_rd_job_valid   (rd_job_valid),
      .i_rd_job_ready   (rd_job_ready),
      .o_rd_job         (rd_job),
      .o_rd_drop        (rd_drop),
      .o_rd_drop_slot   (rd_drop_slot),
      .i_rd_result_valid(rd_result_valid),
      .o_rd_result_ready(rd_result_ready),
      .i_rd_result      (rd_result),
      // the log takes the per-table ports below
      /* verilator lint_off PINCONNECTEMPTY */
      .o_ecc_corrected    (),
      .o_ecc_uncorrectable(),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_entry_ecc_corrected(job_entry_ecc_corrected),
      .o_entry_ecc_failed   (job_entry_ecc_failed),
      .o_entry_ecc_slot     (job_entry_ecc_slot),
      .o_stamp_ecc_corrected(job_stamp_ecc_corrected),
      .o_stamp_ecc_failed   (job_stamp_ecc_failed),
      .o_end_valid        (job_end_valid),
      .o_end_slot         (job_end_slot),
      .o_end_status       (job_end_status),
      .o_end_rung         (job_end_rung),
      .o_end_write        (job_end_write),
      .i_log_slot         (tag_slot),
      .o_log_tag          (tag),
      .o_post_valid       (job_post_valid),
      .o_post_slot        (job_post_slot),
      .o_alloc_valid      (job_alloc_valid),
      .o_alloc_slot       (job_alloc_slot),
      .i_slot_draining    (slot_draining)
  );

  cel_axi_mgr #(
      .NUM_RD(NUM_RD_CLIENTS),
      .NUM_WR(NUM_WR_CLIENTS)
  ) u_axi_mgr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_req_valid (rd_req_valid),
      .o_rd_req_ready (rd_req_ready),
      .i_rd_req       (rd_req),
      .o_rd_valid     (rd_valid),
      .o_rd_data      (rd_data),
      .o_rd_last      (rd_last),
      .o_rd_err       (rd_err),
      .i_wr_req_valid (wr_req_valid),
      .o_wr_req_ready (wr_req_ready),
      .i_wr_req       (wr_req),
      .i_wr_dvalid    (wr_dvalid),
      .o_wr_dready    (wr_dready),
      .i_wr_data      (wr_data),
      .i_wr_strb      (wr_strb),
      .i_wr_dlast     (wr_dlast),
      .o_wr_resp_valid(wr_resp_valid),
      .i_wr_resp_ready(wr_resp_ready),
      .o_wr_resp_err  (wr_resp_err),
      .o_wr_resp_decerr(wr_resp_decerr),
      .o_busy         (axi_busy),
      .o_axi_awvalid  (o_axi_awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_awid     (o_axi_awid),
      .o_axi_awaddr   (o_axi_awaddr),
      .o_axi_awlen    (o_axi_awlen),
      .o_axi_awsize   (o_axi_awsize),
      .o_axi_awburst  (o_axi_awburst),
      .o_axi_awcache  (o_axi_awcache),
      .o_axi_awprot   (o_axi_awprot),
      .o_axi_awlock   (o_axi_awlock),
      .o_axi_wvalid   (o_axi_wvalid),
      .i_axi_wready   (i_axi_wready),
      .o_axi_wdata    (o_axi_wdata),
      .o_axi_wstrb    (o_axi_wstrb),
      .o_axi_wlast    (o_axi_wlast),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (o_axi_bready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp),
      .o_axi_arvalid  (o_axi_arvalid),
      .i_axi_arready  (i_axi_arready),
      .o_axi_arid     (o_axi_arid),
      .o_axi_araddr   (o_axi_araddr),
      .o_axi_arlen    (o_axi_arlen),
      .o_axi_arsize   (o_axi_arsize),
      .o_axi_arburst  (o_axi_arburst),
      .o_axi_arcache  (o_axi_arcache),
      .o_axi_arprot   (o_axi_arprot),
      .o_axi_arlock   (o_axi_arlock),
      .i_axi_rvalid   (i_axi_rvalid),
      .o_axi_rready   (o_axi_rready),
      .i_axi_rid      (i_axi_rid),
      .i_axi_rdata    (i_axi_rdata),
      .i_axi_rresp    (i_axi_rresp),
      .i_axi_rlast    (i_axi_rlast)
  );

  cel_encoder u_encoder (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job_valid   (enc_job_valid),
      .o_job_ready   (enc_job_ready),
      .i_job         (enc_job),
      .i_drop        (enc_drop),
      .i_drop_slot   (enc_drop_slot),
      .o_done_valid  (enc_done_valid),
      .i_done_ready  (enc_done_ready),
      .o_done        (enc_done),
      .o_rd_req_valid(rd_req_valid[RD_ENC]),
      .i_rd_req_ready(rd_req_ready[RD_ENC]),
      .o_rd_req      (rd_req[RD_ENC]),
      .i_rd_valid    (rd_valid[RD_ENC]),
      .i_rd_data     (rd_data),
      .i_rd_last     (rd_last[RD_ENC]),
      .i_rd_err      (rd_err),
      .i_bcast_valid (bcast_valid),
      .i_bcast       (bcast),
      .o_bcast_ack   (bcast_ack[READER_ENC]),
      .o_cw_valid    (cw_valid),
      .i_cw_ready    (cw_ready),
      .o_cw          (cw),
      .i_cw_sent     (cw_sent),
      // the log takes the per-memory ports below
      /* verilator lint_off PINCONNECTEMPTY */
      .o_ecc_corrected    (),
      .o_ecc_uncorrectable(),
      /* verilator lint_on PINCONNECTEMPTY */
      .o_copy_corrected   (enc_copy_corrected),
      .o_copy_failed      (enc_copy_failed),
      .o_copy_slot        (enc_copy_slot),
      .o_copy_bad         (enc_copy_bad),
      .o_buf_corrected    (enc_buf_corrected),
      .o_buf_failed       (enc_buf_failed)
  );

  cel_recovery_seq u_recovery_seq (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_rl_offset         (rl_offset),
      .i_rl_epoch          (rl_epoch),
      .i_gc_guard          (job_cfg.gc_guard),
      .i_code_dims         (code_dims),
      .i_ladder            (ladder),
      .i_retry_table       (retry_table),
      .i_t2_wait_limit     (t2_wait_limit),
      .i_t1_iter_cap       (t1_iter_cap),
      .i_t2_iter_limit     (t2_ctrl[7:0]),
      .i_rd_job_valid      (rd_job_valid),
      .o_rd_job_ready      (rd_job_ready),
      .i_rd_job            (rd_job),
      .i_rd_drop           (rd_drop),
      .i_rd_drop_slot      (rd_drop_slot),
      .o_rd_result_valid   (seq_valid),
      .i_rd_result_ready   (seq_ready),
      .o_rd_result         (seq_result.result),
      .o_rd_result_tier    (seq_result.tier),
      .o_req_valid         (chan_req_valid),
      .i_req_ready         (chan_req_ready),
      .o_req               (chan_req),
      .o_req_target        (chan_req_target),
      .o_chan_drop         (chan_drop),
      .o_chan_drop_slot    (chan_drop_slot),
      .i_drop_release      (drop_release),
      .i_drop_release_slot (drop_release_slot),
      .i_port_done_valid   (port_done_valid),
      .i_port_done_ready   (port_done_ready),
      .i_bind_valid        (binding_valid),
      .o_bind_ready        (binding_ready),
      .i_bind              (binding),
      .i_plane_valid       (plane_valid),
      .o_plane_ready       (plane_ready),
      .i_plane             (plane),
      .o_free_valid        (free_valid),
      .i_free_ready        (free_ready),
      .o_free_slot         (free_slot),
      .o_fb_t1_req_valid   (fb_t1_req_valid),
      .i_fb_t1_req_ready   (fb_t1_req_ready),
      .o_fb_t1_req         (fb_t1_req),
      .i_fb_t1_valid       (fb_t1_valid),
      .o_fb_t1_ready       (fb_t1_ready),
      .i_fb_t1             (fb_t1),
      .o_fb_check_req_valid(fb_check_req_valid),
      .i_fb_check_req_ready(fb_check_req_ready),
      .o_fb_check_req      (fb_check_req),
      .i_fb_check_valid    (fb_check_valid),
      .o_fb_check_ready    (fb_check_ready),
      .i_fb_check          (fb_check),
      .o_fb_soft_req_valid (fb_soft_req_valid),
      .i_fb_soft_req_ready (fb_soft_req_ready),
      .o_fb_soft_req       (fb_soft_req),
      .i_fb_soft_valid     (fb_soft_valid),
      .o_fb_soft_ready     (fb_soft_ready),
      .i_fb_soft           (fb_soft),
      .o_pc_job_valid      (pc_job_valid),
      .i_pc_job_ready      (pc_job_ready),
      .o_pc_job            (pc_job),
      .i_pc_result_valid   (pc_result_valid),
      .o_pc_result_ready   (pc_result_ready),
      .i_pc_result         (pc_result),
      .o_t1_load_valid     (t1_load_valid),
      .i_t1_load_ready     (t1_load_ready),
      .o_t1_load_job       (t1_load_job),
      .o_t1_load_col       (t1_load_col),
      .o_t1_load_data      (t1_load_data),
      .o_t1_load_last      (t1_load_last),
      .o_t1_stop           (t1_stop),
      .o_t1_stop_slot      (t1_stop_slot),
      .i_t1_result_valid   (t1_result_valid),
      .o_t1_result_ready   (t1_result_ready),
      .i_t1_result         (t1_result),
      .i_t1_unload_valid   (t1_unload_valid),
      .o_t1_unload_ready   (t1_unload_ready),
      .i_t1_unload_data    (t1_unload_data),
      .i_t1_unload_last    (t1_unload_last),
      .i_t1_unload_slot    (t1_unload_slot),
      .o_t2_load_valid     (t2_load_valid),
      .i_t2_load_ready     (t2_load_ready),
      .o_t2_load_job       (t2_load_job),
      .o_t2_load_word      (t2_load_word),
      .o_t2_stop           (t2_stop),
      .o_t2_stop_slot      (t2_stop_slot),
      .i_t2_result_valid   (t2_result_valid),
      .o_t2_result_ready   (t2_result_ready),
      .i_t2_result         (t2_result),
      .i_t2_unload_valid   (t2_unload_valid),
      .o_t2_unload_ready   (t2_unload_ready),
      .i_t2_unload_data    (t2_unload_data),
      .i_t2_unload_last    (t2_unload_last),
      .i_t2_unload_slot    (t2_unload_slot),
      .i_t2_unload_ecc_fail(t2_unload_ecc_fail),
      .i_t2_ecc_corrected  (t2_ecc_corrected),
      .i_t2_ecc_failed     (t2_ecc_failed),
      .o_oc_word_valid     (oc_word_valid),
      .i_oc_word_ready     (oc_word_ready),
      .o_oc_word           (oc_word),
      .o_oc_job            (oc_job),
      .o_oc_dump_job       (oc_dump_job),
      .o_oc_dump           (oc_dump),
      .o_oc_drop           (oc_drop),
      .o_oc_drop_slot      (oc_drop_slot),
      .i_oc_result_valid   (oc_result_valid),
      .o_oc_result_ready   (oc_result_ready),
      .i_oc_result         (oc_result),
      .o_trk_read_valid    (trk_read_valid),
      .o_trk_read          (trk_read),
      .o_trk_success_valid (trk_success_valid),
      .o_trk_success       (trk_success),
      .o_log_valid         (seq_log_valid),
      .o_log_event         (seq_log_event),
      .o_fb_owner_valid    (fb_owner_valid),
      .o_fb_owner          (fb_owner)
  );

  cel_frame_buf u_frame_buf (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_hard_share       (hard_share),
      .i_wr_valid         (plane_word_valid),
      .o_wr_ready         (plane_word_ready),
      .i_wr               (plane_word),
      .i_wr_target        (plane_word_target),
      .i_done_valid       (port_done_valid),
      .o_done_ready       (port_done_ready),
      .i_done             (port_done),
      .i_done_target      (port_done_target),
      .o_bind_valid       (binding_valid),
      .i_bind_ready       (binding_ready),
      .o_bind             (binding),
      .o_plane_valid      (plane_valid),
      .i_plane_ready      (plane_ready),
      .o_plane            (plane),
      .i_free_valid       (free_valid),
      .o_free_ready       (free_ready),
      .i_free_slot        (free_slot),
      .i_pc_req_valid     (fb_pc_req_valid),
      .o_pc_req_ready     (fb_pc_req_ready),
      .i_pc_req           (fb_pc_req),
      .o_pc_valid         (fb_pc_valid),
      .i_pc_ready         (fb_pc_ready),
      .o_pc               (fb_pc),
      .i_t1_req_valid     (fb_t1_req_valid),
      .o_t1_req_ready     (fb_t1_req_ready),
      .i_t1_req           (fb_t1_req),
      .o_t1_valid         (fb_t1_valid),
      .i_t1_ready         (fb_t1_ready),
      .o_t1               (fb_t1),
      .i_check_req_valid  (fb_check_req_valid),
      .o_check_req_ready  (fb_check_req_ready),
      .i_check_req        (fb_check_req),
      .o_check_valid      (fb_check_valid),
      .i_check_ready      (fb_check_ready),
      .o_check            (fb_check),
      .i_soft_req_valid   (fb_soft_req_valid),
      .o_soft_req_ready   (fb_soft_req_ready),
      .i_soft_req         (fb_soft_req),
      .i_llr_table        (llr_table),
      .o_soft_valid       (fb_soft_valid),
      .i_soft_ready       (fb_soft_ready),
      .o_soft             (fb_soft),
      .o_ecc_corrected    (ecc_corrected),
      .o_ecc_uncorrectable(ecc_uncorrectable),
      .o_ecc_buffer       (ecc_buffer)
  );

  cel_precheck u_precheck (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_bcast_valid     (bcast_valid),
      .i_bcast           (bcast),
      .o_bcast_ack       (bcast_ack[READER_PC]),
      .i_erased_threshold(erased_threshold),
      .i_skip_threshold  (skip_threshold),
      .i_job_valid       (pc_job_valid),
      .o_job_ready       (pc_job_ready),
      .i_job             (pc_job),
      .o_fb_req_valid    (fb_pc_req_valid),
      .i_fb_req_ready    (fb_pc_req_ready),
      .o_fb_req          (fb_pc_req),
      .i_fb_valid        (fb_pc_valid),
      .o_fb_ready        (fb_pc_ready),
      .i_fb              (fb_pc),
      .o_result_valid    (pc_result_valid),
      .i_result_ready    (pc_result_ready),
      .o_result          (pc_result),
      .o_copy_corrected  (pc_copy_corrected),
      .o_copy_failed     (pc_copy_failed),
      .o_copy_buffer     (pc_copy_buffer),
      .o_copy_bad        (pc_copy_bad)
  );

  for (genvar engine = 0; engine < NUM_T1; engine++) begin : g_t1
    cel_t1_engine u_t1_engine (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_k           (t1_k),
        .i_beta        (t1_beta),
        .i_alpha       (t1_alpha),
        .i_iter_cap    (t1_iter_cap),
        .i_seed        (t1_seed),
        .i_bcast_valid (bcast_valid),
        .i_bcast       (bcast),
        .o_bcast_ack   (bcast_ack[READER_T1+engine]),
        .i_load_valid  (t1_load_valid[engine]),
        .o_load_ready  (t1_load_ready[engine]),
        .i_load_job    (t1_load_job[engine]),
        .i_load_col    (t1_load_col[engine]),
        .i_load_data   (t1_load_data[engine]),
        .i_load_last   (t1_load_last[engine]),
        .i_stop        (t1_stop[engine]),
        .i_stop_slot   (t1_stop_slot[engine]),
        .o_result_valid(t1_result_valid[engine]),
        .i_result_ready(t1_result_ready[engine]),
        .o_result      (t1_result[engine]),
        .o_unload_valid(t1_unload_valid[engine]),
        .i_unload_ready(t1_unload_ready[engine]),
        .o_unload_data (t1_unload_data[engine]),
        .o_unload_last (t1_unload_last[engine]),
        .o_unload_slot (t1_unload_slot[engine]),
        // the log takes the per-memory ports below
        /* verilator lint_off PINCONNECTEMPTY */
        .o_ecc_error     (),
        /* verilator lint_on PINCONNECTEMPTY */
        .o_edge_error    (t1_edge_error[engine]),
        .o_frame_error   (t1_frame_error[engine]),
        .o_copy_corrected(t1_copy_corrected[engine]),
        .o_copy_failed   (t1_copy_failed[engine]),
        .o_copy_bad      (t1_copy_bad[engine]),
        .o_copy_slot     (t1_copy_slot[engine]),
        .o_copy_frame    (t1_copy_frame[engine]),
        .o_copy_rung     (t1_copy_rung[engine]),
        // the sequencer keeps its own count of the frames in each engine, and the checker
        // counts the columns of a frame itself, so these outputs have no reader
        /* verilator lint_off PINCONNECTEMPTY */
        .o_unload_col  (),
        .o_busy        ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  cel_t2_engine u_t2_engine (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_iter_limit     (t2_ctrl[7:0]),
      .i_relax_m        (t2_ctrl[9:8]),
      .i_norm           (t2_ctrl[15:12]),
      .i_bcast_valid    (bcast_valid),
      .i_bcast          (bcast),
      .o_bcast_ack      (bcast_ack[READER_T2]),
      .i_load_valid     (t2_load_valid),
      .o_load_ready     (t2_load_ready),
      .i_load_job       (t2_load_job),
      .i_load_word      (t2_load_word),
      .i_stop           (t2_stop),
      .i_stop_slot      (t2_stop_slot),
      .o_result_valid   (t2_result_valid),
      .i_result_ready   (t2_result_ready),
      .o_result         (t2_result),
      .o_unload_valid   (t2_unload_valid),
      .i_unload_ready   (t2_unload_ready),
      .o_unload_data    (t2_unload_data),
      .o_unload_last    (t2_unload_last),
      .o_unload_slot    (t2_unload_slot),
      .o_unload_ecc_fail(t2_unload_ecc_fail),
      .o_ecc_corrected  (t2_ecc_corrected),
      .o_ecc_failed     (t2_ecc_failed),
      .o_queue_corrected(t2_queue_corrected),
      .o_queue_failed   (t2_queue_failed),
      .o_copy_corrected (t2_copy_corrected),
      .o_copy_failed    (t2_copy_failed),
      .o_copy_bad       (t2_copy_bad),
      // the sequencer knows which frame tier 2 holds, and the checker counts the columns itself
      /* verilator lint_off PINCONNECTEMPTY */
      .o_unload_col     (),
      .o_busy           ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  cel_out_check u_out_check (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_word_valid   (oc_word_valid),
      .o_word_ready   (oc_word_ready),
      .i_word         (oc_word),
      .i_job          (oc_job),
      .i_dump_job     (oc_dump_job),
      .i_dump         (oc_dump),
      .i_drop         (oc_drop),
      .i_drop_slot    (oc_drop_slot),
      .o_result_valid (oc_result_valid),
      .i_result_ready (oc_result_ready),
      .o_result       (oc_result),
      .i_bcast_valid  (bcast_valid),
      .i_bcast        (bcast),
      .o_bcast_ack    (bcast_ack[READER_OC]),
      .o_wr_req_valid (wr_req_valid[WR_DATA]),
      .i_wr_req_ready (wr_req_ready[WR_DATA]),
      .o_wr_req       (wr_req[WR_DATA]),
      .o_wr_dvalid    (wr_dvalid[WR_DATA]),
      .i_wr_dready    (wr_dready[WR_DATA]),
      .o_wr_data      (wr_data[WR_DATA]),
      .o_wr_strb      (wr_strb[WR_DATA]),
      .o_wr_dlast     (wr_dlast[WR_DATA]),
      .i_wr_resp_valid(wr_resp_valid[WR_DATA]),
      .o_wr_resp_ready(wr_resp_ready[WR_DATA]),
      .i_wr_resp_err  (wr_resp_err[WR_DATA]),
      .i_wr_resp_decerr(wr_resp_decerr[WR_DATA]),
      .o_copy_corrected(oc_copy_corrected),
      .o_copy_failed   (oc_copy_failed),
      .o_copy_bad      (oc_copy_bad),
      .o_copy_slot     (oc_copy_slot),
      .o_copy_frame    (oc_copy_frame),
      .o_copy_rung     (oc_copy_rung)
  );

  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_chan
    cel_chan_port u_chan_port (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_chan_reset       (chan_reset[ch]),
        .i_credits          (chan_credits),
        .i_req_valid        (chan_req_valid[ch]),
        .o_req_ready        (chan_req_ready[ch]),
        .i_req              (chan_req[ch]),
        .i_req_target       (chan_req_target[ch]),
        .o_rreq_valid       (o_rreq_valid[ch]),
        .i_rreq_ready       (i_rreq_ready[ch]),
        .o_rreq_id          (o_rreq_id[ch]),
        .o_rreq_die         (o_rreq_die[ch]),
        .o_rreq_page        (o_rreq_page[ch]),
        .o_rreq_offset      (o_rreq_offset[ch]),
        .o_rreq_soft        (o_rreq_soft[ch]),
        .i_rd_tvalid        (i_rd_tvalid[ch]),
        .o_rd_tready        (o_rd_tready[ch]),
        .i_rd_tdata         (i_rd_tdata[ch]),
        .i_rd_tlast         (i_rd_tlast[ch]),
        .i_rd_tid           (i_rd_tid[ch]),
        .i_rd_tuser         (i_rd_tuser[ch]),
        .o_fb_valid         (plane_word_valid[ch]),
        .i_fb_ready         (plane_word_ready[ch]),
        .o_fb               (plane_word[ch]),
        .o_fb_target        (plane_word_target[ch]),
        .o_plane_done_valid (port_done_valid[ch]),
        .i_plane_done_ready (port_done_ready[ch]),
        .o_plane_done       (port_done[ch]),
        .o_plane_done_target(port_done_target[ch]),
        .i_drop             (chan_drop[ch]),
        .i_drop_slot        (chan_drop_slot[ch]),
        .o_drop_release     (drop_release[ch]),
        .o_drop_release_slot(drop_release_slot[ch]),
        .i_cw_valid         (cw_valid[ch]),
        .o_cw_ready         (cw_ready[ch]),
        .i_cw               (cw[ch]),
        .o_cw_sent          (cw_sent[ch]),
        .o_wr_tvalid        (o_wr_tvalid[ch]),
        .i_wr_tready        (i_wr_tready[ch]),
        .o_wr_tdata         (o_wr_tdata[ch]),
        .o_wr_tkeep         (o_wr_tkeep[ch]),
        .o_wr_tlast         (o_wr_tlast[ch]),
        .o_wr_tuser         (o_wr_tuser[ch])
    );

    // In Verilator, $stable of a net declared inside a generate loop samples the first
    // iteration's net, so the ports are checked directly.
    a_rreq_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rreq_valid[ch] && !i_rreq_ready[ch] |=> o_rreq_valid[ch] && $stable(
        o_rreq_id[ch]
    ) && $stable(
        o_rreq_die[ch]
    ) && $stable(
        o_rreq_page[ch]
    ) && $stable(
        o_rreq_offset[ch]
    ) && $stable(
        o_rreq_soft[ch]
    ));

    a_wr_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_wr_tvalid[ch] && !i_wr_tready[ch] |=> o_wr_tvalid[ch] && $stable(
        o_wr_tdata[ch]
    ) && $stable(
        o_wr_tkeep[ch]
    ) && $stable(
        o_wr_tlast[ch]
    ) && $stable(
        o_wr_tuser[ch]
    ));
  end

  // read-level tracker and error log
  cel_rl_tracker u_rl_tracker (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cfg          (tracker_cfg),
      .i_write_valid  (rl_write),
      .i_write_channel(rl_channel),
      .i_write_die    (rl_die),
      .i_write_offset (rl_value),
      .i_read_valid   (trk_read_valid),
      .i_read         (trk_read),
      .i_success_valid(trk_success_valid),
      .i_success      (trk_success),
      .o_rl_offset    (rl_offset),
      .o_rl_epoch     (rl_epoch)
  );

  // Frames that read a code copy or a tier-2 memory. The sequencer's tier-2 memory events carry
  // the frame that tier 2 holds in every cycle, and the other tier-2 events take it from there.
  always_comb begin
    t2_frame = seq_log_event[1];
    t2_frame.entry.kind = LOG_NONE;
    t2_frame.entry.memory = '0;
    t2_frame.entry.tier = LOG_TIER_2;

    oc_copy_job = '0;
    oc_copy_job.slot_valid = 1'b1;
    oc_copy_job.slot = oc_copy_slot;
    oc_copy_job.entry.page.frame = oc_copy_frame;
    oc_copy_job.entry.rung = oc_copy_rung;

    for (int e = 0; e < NUM_T1; e++) begin
      t1_copy_job[e] = '0;
      t1_copy_job[e].slot_valid = 1'b1;
      t1_copy_job[e].slot = t1_copy_slot[e];
      t1_copy_job[e].entry.page.frame = t1_copy_frame[e];
      t1_copy_job[e].entry.rung = t1_copy_rung[e];
      t1_copy_job[e].entry.tier = LOG_TIER_1;
    end
  end

  // log sources; the log fills in channel, die and tag of an event that gives its job slot
  always_comb begin
    log_valid = '0;
    for (int s = 0; s < LOG_SOURCES; s++) begin
      log_event[s] = '0;
    end

    // The sequencer names a tier-2 memory in the detail, and its only event of kind 6 is a
    // refused soft-data write, which the log gives kind 11.
    log_valid[LOG_SRC_SEQ] = seq_log_valid[0];
    log_event[LOG_SRC_SEQ] = seq_log_event[0];
    if (seq_log_event[0].entry.kind == LOG_BUS_ERROR) begin
      log_event[LOG_SRC_SEQ].entry.kind = LOG_SOFT_REFUSED;
    end
    for (int m = 0; m < T2_MEMORIES; m++) begin
      log_valid[LOG_SRC_SEQ+1+m] = seq_log_valid[1+m];
      log_event[LOG_SRC_SEQ+1+m] = seq_log_event[1+m];
      log_event[LOG_SRC_SEQ+1+m].entry.detail = '0;
      log_event[LOG_SRC_SEQ+1+m].entry.memory = LOG_MEM_T2_APP + LOG_MEMORY_W'(m);
    end

    // the sequencer's own tables and pending reads, with their memory
    for (int m = 0; m < SEQ_MEMORIES; m++) begin
      log_valid[LOG_SRC_SEQ+1+T2_MEMORIES+m] = seq_log_valid[1+T2_MEMORIES+m];
      log_event[LOG_SRC_SEQ+1+T2_MEMORIES+m] = seq_log_event[1+T2_MEMORIES+m];
    end

    for (int f = 0; f < FB_STREAMS; f++) begin
      log_valid[LOG_SRC_FB+f] = fb_log_valid[f];
      log_event[LOG_SRC_FB+f] = fb_log_event[f];
    end

    // code copies and output buffers of the encoder, the precheck and the checker; the encoder
    // names the write job of the word
    log_valid[LOG_SRC_ENC_COPY] = enc_copy_corrected || enc_copy_failed;
    log_event[LOG_SRC_ENC_COPY].entry.kind = enc_copy_failed ? LOG_ECC_FAILED : LOG_ECC_CORRECTED;
    log_event[LOG_SRC_ENC_COPY].entry.memory = LOG_MEM_COPY_ENCODER;
    log_event[LOG_SRC_ENC_COPY].slot_valid = copy_job[LOG_COPY_ENCODER].slot_valid;
    log_event[LOG_SRC_ENC_COPY].slot = copy_job[LOG_COPY_ENCODER].slot;

    log_valid[LOG_SRC_ENC_BUF] = enc_buf_corrected || enc_buf_failed;
    log_event[LOG_SRC_ENC_BUF].entry.kind = enc_buf_failed ? LOG_ECC_FAILED : LOG_ECC_CORRECTED;
    log_event[LOG_SRC_ENC_BUF].entry.memory = LOG_MEM_ENC_OUT;

    log_valid[LOG_SRC_PC_COPY] = pc_copy_corrected || pc_copy_failed;
    log_event[LOG_SRC_PC_COPY] = copy_job[LOG_COPY_PRECHECK];
    log_event[LOG_SRC_PC_COPY].entry.kind = pc_copy_failed ? LOG_ECC_FAILED : LOG_ECC_CORRECTED;
    log_event[LOG_SRC_PC_COPY].entry.memory = LOG_MEM_COPY_PRECHECK;

    log_valid[LOG_SRC_OC_COPY] = oc_copy_corrected || oc_copy_failed;
    log_event[LOG_SRC_OC_COPY] = oc_copy_job;
    log_event[LOG_SRC_OC_COPY].entry.kind = oc_copy_failed ? LOG_ECC_FAILED : LOG_ECC_CORRECTED;
    log_event[LOG_SRC_OC_COPY].entry.memory = LOG_MEM_COPY_CHECKER;

    // code table entries, with the code in the detail
    log_valid[LOG_SRC_CODE] = code_ecc_corrected || code_ecc_failed;
    log_event[LOG_SRC_CODE].entry.kind = code_ecc_failed ? LOG_ECC_FAILED : LOG_ECC_CORRECTED;
    log_event[LOG_SRC_CODE].entry.memory = LOG_MEM_CODE_TABLE;
    log_event[LOG_SRC_CODE].entry.detail = 4'(code_ecc_code);

    // job tables; a failed stored job names its slot
    log_valid[LOG_SRC_JOB_ENTRY] = job_entry_ecc_corrected || job_entry_ecc_failed;
    log_event[LOG_SRC_JOB_ENTRY].entry.kind = job_entry_ecc_failed ? LOG_ECC_FAILED
                                                                   : LOG_ECC_CORRECTED;
    log_event[LOG_SRC_JOB_ENTRY].entry.memory = LOG_MEM_JOB_ENTRY;
    log_event[LOG_SRC_JOB_ENTRY].slot_valid = job_entry_ecc_failed;
    log_event[LOG_SRC_JOB_ENTRY].slot = job_entry_ecc_slot;

    log_valid[LOG_SRC_JOB_STAMP] = job_stamp_ecc_corrected || job_stamp_ecc_failed;
    log_event[LOG_SRC_JOB_STAMP].entry.kind = job_stamp_ecc_failed ? LOG_ECC_FAILED
                                                                   : LOG_ECC_CORRECTED;
    log_event[LOG_SRC_JOB_STAMP].entry.memory = LOG_MEM_JOB_STAMP;

    log_valid[LOG_SRC_JOB_END] = job_end_valid;
    log_event[LOG_SRC_JOB_END].slot_valid = 1'b1;
    log_event[LOG_SRC_JOB_END].job_end = 1'b1;
    log_event[LOG_SRC_JOB_END].slot = job_end_slot;
    log_event[LOG_SRC_JOB_END].entry.rung = job_end_rung;
    log_event[LOG_SRC_JOB_END].entry.detail = job_end_write ? LOG_JOB_WRITE : '0;
    case (job_end_status)
      ST_BUS_ERROR: log_event[LOG_SRC_JOB_END].entry.kind = LOG_BUS_ERROR;
      ST_TIMEOUT: log_event[LOG_SRC_JOB_END].entry.kind = LOG_TIMEOUT;
      ST_ABORTED: log_event[LOG_SRC_JOB_END].entry.kind = LOG_ABORT;
      default: log_event[LOG_SRC_JOB_END].entry.kind = LOG_ECC_ERROR;
    endcase

    // tier-1 edge and frame memory parity, and the engine's code copy
    for (int e = 0; e < NUM_T1; e++) begin
      log_valid[LOG_SRC_T1+e] = t1_edge_error[e];
      log_event[LOG_SRC_T1+e].entry.kind = LOG_ECC_FAILED;
      log_event[LOG_SRC_T1+e].entry.tier = LOG_TIER_1;
      log_event[LOG_SRC_T1+e].entry.memory = LOG_MEM_T1_EDGE + LOG_MEMORY_W'(e);

      log_valid[LOG_SRC_T1+NUM_T1+e] = t1_frame_error[e];
      log_event[LOG_SRC_T1+NUM_T1+e].entry.kind = LOG_ECC_FAILED;
      log_event[LOG_SRC_T1+NUM_T1+e].entry.tier = LOG_TIER_1;
      log_event[LOG_SRC_T1+NUM_T1+e].entry.memory = LOG_MEM_T1_FRAME + LOG_MEMORY_W'(e);

      log_valid[LOG_SRC_T1+2*NUM_T1+e] = t1_copy_corrected[e] || t1_copy_failed[e];
      log_event[LOG_SRC_T1+2*NUM_T1+e] = t1_copy_job[e];
      log_event[LOG_SRC_T1+2*NUM_T1+e].entry.kind = t1_copy_failed[e] ? LOG_ECC_FAILED
                                                                       : LOG_ECC_CORRECTED;
      log_event[LOG_SRC_T1+2*NUM_T1+e].entry.memory = LOG_MEM_COPY_T1 + LOG_MEMORY_W'(e);
    end

    // tier-2 code copy, edge FIFO and replay queue, with the frame that tier 2 holds
    log_valid[LOG_SRC_T2_COPY] = t2_copy_corrected || t2_copy_failed;
    log_event[LOG_SRC_T2_COPY] = t2_frame;
    log_event[LOG_SRC_T2_COPY].entry.kind = t2_copy_failed ? LOG_ECC_FAILED : LOG_ECC_CORRECTED;
    log_event[LOG_SRC_T2_COPY].entry.memory = LOG_MEM_COPY_T2;

    for (int q = 0; q < 2; q++) begin
      log_valid[LOG_SRC_T2_QUEUE+q] = t2_queue_corrected[q] || t2_queue_failed[q];
      log_event[LOG_SRC_T2_QUEUE+q] = t2_frame;
      log_event[LOG_SRC_T2_QUEUE+q].entry.kind = t2_queue_failed[q] ? LOG_ECC_FAILED
                                                                    : LOG_ECC_CORRECTED;
      log_event[LOG_SRC_T2_QUEUE+q].entry.memory = LOG_MEM_T2_EDGE_FIFO + LOG_MEMORY_W'(q);
    end
  end

  // ECC causes of every source, before the merge can drop an event
  always_comb begin
    ecc_causes = '0;
    for (int s = 0; s < LOG_SOURCES; s++) begin
      ecc_causes = ecc_causes | log_ecc_causes(log_valid[s], log_event[s].entry.kind);
    end
  end

  // frame of each frame-buffer slot, for the events of the read streams
  cel_log_buffers u_log_buffers (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_owner_valid  (fb_owner_valid),
      .i_owner        (fb_owner),
      .i_corrected    (ecc_corrected),
      .i_uncorrectable(ecc_uncorrectable),
      .i_buffer       (ecc_buffer),
      .o_event_valid  (fb_log_valid),
      .o_event        (fb_log_event),
      .i_lookup_buffer(pc_copy_buffer),
      .o_lookup_slot  (pc_copy_slot),
      .o_lookup_frame (pc_copy_frame),
      .o_lookup_rung  (pc_copy_rung)
  );

  // bad codes of each reader's copy, and the job of its events: the encoder names it by job
  // slot, the precheck by frame-buffer slot, and the other readers by the frame they hold
  always_comb begin
    copy_bad[LOG_COPY_ENCODER] = enc_copy_bad;
    copy_bad[LOG_COPY_PRECHECK] = pc_copy_bad;
    copy_bad[LOG_COPY_CHECKER] = oc_copy_bad;
    copy_bad[LOG_COPY_T2] = t2_copy_bad;
    for (int e = 0; e < NUM_T1; e++) begin
      copy_bad[LOG_COPY_T1+e] = t1_copy_bad[e];
    end
    for (int c = 0; c < LOG_COPIES; c++) begin
      copy_job[c] = '0;
    end
    copy_job[LOG_COPY_ENCODER].slot_valid = 1'b1;
    copy_job[LOG_COPY_ENCODER].slot = enc_copy_slot;
    copy_job[LOG_COPY_PRECHECK].slot_valid = 1'b1;
    copy_job[LOG_COPY_PRECHECK].slot = pc_copy_slot;
    copy_job[LOG_COPY_PRECHECK].entry.page.frame = pc_copy_frame;
    copy_job[LOG_COPY_PRECHECK].entry.rung = pc_copy_rung;
    copy_job[LOG_COPY_CHECKER] = oc_copy_job;
    copy_job[LOG_COPY_T2] = t2_frame;
    for (int e = 0; e < NUM_T1; e++) begin
      copy_job[LOG_COPY_T1+e] = t1_copy_job[e];
    end
  end

  cel_err_log #(
      .SOURCES(LOG_SOURCES)
  ) u_err_log (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_reg_valid   (log_reg_valid),
      .i_reg_write   (log_reg_write),
      .i_reg_addr    (log_reg_addr),
      .i_reg_wdata   (log_reg_wdata),
      .o_reg_ready   (log_reg_ready),
      .o_reg_rdata   (log_reg_rdata),
      .o_reg_err     (log_reg_err),
      .i_read_job_valid   (rd_job_valid),
      .i_read_job_ready   (rd_job_ready),
      .i_read_job_slot    (rd_job.slot),
      .i_read_job_channel (rd_job.channel),
      .i_read_job_die     (rd_job.die),
      .i_read_job_page    (rd_job.page),
      .i_write_job_valid  (enc_job_valid),
      .i_write_job_ready  (enc_job_ready),
      .i_write_job_slot   (enc_job.slot),
      .i_write_job_channel(enc_job.channel),
      .i_write_job_die    (enc_job.die),
      .i_write_job_page   (enc_job.page),
      .i_write_done_valid (enc_done_valid),
      .i_write_done_ready (enc_done_ready),
      .i_write_done       (enc_done),
      .o_tag_slot         (tag_slot),
      .i_tag              (tag),
      .i_post_valid       (job_post_valid),
      .i_post_slot        (job_post_slot),
      .i_alloc_valid      (job_alloc_valid),
      .i_alloc_slot       (job_alloc_slot),
      .o_slot_draining    (slot_draining),
      .i_result_valid(seq_valid),
      .o_result_ready(seq_ready),
      .i_result      (seq_result),
      .o_result_valid(rd_result_valid),
      .i_result_ready(rd_result_ready),
      .o_result      (rd_result),
      .i_event_valid (log_valid),
      .i_event       (log_event),
      .i_copy_bad    (copy_bad),
      .i_copy_job    (copy_job),
      .o_irq_events  (log_irq_events)
  );

  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      aw_payload
  ));

  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      w_payload
  ));

  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      ar_payload
  ));

endmodule
