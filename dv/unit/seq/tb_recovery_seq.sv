// the models compute in 32-bit integers
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_recovery_seq;
  import cel_pkg::*;
  import cel_oc_pkg::*;
  import cel_t2_pkg::*;
  import cel_trk_pkg::*;
  import cel_log_pkg::*;
  import cel_seq_pkg::T2_MEMORIES;
  import cel_seq_pkg::SEQ_MEMORIES;

`ifdef CEL_SMALL
  localparam string TEST_NAME = "seq_small";
`else
  localparam string TEST_NAME = "seq_large";
`endif

  localparam int NCH = NUM_CHANNELS;
  localparam int NT1 = NUM_T1;
  localparam int FR = FRAMES_PER_SECTOR;
  localparam int MAXJ = 4096;
  localparam int CREDITS = 6;
  localparam int REUSE_DELAY = 64;
  localparam int NDIES = DIES_PER_CHANNEL;
  localparam int MAXR = 24;
  localparam int T1_CAP = 16;
  localparam int T2_CAP = 20;

  // drop points
  localparam int DROP_NONE = 0;
  localparam int DROP_AT_ISSUE = 1;
  localparam int DROP_AT_PRECHECK = 2;
  localparam int DROP_AT_LOAD = 3;
  localparam int DROP_AT_CHECK = 4;
  localparam int DROP_RANDOM = 5;
  localparam int DROP_AT_REGISTER = 6;
  localparam int DROP_AT_TRANSFER = 7;
  localparam int DROP_AT_RUNG = 8;
  localparam int DROP_AT_T2 = 9;
  localparam int DROP_KINDS = 10;

  // checker outcomes
  localparam int OC_SUCCESS = 0;
  localparam int OC_CRC = 1;
  localparam int OC_BUS = 2;
  localparam int OC_ECC = 3;

  // frame outcomes, the worse the higher
  localparam int R_OK = 0;
  localparam int R_ERASED = 1;
  localparam int R_UNCORR = 2;
  localparam int R_ECC = 3;
  localparam int R_BUS = 4;

  // ports
  logic                                              clk = 1'b0;
  logic                                              rst_n = 1'b0;
  logic             [      OFFSET_W-1:0]             rl_offset         [          NCH] [NDIES];
  logic             [   TRK_EPOCH_W-1:0]             rl_epoch          [          NCH] [NDIES];
  logic             [   T2_MEMORIES-1:0]             t2_ecc_corrected;
  logic             [   T2_MEMORIES-1:0]             t2_ecc_failed;
  logic                                              trk_read_valid;
  cel_trk_read_t                                     trk_read;
  logic                                              trk_success_valid;
  cel_trk_success_t                                  trk_success;
  logic             [1+T2_MEMORIES+SEQ_MEMORIES-1:0] log_valid;
  cel_log_event_t                                    log_event         [1+T2_MEMORIES+SEQ_MEMORIES];
  logic             [               7:0]             gc_guard;
  cel_code_dims_t                                    code_dims         [    NUM_CODES];
  logic             [              15:0]             ladder;
  logic             [      OFFSET_W-1:0]             retry_table       [           16];
  logic             [               4:0]             wait_limit;
  logic                                              soft_req_valid;
  logic                                              soft_req_ready;
  cel_fb_soft_req_t                                  soft_req;
  logic                                              soft_valid;
  logic                                              soft_ready;
  cel_fb_llr_word_t                                  soft_word;
  logic                                              t2_load_valid;
  logic                                              t2_load_ready;
  cel_t2_job_t                                       t2_load_job;
  cel_fb_llr_word_t                                  t2_load_word;
  logic                                              t2_stop;
  logic             [        SLOT_W-1:0]             t2_stop_slot;
  logic                                              t2_result_valid;
  logic                                              t2_result_ready;
  cel_t2_result_t                                    t2_result;
  logic                                              t2_unload_valid;
  logic                                              t2_unload_ready;
  logic             [             Z-1:0]             t2_unload_data;
  logic                                              t2_unload_last;
  logic             [        SLOT_W-1:0]             t2_unload_slot;
  logic                                              t2_unload_ecc;
  logic                                              rd_job_valid;
  logic                                              rd_job_ready;
  cel_read_job_t                                     rd_job;
  logic                                              rd_drop;
  logic             [        SLOT_W-1:0]             rd_drop_slot;
  logic                                              rd_result_valid;
  logic                                              rd_result_ready;
  cel_result_t                                       rd_result;
  cel_log_tier_e                                     rd_result_tier;
  logic             [           NCH-1:0]             req_valid;
  logic             [           NCH-1:0]             req_ready;
  cel_chan_req_t    [           NCH-1:0]             req;
  cel_fb_target_t   [           NCH-1:0]             req_target;
  logic             [           NCH-1:0]             chan_drop;
  logic             [           NCH-1:0][SLOT_W-1:0] chan_drop_slot;
  logic             [           NCH-1:0]             drop_release;
  logic             [           NCH-1:0][SLOT_W-1:0] drop_release_slot;
  logic             [           NCH-1:0]             port_done_valid;
  logic             [           NCH-1:0]             port_done_ready;
  logic                                              bind_valid;
  logic                                              bind_ready;
  cel_fb_bind_t                                      bind_report;
  logic                                              plane_valid;
  logic                                              plane_ready;
  cel_fb_done_t                                      plane_report;
  logic                                              free_valid;
  logic                                              free_ready;
  logic             [FB_HARD_SLOT_W-1:0]             free_slot;
  logic             [           NT1-1:0]             t1_req_valid;
  logic             [           NT1-1:0]             t1_req_ready;
  cel_fb_rd_req_t   [           NT1-1:0]             t1_req;
  logic             [           NT1-1:0]             t1_valid;
  logic             [           NT1-1:0]             t1_ready;
  cel_fb_word_t     [           NT1-1:0]             t1_word;
  logic                                              check_req_valid;
  logic                                              check_req_ready;
  cel_fb_rd_req_t                                    check_req;
  logic                                              check_valid;
  logic                                              check_ready;
  cel_fb_word_t                                      check_word;
  logic                                              pc_job_valid;
  logic                                              pc_job_ready;
  cel_pc_job_t                                       pc_job;
  logic                                              pc_result_valid;
  logic                                              pc_result_ready;
  cel_pc_result_t                                    pc_result;
  logic             [           NT1-1:0]             load_valid;
  logic             [           NT1-1:0]             load_ready;
  cel_t1_job_t      [           NT1-1:0]             load_job;
  logic             [           NT1-1:0][       7:0] load_col;
  logic             [           NT1-1:0][     Z-1:0] load_data;
  logic             [           NT1-1:0]             load_last;
  logic             [           NT1-1:0]             stop;
  logic             [           NT1-1:0][SLOT_W-1:0] stop_slot;
  logic             [           NT1-1:0]             t1_result_valid;
  logic             [           NT1-1:0]             t1_result_ready;
  cel_t1_result_t   [           NT1-1:0]             t1_result;
  logic             [           NT1-1:0]             unload_valid;
  logic             [           NT1-1:0]             unload_ready;
  logic             [           NT1-1:0][     Z-1:0] unload_data;
  logic             [           NT1-1:0]             unload_last;
  logic             [           NT1-1:0][SLOT_W-1:0] unload_slot;
  logic                                              oc_word_valid;
  logic                                              oc_word_ready;
  cel_oc_word_t                                      oc_word;
  cel_oc_dump_job_t                                  oc_dump_job;
  cel_fb_llr_word_t                                  oc_dump;
  cel_oc_job_t                                       oc_job;
  logic                                              oc_drop;
  logic             [        SLOT_W-1:0]             oc_drop_slot;
  logic                                              oc_result_valid;
  logic                                              oc_result_ready;
  cel_oc_result_t                                    oc_result;

  always #5 clk = ~clk;

  cel_recovery_seq dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_rl_offset         (rl_offset),
      .i_rl_epoch          (rl_epoch),
      .i_gc_guard          (gc_guard),
      .i_code_dims         (code_dims),
      .i_ladder            (ladder),
      .i_retry_table       (retry_table),
      .i_t2_wait_limit     (wait_limit),
      .i_t1_iter_cap       (8'(T1_CAP)),
      .i_t2_iter_limit     (8'(T2_CAP)),
      .i_rd_job_valid      (rd_job_valid),
      .o_rd_job_ready      (rd_job_ready),
      .i_rd_job            (rd_job),
      .i_rd_drop           (rd_drop),
      .i_rd_drop_slot      (rd_drop_slot),
      .o_rd_result_valid   (rd_result_valid),
      .i_rd_result_ready   (rd_result_ready),
      .o_rd_result         (rd_result),
      .o_rd_result_tier    (rd_result_tier),
      .o_req_valid         (req_valid),
      .i_req_ready         (req_ready),
      .o_req               (req),
      .o_req_target        (req_target),
      .o_chan_drop         (chan_drop),
      .o_chan_drop_slot    (chan_drop_slot),
      .i_drop_release      (drop_release),
      .i_drop_release_slot (drop_release_slot),
      .i_port_done_valid   (port_done_valid),
      .i_port_done_ready   (port_done_ready),
      .i_bind_valid        (bind_valid),
      .o_bind_ready        (bind_ready),
      .i_bind              (bind_report),
      .i_plane_valid       (plane_valid),
      .o_plane_ready       (plane_ready),
      .i_plane             (plane_report),
      .o_free_valid        (free_valid),
      .i_free_ready        (free_ready),
      .o_free_slot         (free_slot),
      .o_fb_t1_req_valid   (t1_req_valid),
      .i_fb_t1_req_ready   (t1_req_ready),
      .o_fb_t1_req         (t1_req),
      .i_fb_t1_valid       (t1_valid),
      .o_fb_t1_ready       (t1_ready),
      .i_fb_t1             (t1_word),
      .o_fb_check_req_valid(check_req_valid),
      .i_fb_check_req_ready(check_req_ready),
      .o_fb_check_req      (check_req),
      .i_fb_check_valid    (check_valid),
      .o_fb_check_ready    (check_ready),
      .i_fb_check          (check_word),
      .o_fb_soft_req_valid (soft_req_valid),
      .i_fb_soft_req_ready (soft_req_ready),
      .o_fb_soft_req       (soft_req),
      .i_fb_soft_valid     (soft_valid),
      .o_fb_soft_ready     (soft_ready),
      .i_fb_soft           (soft_word),
      .o_pc_job_valid      (pc_job_valid),
      .i_pc_job_ready      (pc_job_ready),
      .o_pc_job            (pc_job),
      .i_pc_result_valid   (pc_result_valid),
      .o_pc_result_ready   (pc_result_ready),
      .i_pc_result         (pc_result),
      .o_t1_load_valid     (load_valid),
      .i_t1_load_ready     (load_ready),
      .o_t1_load_job       (load_job),
      .o_t1_load_col       (load_col),
      .o_t1_load_data      (load_data),
      .o_t1_load_last      (load_last),
      .o_t1_stop           (stop),
      .o_t1_stop_slot      (stop_slot),
      .i_t1_result_valid   (t1_result_valid),
      .o_t1_result_ready   (t1_result_ready),
      .i_t1_result         (t1_result),
      .i_t1_unload_valid   (unload_valid),
      .o_t1_unload_ready   (unload_ready),
      .i_t1_unload_data    (unload_data),
      .i_t1_unload_last    (unload_last),
      .i_t1_unload_slot    (unload_slot),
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
      .i_t2_unload_ecc_fail(t2_unload_ecc),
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
      .o_log_valid         (log_valid),
      .o_log_event         (log_event),
      .o_fb_owner_valid    (),
      .o_fb_owner          ()
  );

  // random numbers
  int unsigned rng = 32'h5E0_1234;

  function automatic int unsigned next_rand();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (next_rand() % 100) < percent;
  endfunction

  function automatic int unsigned range(int unsigned low, int unsigned high);
    return low + next_rand() % (high - low + 1);
  endfunction

  int errors = 0;
  int cycle = 0;
  int trace_job = -1;

  function automatic void trace(int j, string message);
    if (j == trace_job) $display("%0d: job %0d: %s", cycle, j, message);
  endfunction

  function automatic void fail(string message);
    if (errors < 20) $display("%0t: ERROR: %s", $time, message);
    errors++;
  endfunction

  // nothing is offered from the first edge in reset on
  int reset_checks = 0;
  logic reset_edge_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && reset_edge_seen) begin
      reset_checks++;
      if (rd_result_valid || (|req_valid) || (|chan_drop) || free_valid || (|t1_req_valid) ||
          check_req_valid || pc_job_valid || (|load_valid) || (|stop) || oc_word_valid ||
          oc_drop || soft_req_valid || t2_load_valid || t2_stop) begin
        fail("output active in reset");
      end
    end
    reset_edge_seen <= !rst_n;
  end

  // knobs
  int unsigned ready_pct = 80;
  int unsigned tr_min = 10;
  int unsigned tr_max = 120;
  int unsigned xfer_min = 6;
  int unsigned xfer_max = 30;
  int          force_slot = -1;
  bit          engines_paused = 1'b0;
  bit          hold_requests = 1'b0;
  bit          present_at_reset_end = 1'b0;

  // faults in the sequencer's own memories: 0 context, 1 state, 2 hold table, 3 pending reads
  int          ecc_target_job = -1;
  int          ecc_target_memory = 0;
  int          ecc_target_bits = 0;
  int          ecc_channel = 0;
  bit          ecc_placed = 1'b0;
  int          mem_events           [SEQ_MEMORIES][2] = '{default: 0};

  // ---------------------------------------------------------------------------------------------
  // jobs and their scenarios

  typedef struct {
    bit              plane_err;
    int              err_plane;
    cel_pc_verdict_e verdict;
    bit              pc_ecc;
    int              weight;
    bit              load_ecc;
    bit              t2_ecc;
    bit              converged;
    int              passes;
    int              c01;
    int              c10;
    int              oc;
    bit              unload_ecc;
    // the relaxed decode of a soft read
    bit              r_load_ecc;
    bit              r_t2_ecc;
    bit              r_converged;
    int              r_passes;
    int              r_c01;
    int              r_c10;
    int              r_oc;
    bit              r_unload_ecc;
    // the soft-data write after the relaxed rung
    bit              d_bus;
  } attempt_t;

  attempt_t        att                            [MAXJ] [ 2] [MAXR];
  int              j_slot                         [MAXJ];
  int              j_channel                      [MAXJ];
  int              j_die                          [MAXJ];
  int              j_code                         [MAXJ];
  bit              j_gc                           [MAXJ];
  int              j_meta                         [MAXJ];
  logic     [31:0] j_page                         [MAXJ];
  logic     [63:0] j_data_addr                    [MAXJ];
  logic     [63:0] j_meta_addr                    [MAXJ];
  logic     [63:0] j_soft_addr                    [MAXJ];
  int              j_drop_stage                   [MAXJ];
  int              j_drop_delay                   [MAXJ];
  int              j_drop_rung                    [MAXJ];
  bit              j_accepted                     [MAXJ];
  bit              j_done                         [MAXJ];
  bit              j_forgotten                    [MAXJ];
  bit              j_drop_sent                    [MAXJ];
  bit              j_ecc_expect                   [MAXJ];
  bit              j_drop_queued                  [MAXJ];
  int              j_accept_cycle                 [MAXJ];
  bit              j_base_seen                    [MAXJ];
  int              j_base                         [MAXJ];
  int              j_requests                     [MAXJ] [ 2];
  int              j_status                       [MAXJ];
  int              j_retries                      [MAXJ];
  int              j_soft                         [MAXJ];
  int              j_retry                        [MAXJ] [16];
  // what was seen of each frame: reads taken again in a recovery slot after a skip, tier-2
  // loads of each read, and the results taken, which tell when the frame's ladder has ended
  bit              rd_reread                      [MAXJ] [ 2] [MAXR];
  int              rd_t2                          [MAXJ] [ 2] [MAXR];
  int              rd_skip_count                  [MAXJ] [ 2] [MAXR];
  int              j_seen_pc                      [MAXJ] [ 2];
  int              j_seen_t1                      [MAXJ] [ 2];
  int              j_seen_t2                      [MAXJ] [ 2];
  int              j_seen_oc                      [MAXJ] [ 2];
  int              j_seen_reads                   [MAXJ] [ 2];
  int              num_jobs = 0;

  // ladder settings of the jobs submitted from now on
  int              cur_retries = 0;
  int              cur_soft = 1;
  int              cur_retry                      [  16];
  int              cur_in_flight = RECOVERY_SLOTS;
  int              cur_share = RECOVERY_SLOTS;
  int              cur_wait_limit = 2;

  task automatic set_ladder(int retries, int soft_planes, int in_flight, int share, int limit);
    cur_retries = retries;
    cur_soft = soft_planes;
    cur_in_flight = in_flight;
    cur_share = share;
    cur_wait_limit = limit;
    ladder <= 16'((share << 12) | (in_flight << 8) | (soft_planes << 4) | retries);
    wait_limit <= 5'(limit);
    for (int i = 0; i < 16; i++) retry_table[i] <= OFFSET_W'(cur_retry[i]);
  endtask

  function automatic void default_attempt(int j, int f, int a);
    att[j][f][a].plane_err = 0;
    att[j][f][a].err_plane = 0;
    att[j][f][a].verdict = PC_DECODE;
    att[j][f][a].pc_ecc = 0;
    att[j][f][a].weight = range(0, 500);
    att[j][f][a].load_ecc = 0;
    att[j][f][a].t2_ecc = 0;
    att[j][f][a].converged = 1;
    att[j][f][a].passes = range(1, 16);
    att[j][f][a].c01 = range(0, 40);
    att[j][f][a].c10 = range(0, 40);
    att[j][f][a].oc = OC_SUCCESS;
    att[j][f][a].unload_ecc = 0;
    att[j][f][a].r_load_ecc = 0;
    att[j][f][a].r_t2_ecc = 0;
    att[j][f][a].r_converged = 1;
    att[j][f][a].r_passes = range(1, 16);
    att[j][f][a].r_c01 = range(0, 40);
    att[j][f][a].r_c10 = range(0, 40);
    att[j][f][a].r_oc = OC_SUCCESS;
    att[j][f][a].r_unload_ecc = 0;
    att[j][f][a].d_bus = 0;
  endfunction

  function automatic int new_job();
    int j;
    j = num_jobs++;
    j_channel[j] = range(0, NCH - 1);
    j_die[j] = range(0, NDIES - 1);
    j_code[j] = range(0, NUM_CODES - 1);
    j_gc[j] = chance(30);
    j_meta[j] = 8 * range(0, 8);
    j_page[j] = next_rand() & 32'h7fff_ffff;
    j_data_addr[j] = {next_rand(), next_rand() & 32'hffff_ffe0};
    j_meta_addr[j] = {next_rand(), next_rand() & 32'hffff_ffe0};
    j_soft_addr[j] = {next_rand(), next_rand() & 32'hffff_ffe0};
    j_drop_stage[j] = DROP_NONE;
    j_drop_delay[j] = 0;
    j_drop_rung[j] = 0;
    j_accepted[j] = 0;
    j_done[j] = 0;
    j_forgotten[j] = 0;
    j_drop_sent[j] = 0;
    j_ecc_expect[j] = 0;
    j_drop_queued[j] = 0;
    j_base_seen[j] = 0;
    j_retries[j] = cur_retries;
    j_soft[j] = cur_soft;
    for (int i = 0; i < 16; i++) j_retry[j][i] = cur_retry[i];
    for (int f = 0; f < 2; f++) begin
      j_requests[j][f] = 0;
      j_seen_pc[j][f] = 0;
      j_seen_t1[j][f] = 0;
      j_seen_t2[j][f] = 0;
      j_seen_oc[j][f] = 0;
      j_seen_reads[j][f] = 0;
      for (int a = 0; a < MAXR; a++) begin
        default_attempt(j, f, a);
        rd_reread[j][f][a] = 0;
        rd_t2[j][f][a] = 0;
        rd_skip_count[j][f][a] = 0;
      end
    end
    return j;
  endfunction

  function automatic void random_attempt(int j, int f, int a);
    int pick;
    pick = range(0, 99);
    att[j][f][a].plane_err = (pick < 4);
    att[j][f][a].err_plane = range(0, 2);
    att[j][f][a].pc_ecc = (pick >= 4 && pick < 8);
    att[j][f][a].weight = range(0, 6);
    pick = range(0, 99);
    att[j][f][a].verdict = (pick < 8) ? PC_ERASED : (pick < 40) ? PC_BYPASS :
        (pick < 50) ? PC_SKIP : PC_DECODE;
    att[j][f][a].load_ecc = chance(4);
    att[j][f][a].t2_ecc = chance(4);
    att[j][f][a].converged = chance(60);
    att[j][f][a].unload_ecc = chance(4);
    pick = range(0, 99);
    att[j][f][a].oc = (pick < 80) ? OC_SUCCESS : (pick < 88) ? OC_CRC : (pick < 94) ? OC_BUS :
        OC_ECC;
    if (att[j][f][a].verdict != PC_BYPASS && att[j][f][a].oc == OC_ECC) begin
      att[j][f][a].oc = OC_SUCCESS;
    end
    att[j][f][a].r_load_ecc = chance(4);
    att[j][f][a].r_t2_ecc = chance(4);
    att[j][f][a].r_converged = chance(60);
    att[j][f][a].r_unload_ecc = chance(4);
    pick = range(0, 99);
    att[j][f][a].r_oc = (pick < 85) ? OC_SUCCESS : (pick < 93) ? OC_CRC : OC_BUS;
    att[j][f][a].d_bus = chance(30);
  endfunction

  function automatic int random_job();
    int j;
    j = new_job();
    for (int f = 0; f < 2; f++) begin
      for (int a = 0; a < MAXR; a++) begin
        random_attempt(j, f, a);
      end
    end
    return j;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // the ladder of one frame, walked from its scenario by the rules of the interface chapter

  typedef struct {
    int rung;
    int offset;
    int planes_extra;
    bit recovery;
  } read_t;

  read_t w_reads[$];
  int    w_rank;
  bit    w_misc;
  int    w_passes;
  int    w_c01;
  int    w_c10;
  int    w_rung;
  int    w_pc;
  int    w_t1;
  int    w_t2;
  int    w_oc;
  bit    w_dump;

  function automatic int saturate(int value);
    return (value > 127) ? 127 : (value < -128) ? -128 : value;
  endfunction

  function automatic int signed8(int value);
    return (value & 8'h80) ? (value & 8'hff) - 256 : value & 8'hff;
  endfunction

  // a decode (none for a bypass) and its check; returns whether the frame has ended
  function automatic bit decode_and_check(bit bypass, bit tier2, bit load_ecc, bit t2_ecc,
                                          bit converged, int passes, int c01, int c10, int oc,
                                          bit unload_ecc, inout bit failed, inout bit failed_ecc);
    if (!bypass) begin
      if (tier2) w_t2++;
      else w_t1++;
      if (load_ecc) begin
        failed = 1;
        failed_ecc = 1;
        return 0;
      end
      w_passes = passes;
      if (!converged || (tier2 && t2_ecc)) begin
        failed = 1;
        return 0;
      end
    end
    w_oc++;
    if (oc == OC_BUS) begin
      w_rank = R_BUS;
      return 1;
    end
    if (oc == OC_CRC) begin
      w_misc |= !(tier2 && unload_ecc);
      failed = 1;
      return 0;
    end
    // only a bypass stream carries the uncorrectable word; after a decode it is a plain failure
    if (oc == OC_ECC) begin
      failed = 1;
      failed_ecc = bypass;
      return 0;
    end
    if (tier2 && unload_ecc) begin
      failed = 1;
      return 0;
    end
    w_rank = R_OK;
    if (!bypass) begin
      w_c01 = c01;
      w_c10 = c10;
    end
    return 1;
  endfunction

  function automatic void walk(int j, int f, int base);
    int R;
    int rung;
    int ecc;
    bit recovery;
    bit best_valid;
    int best_weight;
    int best_offset;
    int n;
    R = j_retries[j];
    rung = 0;
    ecc = 0;
    recovery = 0;
    best_valid = 0;
    best_weight = 0;
    best_offset = 0;
    n = 0;
    w_reads.delete();
    w_rank = R_UNCORR;
    w_misc = 0;
    w_passes = 0;
    w_c01 = 0;
    w_c10 = 0;
    w_rung = 0;
    w_pc = 0;
    w_t1 = 0;
    w_t2 = 0;
    w_oc = 0;
    w_dump = 0;
    while (1) begin
      read_t    rd;
      attempt_t a;
      bit       failed;
      bit       failed_ecc;
      bit       soft_ok;
      if (n >= MAXR) begin
        fail($sformatf("job %0d frame %0d: scenario too short for its ladder", j, f));
        return;
      end
      rd.rung = rung;
      if (rung == 0) rd.offset = base;
      else if (rung <= R) rd.offset = saturate(signed8(base) + signed8(j_retry[j][rung-1])) & 8'hff;
      else rd.offset = best_valid ? best_offset : base;
      rd.planes_extra = (rung == R + 1) ? j_soft[j] : 0;
      rd.recovery = recovery;
      w_reads.push_back(rd);
      a = att[j][f][n];
      w_rung = rung;
      w_passes = 0;
      failed = 0;
      failed_ecc = 0;
      soft_ok = 0;
      if (a.plane_err && (a.err_plane <= rd.planes_extra)) begin
        failed = 1;
      end else if (rung == R + 1) begin
        soft_ok = 1;
        if (decode_and_check(
                0,
                1,
                a.load_ecc,
                a.t2_ecc,
                a.converged,
                a.passes,
                a.c01,
                a.c10,
                a.oc,
                a.unload_ecc,
                failed,
                failed_ecc
            )) begin
          return;
        end
      end else begin
        w_pc++;
        if (a.pc_ecc) begin
          failed = 1;
          failed_ecc = 1;
        end else begin
          if (!best_valid || a.weight < best_weight) begin
            best_valid  = 1;
            best_weight = a.weight;
            best_offset = rd.offset;
          end
          if (a.verdict == PC_ERASED) begin
            w_rank = R_ERASED;
            return;
          end else if (a.verdict == PC_SKIP && !recovery && rd_reread[j][f][n]) begin
            // past the wait limit: the same rung again in a recovery slot
            recovery = 1;
            n++;
            continue;
          end else if (decode_and_check(
                  a.verdict == PC_BYPASS,
                  a.verdict == PC_SKIP,
                  a.load_ecc,
                  a.t2_ecc,
                  a.converged,
                  a.passes,
                  a.c01,
                  a.c10,
                  a.oc,
                  a.unload_ecc,
                  failed,
                  failed_ecc
              )) begin
            return;
          end
        end
      end
      n++;
      if (failed_ecc && ecc == 0) begin
        ecc = 1;
        continue;
      end
      if (failed_ecc) begin
        w_passes = 0;
        w_rank   = R_ECC;
        return;
      end
      if (rung < R + 1) begin
        rung++;
        ecc = 0;
        recovery = 1;
        continue;
      end
      w_rung = R + 2;
      if (soft_ok) begin
        bit r_failed;
        bit r_failed_ecc;
        r_failed = 0;
        r_failed_ecc = 0;
        w_passes = 0;
        if (decode_and_check(
                0,
                1,
                a.r_load_ecc,
                a.r_t2_ecc,
                a.r_converged,
                a.r_passes,
                a.r_c01,
                a.r_c10,
                a.r_oc,
                a.r_unload_ecc,
                r_failed,
                r_failed_ecc
            )) begin
          return;
        end
        // the soft data goes through the checker, and a refused write ends the frame BUS_ERROR
        w_dump = 1;
        w_oc++;
        w_rank = a.d_bus ? R_BUS : R_UNCORR;
        return;
      end
      w_rank = R_UNCORR;
      return;
    end
  endfunction

  // expected outcome of one frame
  function automatic void frame_outcome(int j, int f, output int rank, output bit misc,
                                        output int passes, output int c01, output int c10,
                                        output int rung, output bit refused);
    walk(j, f, j_base[j]);
    rank = w_rank;
    refused = w_dump && (w_rank == R_BUS);
    misc = w_misc;
    passes = w_passes;
    c01 = (w_rank == R_OK) ? w_c01 : 0;
    c10 = (w_rank == R_OK) ? w_c10 : 0;
    rung = w_rung;
  endfunction

  // every read, decode and check of the frame's ladder has been seen
  function automatic bit ladder_seen(int j, int f);
    if (!j_base_seen[j]) return 0;
    walk(j, f, j_base[j]);
    return j_seen_reads[j][f] == w_reads.size() && j_seen_pc[j][f] == w_pc &&
        j_seen_t1[j][f] == w_t1 && j_seen_t2[j][f] == w_t2 && j_seen_oc[j][f] == w_oc;
  endfunction

  function automatic int rank_status(int rank);
    case (rank)
      R_OK: return ST_OK;
      R_ERASED: return ST_ERASED;
      R_UNCORR: return ST_UNCORRECTABLE;
      R_ECC: return ST_ECC_ERROR;
      default: return ST_BUS_ERROR;
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // data of a read: pid = (2 * job + frame) * MAXR + read

  function automatic int pid_of(int j, int f, int a);
    return (2 * j + f) * MAXR + a;
  endfunction

  function automatic int pid_job(int pid);
    return pid / (2 * MAXR);
  endfunction

  function automatic int pid_frame(int pid);
    return (pid / MAXR) % 2;
  endfunction

  function automatic int pid_read(int pid);
    return pid % MAXR;
  endfunction

  function automatic int unsigned mix(int unsigned x);
    x ^= x >> 16;
    x *= 32'h7feb352d;
    x ^= x >> 15;
    x *= 32'h846ca68b;
    x ^= x >> 16;
    return x;
  endfunction

  function automatic logic [Z-1:0] pattern(int pid, int k);
    logic [Z-1:0] word;
    for (int i = 0; i < Z / 32; i++) begin
      word[32*i+:32] = mix(pid * 32'h9e3779b9 + k * 32'h85ebca6b + i);
    end
    return word;
  endfunction

  function automatic logic [Z-1:0] decoded(int pid, int k);
    return pattern(pid, k) ^ {(Z / 32) {32'h5a5a_a5a5}};
  endfunction

  function automatic logic [Z-1:0] decoded_relaxed(int pid, int k);
    return pattern(pid, k) ^ {(Z / 32) {32'h0ff0_3cc3}};
  endfunction

  function automatic logic [Z-1:0][FB_LLR_W-1:0] llr_pattern(int pid, int k);
    logic [Z*FB_LLR_W-1:0] word;
    for (int i = 0; i < FB_LLR_W; i++) word[Z*i+:Z] = pattern(pid + 977 * i, k + 131);
    return word;
  endfunction

  function automatic int payload_of(int j);
    return 8 * (FRAME_DATA_BYTES + j_meta[j] / FR + CRC_BYTES);
  endfunction

  function automatic int mb_of(int j);
    return code_dims[j_code[j]].mb;
  endfunction

  function automatic int kb_of(int j);
    return code_dims[j_code[j]].nb - code_dims[j_code[j]].mb;
  endfunction

  function automatic int words_of(int j);
    return (payload_of(j) + Z - 1) / Z + mb_of(j);
  endfunction

  function automatic int col_of(int j, int k);
    int pc;
    pc = (payload_of(j) + Z - 1) / Z;
    return (k < pc) ? k : kb_of(j) + k - pc;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // job manager model

  int slot_job                  [ JOB_SLOTS];
  int slot_free_at              [ JOB_SLOTS];
  int submit_q                  [         $];
  int drop_q                    [         $];
  int presented = -1;
  int results_seen = 0;
  int count_status              [        16];
  int count_drops_aborted = 0;
  int count_withdraw = 0;
  int count_dropped_report = 0;
  int count_stop = 0;
  int count_oc_dropped = 0;
  int count_reread = 0;
  int count_behind_released = 0;
  int count_stage_sent          [DROP_KINDS];

  task automatic queue_drop(int j);
    if (j_accepted[j] && !j_done[j] && !j_drop_queued[j] && !j_forgotten[j]) begin
      j_drop_queued[j] = 1;
      drop_q.push_back(j);
    end
  endtask

  task automatic trigger(int j, int stage);
    if (j_drop_stage[j] == stage) begin
      queue_drop(j);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // channel ports and frame buffer

  typedef struct {
    int job;
    int frame;
    int attempt;
    int planes;
    int plane;
    bit recovery;
    int rslot;
    bit dropped;
    bit released;
    int ready_at;
  } entry_t;

  typedef struct {
    bit                is_release;
    int                slot;
    int                job;
    int                frame;
    int                attempt;
    int                plane;
    int                planes;
    bit                recovery;
    int                rslot;
    cel_plane_status_e status;
    int                hard;
  } item_t;

  entry_t outq            [NCH] [$];
  item_t  portq           [NCH] [$];
  item_t  fbq             [NCH] [$];
  int     xfer_state      [NCH];
  int     xfer_left       [NCH];
  int     xfer_hard       [NCH];
  int     chan_block      [NCH];
  bit     plane_out_valid;
  item_t  plane_out;
  int     plane_rr = 0;
  int     bind_rr = 0;

  localparam int XF_IDLE = 0;
  localparam int XF_BIND = 1;
  localparam int XF_LIVE = 2;
  localparam int XF_ABSORB = 3;

  // hard-read slots: owner plane or -1, and whether a skipped read waits in it for tier 2
  int hard_owner [HARD_SLOTS];
  bit hard_stream[HARD_SLOTS];
  bit hard_skip  [HARD_SLOTS];

  // recovery slots: the read that was last placed there, and the frame's first read into it
  int rec_owner  [RECOVERY_SLOTS];
  int rec_user   [RECOVERY_SLOTS];
  int max_holders = 0;
  int count_skip_wait = 0;
  int count_pc_results = 0;
  int count_failed_planes = 0;
  int count_skip_reread = 0;
  int count_soft = 0;
  int count_relaxed = 0;
  int count_dump = 0;
  int count_dump_refused = 0;
  int count_t2_stop = 0;
  int count_rung_hist [20];

  typedef struct {
    int hard;
    int pid;
    int words;
    int k;
    bit ecc_word;
  } lane_t;

  lane_t t1_lane   [NT1] [$];
  lane_t check_lane[  $];

  typedef struct {
    int pid;
    int hard;
    int rslot;
    int words;
    int k;
    bit ecc_word;
    bit relaxed;
    bit dump;
  } soft_lane_t;

  soft_lane_t soft_lane[$];

  // tier 2: one frame at a time
  localparam int T2_IDLE = 0;
  localparam int T2_LOADING = 1;
  localparam int T2_DECODING = 2;
  localparam int T2_RESULT = 3;
  localparam int T2_UNLOAD = 4;

  int t2_state = T2_IDLE;
  int t2_pid;
  bit t2_relaxed;
  bit t2_stopped;
  bit t2_load_ecc_seen;
  int t2_k;
  int t2_due;
  bit t2_paused = 0;

  // ---------------------------------------------------------------------------------------------
  // precheck, engine and checker models

  typedef struct {
    int pid;
    int hard;
    int due;
  } pc_entry_t;

  pc_entry_t pc_q[$];

  localparam int EN_LOADING = 0;
  localparam int EN_WAITING = 1;
  localparam int EN_DECODING = 2;
  localparam int EN_RESULT = 3;
  localparam int EN_UNLOAD = 4;

  typedef struct {
    int pid;
    int state;
    bit stopped;
    int k;
    int due;
  } en_frame_t;

  en_frame_t en_q          [NT1] [$];
  int        dispatch_order[  $];
  bit        dispatch_retry[  $];
  longint    dispatch_cycle[  $];

  // tier-1 results of first reads at the sequencer's event stage, for the engine share
  typedef struct {
    longint cycle;
    bit     gc;
    int     passes;
  } first_result_t;

  first_result_t first_results[$];
  bit            engine_retry [int];
  longint        event_cycle = 0;

  typedef struct {
    int pid;
    int slot;
    bit bypass;
    bit relaxed;
    bit dump;
    int k;
    int words;
    bit ecc;
    bit dropped;
    bit complete;
    int due;
  } oc_frame_t;

  oc_frame_t oc_q[$];

  // ---------------------------------------------------------------------------------------------
  // read-level offsets and their history

  typedef struct {
    int cycle;
    int value;
  } offset_change_t;

  offset_change_t offset_hist[NCH * NDIES][$];

  function automatic bit offset_seen(int ch, int die, int value, int from, int upto);
    int current;
    current = -1;
    foreach (offset_hist[ch*NDIES+die][i]) begin
      if (offset_hist[ch*NDIES+die][i].cycle <= from) begin
        current = offset_hist[ch*NDIES+die][i].value;
      end else if (offset_hist[ch*NDIES+die][i].cycle <= upto) begin
        if (offset_hist[ch*NDIES+die][i].value == value) return 1;
      end
    end
    return current == value;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // checks when a job completes: no unit may still hold it

  function automatic bit held_anywhere(int j, output string where);
    where = "";
    for (int c = 0; c < NCH; c++) begin
      foreach (outq[c][i]) begin
        if (outq[c][i].job == j && !outq[c][i].released) begin
          where = outq[c][i].dropped ? "drop entry in the port" : "live channel entry";
        end
      end
      if ((xfer_state[c] == XF_BIND || xfer_state[c] == XF_LIVE) && outq[c].size() > 0 &&
          outq[c][0].job == j)
        where = "plane in transfer";
      foreach (portq[c][i]) begin
        if (portq[c][i].job == j) begin
          where = portq[c][i].is_release ? "release in the port" : "report in the port";
        end
      end
      foreach (fbq[c][i]) begin
        if (fbq[c][i].job == j) where = "report in the frame buffer";
      end
    end
    if (plane_out_valid && plane_out.job == j) where = "report presented";
    foreach (pc_q[i]) if (pid_job(pc_q[i].pid) == j) where = "precheck";
    for (int e = 0; e < NT1; e++) begin
      foreach (t1_lane[e][i]) if (pid_job(t1_lane[e][i].pid) == j) where = "engine load stream";
      foreach (en_q[e][i]) begin
        if (pid_job(en_q[e][i].pid) == j && en_q[e][i].state < EN_UNLOAD) where = "engine";
      end
    end
    foreach (check_lane[i]) if (pid_job(check_lane[i].pid) == j) where = "check stream";
    foreach (soft_lane[i]) if (pid_job(soft_lane[i].pid) == j) where = "soft stream";
    if (t2_state != T2_IDLE && t2_state != T2_UNLOAD && pid_job(t2_pid) == j) where = "tier 2";
    foreach (oc_q[i]) if (pid_job(oc_q[i].pid) == j) where = "checker";
    return where != "";
  endfunction

  // work of one frame anywhere around the sequencer
  function automatic bit frame_held(int j, int f);
    for (int c = 0; c < NCH; c++) begin
      foreach (outq[c][i]) begin
        if (outq[c][i].job == j && outq[c][i].frame == f && !outq[c][i].released) return 1;
      end
      foreach (portq[c][i]) if (portq[c][i].job == j && portq[c][i].frame == f) return 1;
      foreach (fbq[c][i]) if (fbq[c][i].job == j && fbq[c][i].frame == f) return 1;
    end
    if (plane_out_valid && plane_out.job == j && plane_out.frame == f) return 1;
    foreach (pc_q[i]) if (pc_q[i].pid / MAXR == 2 * j + f) return 1;
    for (int e = 0; e < NT1; e++) begin
      foreach (t1_lane[e][i]) if (t1_lane[e][i].pid / MAXR == 2 * j + f) return 1;
      foreach (en_q[e][i]) begin
        if (en_q[e][i].pid / MAXR == 2 * j + f && en_q[e][i].state < EN_UNLOAD) return 1;
      end
    end
    foreach (check_lane[i]) if (check_lane[i].pid / MAXR == 2 * j + f) return 1;
    foreach (soft_lane[i]) if (soft_lane[i].pid / MAXR == 2 * j + f) return 1;
    if (t2_state != T2_IDLE && t2_state != T2_UNLOAD && t2_pid / MAXR == 2 * j + f) return 1;
    foreach (oc_q[i]) if (oc_q[i].pid / MAXR == 2 * j + f) return 1;
    return 0;
  endfunction

  // A frame holds its recovery slot until its ladder has ended, so a read of another frame
  // into the slot before that would overwrite data the frame may still read.
  function automatic bit frame_ended(int pid);
    int j;
    int f;
    string where;
    j = pid_job(pid);
    f = pid_frame(pid);
    if (j_done[j] || j_forgotten[j]) return 1;
    if (j_drop_sent[j]) return !frame_held(j, f);
    return ladder_seen(j, f);
  endfunction

  function automatic int recovery_holders(int channel);
    int n;
    n = 0;
    for (int r = 0; r < RECOVERY_SLOTS; r++) begin
      if (rec_user[r] >= 0 && !frame_ended(
              rec_user[r]
          ) && (channel < 0 || j_channel[pid_job(
              rec_user[r]
          )] == channel)) begin
        n++;
      end
    end
    return n;
  endfunction

  task automatic check_result(cel_result_t r);
    int j;
    int worst;
    int iters;
    int sum01;
    int sum10;
    int rung;
    bit misc;
    bit soft_refused;
    string where;
    j = slot_job[r.slot];
    if (j < 0) begin
      fail($sformatf("result for idle slot %0d", r.slot));
      return;
    end
    trace(j, $sformatf("result status %0d", r.status));
    if (j_done[j]) fail($sformatf("job %0d completed twice", j));
    j_done[j] = 1;
    results_seen++;
    count_status[r.status]++;
    if (held_anywhere(j, where)) begin
      fail($sformatf("job %0d reported while held: %s", j, where));
    end
    worst = R_OK;
    iters = 0;
    sum01 = 0;
    sum10 = 0;
    misc = 0;
    rung = 0;
    soft_refused = 0;
    for (int f = 0; f < FR; f++) begin
      int rank;
      bit m;
      int p;
      int c01;
      int c10;
      int rg;
      bit rf;
      frame_outcome(j, f, rank, m, p, c01, c10, rg, rf);
      soft_refused |= rf;
      if (rg > rung) rung = rg;
      if (rank > worst) worst = rank;
      if (p > iters) iters = p;
      sum01 += c01;
      sum10 += c10;
      misc |= m;
    end
    if (j_ecc_expect[j]) begin
      if (r.status != ST_ECC_ERROR || r.poison || r.miscorrection || r.iterations != 0) begin
        fail($sformatf("job %0d with a bad table word: status %0d poison %0d misc %0d passes %0d",
                       j, r.status, r.poison, r.miscorrection, r.iterations));
      end
      return;
    end
    if (j_drop_sent[j] && r.status == ST_ABORTED) begin
      count_drops_aborted++;
      return;
    end
    if (j_drop_sent[j] && j_drop_stage[j] != DROP_RANDOM) begin
      fail($sformatf("job %0d dropped at stage %0d reported %0d", j, j_drop_stage[j], r.status));
      return;
    end
    if (r.status != rank_status(worst)) begin
      fail($sformatf("job %0d status %0d, expected %0d", j, r.status, rank_status(worst)));
    end
    if (r.poison != ((worst == R_UNCORR) || soft_refused)) begin
      fail($sformatf("job %0d poison %0d", j, r.poison));
    end
    if (r.miscorrection != misc) fail($sformatf("job %0d miscorrection %0d", j, r.miscorrection));
    if (r.rung != rung || r.refresh_hint) begin
      fail($sformatf(
           "job %0d rung %0d, expected %0d, refresh hint %0d", j, r.rung, rung, r.refresh_hint));
    end
    // counts of every outcome: corrected bits only from frames that end OK, passes of the
    // last decode of each frame
    if (r.iterations != iters || r.corrected_0to1 != sum01 || r.corrected_1to0 != sum10) begin
      fail($sformatf(
           "job %0d counts %0d %0d %0d, expected %0d %0d %0d",
           j,
           r.iterations,
           r.corrected_0to1,
           r.corrected_1to0,
           iters,
           sum01,
           sum10
           ));
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // the environment, one step per clock

  task automatic reset_models();
    drop_q.delete();
    presented = -1;
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (slot_job[s] >= 0) j_forgotten[slot_job[s]] = 1;
      slot_job[s] = -1;
      slot_free_at[s] = 0;
    end
    for (int c = 0; c < NCH; c++) begin
      outq[c].delete();
      portq[c].delete();
      fbq[c].delete();
      xfer_state[c] = XF_IDLE;
      chan_block[c] = 0;
    end
    plane_out_valid = 0;
    for (int h = 0; h < HARD_SLOTS; h++) begin
      hard_owner[h]  = -1;
      hard_stream[h] = 0;
      hard_skip[h]   = 0;
    end
    for (int r = 0; r < RECOVERY_SLOTS; r++) begin
      rec_owner[r] = -1;
      rec_user[r]  = -1;
    end
    soft_lane.delete();
    t2_state = T2_IDLE;
    soft_req_ready <= 0;
    soft_valid <= 0;
    t2_load_ready <= 0;
    t2_result_valid <= 0;
    t2_unload_valid <= 0;
    for (int e = 0; e < NT1; e++) begin
      t1_lane[e].delete();
      en_q[e].delete();
    end
    check_lane.delete();
    pc_q.delete();
    oc_q.delete();
    rd_job_valid <= 0;
    rd_drop <= 0;
    rd_result_ready <= 0;
    req_ready <= '0;
    drop_release <= '0;
    port_done_valid <= '0;
    port_done_ready <= '0;
    bind_valid <= 0;
    plane_valid <= 0;
    free_ready <= 0;
    t1_req_ready <= '0;
    t1_valid <= '0;
    check_req_ready <= 0;
    check_valid <= 0;
    pc_job_ready <= 0;
    pc_result_valid <= 0;
    load_ready <= '0;
    t1_result_valid <= '0;
    unload_valid <= '0;
    oc_word_ready <= 0;
    oc_result_valid <= 0;
  endtask

  task automatic present_next();
    int candidates[$];
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (slot_job[s] < 0 && slot_free_at[s] <= cycle && (force_slot < 0 || s == force_slot)) begin
        candidates.push_back(s);
      end
    end
    if (candidates.size() > 0) begin
      int j;
      int s;
      j = submit_q[0];
      s = candidates[range(0, candidates.size()-1)];
      presented = j;
      rd_job.slot <= SLOT_W'(s);
      rd_job.gc <= j_gc[j];
      rd_job.code <= CODE_W'(j_code[j]);
      rd_job.channel <= CHAN_W'(j_channel[j]);
      rd_job.die <= DIE_W'(j_die[j]);
      rd_job.page <= j_page[j];
      rd_job.meta_len <= 7'(j_meta[j]);
      rd_job.data_addr <= j_data_addr[j];
      rd_job.meta_addr <= j_meta_addr[j];
      rd_job.soft_addr <= j_soft_addr[j];
    end
  endtask

  // job manager: submission, drops and results
  task automatic step_job_manager();
    // results
    if (rd_result_valid && rd_result_ready) begin
      int j;
      j = slot_job[rd_result.slot];
      check_result(rd_result);
      // a decoded frame has a tier, and an aborted job has none
      if (rd_result.status == ST_ABORTED && rd_result_tier != LOG_TIER_NONE ||
          rd_result.status == ST_OK && rd_result.iterations != 0 &&
          rd_result_tier == LOG_TIER_NONE) begin
        fail($sformatf(
             "result tier %0d with status %0d and %0d passes",
             rd_result_tier,
             rd_result.status,
             rd_result.iterations
             ));
      end
      if (j >= 0) begin
        slot_job[rd_result.slot] = -1;
        slot_free_at[rd_result.slot] = cycle + REUSE_DELAY;
      end
    end
    rd_result_ready <= chance(ready_pct);

    // submission
    if (rd_job_valid && rd_job_ready) begin
      int j;
      j = presented;
      j_accepted[j] = 1;
      j_accept_cycle[j] = cycle;
      j_slot[j] = rd_job.slot;
      slot_job[rd_job.slot] = j;
      if (j_drop_stage[j] == DROP_RANDOM) j_drop_delay[j] = cycle + range(1, 3000);
      presented = -1;
      void'(submit_q.pop_front());
    end else if (presented >= 0 && chance(2)) begin
      // a presented job can go away without a handshake
      presented = -1;
    end
    if (presented < 0 && submit_q.size() > 0 && chance(60)) present_next();
    rd_job_valid <= (presented >= 0);

    // drops, one a cycle
    for (int s = 0; s < JOB_SLOTS; s++) begin
      int j;
      j = slot_job[s];
      if (j >= 0 && j_drop_stage[j] == DROP_RANDOM && cycle == j_drop_delay[j]) queue_drop(j);
    end
    rd_drop <= 0;
    while (drop_q.size() > 0) begin
      int j;
      j = drop_q.pop_front();
      if (!j_done[j] && !j_forgotten[j] && slot_job[j_slot[j]] == j) begin
        rd_drop <= 1;
        rd_drop_slot <= SLOT_W'(j_slot[j]);
        j_drop_sent[j] = 1;
        count_stage_sent[j_drop_stage[j]]++;
        trace(j, $sformatf("drop, stage %0d", j_drop_stage[j]));
        break;
      end
    end
  endtask

  // channel ports: requests, transfers, drops, reports and releases
  task automatic step_channels();
    for (int c = 0; c < NCH; c++) begin
      // requests, each checked against the next read of the frame's ladder
      if (req_valid[c] && req_ready[c]) begin
        int j;
        int f;
        j = slot_job[req[c].slot];
        f = req[c].page.frame;
        if (j < 0 || !j_accepted[j] || j_done[j]) begin
          fail($sformatf("request for idle slot %0d", req[c].slot));
        end else begin
          entry_t e;
          logic [31:0] page;
          int n;
          page = j_page[j];
          page[31] = f;
          n = j_requests[j][f];
          if (c != j_channel[j] || req[c].die != j_die[j] || req[c].page != page ||
              req[c].payload_bits != payload_of(
                  j
              ) || req[c].kb != kb_of(
                  j
              ) || req[c].mb != mb_of(
                  j
              ) || f >= FR) begin
            fail($sformatf("request fields of job %0d frame %0d", j, f));
          end
          if (!j_base_seen[j]) begin
            if (!offset_seen(c, j_die[j], req[c].offset, j_accept_cycle[j], cycle)) begin
              fail($sformatf("job %0d offset %0d was not the die's offset", j, req[c].offset));
            end
            j_base_seen[j] = 1;
            j_base[j] = req[c].offset;
          end
          // a recovery read right after a skipped hard read that tier 2 never loaded is the
          // same rung read again past the wait limit
          if (n > 0 && req_target[c].recovery && req[c].soft_count == 0 &&
              att[j][f][n-1].verdict == PC_SKIP && rd_t2[j][f][n-1] == 0 &&
              !att[j][f][n-1].pc_ecc &&
              !(att[j][f][n-1].plane_err && att[j][f][n-1].err_plane == 0)) begin
            walk(j, f, j_base[j]);
            if (n - 1 < w_reads.size() && !w_reads[n-1].recovery) rd_reread[j][f][n-1] = 1;
          end
          walk(j, f, j_base[j]);
          if (n >= w_reads.size()) begin
            fail($sformatf("job %0d frame %0d: read %0d is past the end of its ladder", j, f, n));
          end else if (req[c].offset != OFFSET_W'(w_reads[n].offset) ||
                       req[c].soft_count != w_reads[n].planes_extra ||
                       req_target[c].recovery != w_reads[n].recovery) begin
            fail($sformatf(
                 "job %0d frame %0d read %0d (rung %0d): offset %0d soft %0d recovery %0d, expected %0d %0d %0d",
                 j,
                 f,
                 n,
                 w_reads[n].rung,
                 req[c].offset,
                 req[c].soft_count,
                 req_target[c].recovery,
                 OFFSET_W'(w_reads[n].offset),
                 w_reads[n].planes_extra,
                 w_reads[n].recovery
                 ));
          end else if (w_reads[n].rung < 20) begin
            count_rung_hist[w_reads[n].rung]++;
          end
          if (req_target[c].recovery) begin
            int r;
            r = req_target[c].slot;
            if (rec_user[r] >= 0 && pid_job(
                    rec_user[r]
                ) * 2 + pid_frame(
                    rec_user[r]
                ) != 2 * j + f && !frame_ended(
                    rec_user[r]
                )) begin
              fail($sformatf(
                   "recovery slot %0d given to job %0d frame %0d while job %0d holds it",
                   r,
                   j,
                   f,
                   pid_job(
                       rec_user[r]
                   )
                   ));
            end
            rec_user[r]  = pid_of(j, f, n);
            rec_owner[r] = pid_of(j, f, n);
            if (recovery_holders(-1) > cur_in_flight) begin
              fail($sformatf(
                   "%0d recovery slots in use, limit %0d", recovery_holders(-1), cur_in_flight));
            end
            if (recovery_holders(c) > cur_share) begin
              fail($sformatf(
                   "%0d recovery slots of channel %0d in use, share %0d",
                   recovery_holders(
                       c
                   ),
                   c,
                   cur_share
                   ));
            end
            if (recovery_holders(-1) > max_holders) max_holders = recovery_holders(-1);
          end
          e.job = j;
          e.frame = f;
          e.attempt = n;
          e.planes = req[c].soft_count + 1;
          e.plane = 0;
          e.recovery = req_target[c].recovery;
          e.rslot = req_target[c].slot;
          count_reread += (n > 0 && w_reads.size() > n && w_reads[n].rung == w_reads[n-1].rung);
          e.dropped  = 0;
          e.released = 0;
          e.ready_at = cycle + range(tr_min, tr_max);
          j_requests[j][f]++;
          foreach (outq[c][i]) begin
            if (outq[c][i].released && j_slot[outq[c][i].job] == req[c].slot) begin
              count_behind_released++;
              break;
            end
          end
          outq[c].push_back(e);
          trace(j, $sformatf("request frame %0d read %0d", f, n));
          trigger(j, DROP_AT_ISSUE);
          if (j_drop_stage[j] == DROP_AT_RUNG && n < w_reads.size() &&
              w_reads[n].rung == j_drop_rung[j]) begin
            queue_drop(j);
          end
        end
      end
      if (req_valid[c] && !req_ready[c] && slot_job[req[c].slot] >= 0) begin
        trigger(slot_job[req[c].slot], DROP_AT_REGISTER);
      end

      // Drops mark every outstanding entry of the slot. A plane in transfer goes on, and its
      // report then ends the entry without a release. Every other entry releases at once and
      // stays to absorb its plane.
      if (chan_drop[c]) begin
        foreach (outq[c][i]) begin
          if (j_slot[outq[c][i].job] == chan_drop_slot[c] && !outq[c][i].dropped) begin
            outq[c][i].dropped = 1;
            trace(outq[c][i].job, $sformatf("channel drop, entry %0d state %0d", i, xfer_state[c]));
            if (!(i == 0 && (xfer_state[c] == XF_BIND || xfer_state[c] == XF_LIVE))) begin
              item_t it;
              it.is_release = 1;
              it.slot = j_slot[outq[c][i].job];
              it.job = outq[c][i].job;
              it.frame = outq[c][i].frame;
              it.attempt = outq[c][i].attempt;
              it.plane = 0;
              it.planes = 1;
              it.recovery = 0;
              it.rslot = 0;
              it.status = PLANE_OK;
              it.hard = 0;
              portq[c].push_back(it);
              outq[c][i].released = 1;
            end
          end
        end
        if (slot_job[chan_drop_slot[c]] < 0 || c != j_channel[slot_job[chan_drop_slot[c]]]) begin
          fail("drop on the wrong channel");
        end
      end

      // transfer of the head entry
      case (xfer_state[c])
        XF_IDLE: begin
          if (outq[c].size() > 0 && outq[c][0].ready_at <= cycle) begin
            xfer_left[c] = range(xfer_min, xfer_max);
            xfer_state[c] = outq[c][0].dropped ? XF_ABSORB : outq[c][0].recovery ? XF_LIVE :
                XF_BIND;
            xfer_hard[c] = -1;
            if (!outq[c][0].dropped) trigger(outq[c][0].job, DROP_AT_TRANSFER);
          end
        end
        XF_LIVE, XF_ABSORB: begin
          if (chance(80)) xfer_left[c]--;
          if (xfer_left[c] <= 0) begin
            entry_t e;
            item_t  it;
            bit     last;
            e = outq[c][0];
            last = (e.plane == e.planes - 1);
            if (last) void'(outq[c].pop_front());
            else begin
              outq[c][0].plane++;
              outq[c][0].ready_at = cycle + 1;
            end
            it.slot = j_slot[e.job];
            it.job = e.job;
            it.frame = e.frame;
            it.attempt = e.attempt;
            it.plane = e.plane;
            it.planes = e.planes;
            it.recovery = e.recovery;
            it.rslot = e.rslot;
            it.hard = xfer_hard[c];
            it.status = (att[e.job][e.frame][e.attempt].plane_err &&
                         att[e.job][e.frame][e.attempt].err_plane == e.plane) ? PLANE_READ_ERR :
                PLANE_OK;
            trace(e.job, $sformatf(
                  "plane end frame %0d live %0d dropped %0d",
                  e.frame,
                  xfer_state[c] == XF_LIVE,
                  e.dropped
                  ));
            if (xfer_state[c] == XF_LIVE) begin
              it.is_release = 0;
              portq[c].push_back(it);
              count_dropped_report += e.dropped;
            end
            if (e.dropped && !e.released && (xfer_state[c] == XF_ABSORB || !last)) begin
              it.is_release = 1;
              portq[c].push_back(it);
              if (!last) outq[c][0].released = 1;
            end
            if (!last && e.dropped) outq[c][0].dropped = 1;
            xfer_state[c] = XF_IDLE;
          end
        end
        default: begin
        end
      endcase

      // port output, in the order the items arose
      if (port_done_valid[c] && port_done_ready[c]) begin
        trace(portq[c][0].job, "report leaves the port");
        fbq[c].push_back(portq[c].pop_front());
      end
      drop_release[c] <= 0;
      port_done_valid[c] <= 0;
      if (portq[c].size() > 0) begin
        if (portq[c][0].is_release) begin
          trace(portq[c][0].job, "release");
          drop_release[c] <= 1;
          drop_release_slot[c] <= SLOT_W'(portq[c][0].slot);
          void'(portq[c].pop_front());
        end else begin
          port_done_valid[c] <= 1;
        end
      end
      port_done_ready[c] <= (fbq[c].size() < 2) && chance(90);

      req_ready[c] <= (outq[c].size() < CREDITS) && !hold_requests && chance(ready_pct);
    end
  endtask

  task automatic step_frame_buffer();
    // binding report and bindings, one a cycle, channels in turn, lowest free slot
    if (bind_valid && bind_ready) bind_valid <= 0;
    if (!bind_valid || bind_ready) begin
      for (int i = 0; i < NCH; i++) begin
        int c;
        c = (bind_rr + i) % NCH;
        if (xfer_state[c] == XF_BIND) begin
          int h;
          h = -1;
          for (int s = HARD_SLOTS - 1; s >= 0; s--) if (hard_owner[s] < 0) h = s;
          if (h >= 0) begin
            hard_owner[h] = pid_of(outq[c][0].job, outq[c][0].frame, outq[c][0].attempt);
            xfer_hard[c]  = h;
            xfer_state[c] = XF_LIVE;
            bind_valid <= 1;
            bind_report.slot <= SLOT_W'(j_slot[outq[c][0].job]);
            bind_report.hard_slot <= FB_HARD_SLOT_W'(h);
            bind_rr = c + 1;
          end
          break;
        end
      end
    end

    // plane reports through a held output register
    if (plane_valid && plane_ready) begin
      trace(plane_out.job, "plane report taken");
      if (plane_out.status != PLANE_OK) count_failed_planes++;
      if (plane_out.status != PLANE_OK && !plane_out.recovery) hard_owner[plane_out.hard] = -1;
      if (plane_out.plane == plane_out.planes - 1) begin
        j_seen_reads[plane_out.job][plane_out.frame]++;
      end
      plane_out_valid = 0;
      plane_valid <= 0;
    end
    if (!plane_out_valid) begin
      for (int i = 0; i < NCH; i++) begin
        int c;
        c = (plane_rr + i) % NCH;
        if (fbq[c].size() > 0) begin
          plane_out = fbq[c].pop_front();
          plane_out_valid = 1;
          plane_valid <= 1;
          plane_report.slot <= SLOT_W'(plane_out.slot);
          plane_report.plane <= PLANE_W'(plane_out.plane);
          plane_report.status <= plane_out.status;
          plane_report.held <= (plane_out.status == PLANE_OK);
          plane_report.buffer.recovery <= plane_out.recovery;
          plane_report.buffer.index <= plane_out.recovery ? FB_SLOT_W'(plane_out.rslot) :
              FB_SLOT_W'(plane_out.hard);
          plane_rr = c + 1;
          break;
        end
      end
    end

    // frees
    if (free_valid && free_ready) begin
      if (hard_owner[free_slot] < 0 || hard_stream[free_slot]) begin
        fail($sformatf("free of hard-read slot %0d that is not held", free_slot));
      end else if (hard_skip[free_slot]) begin
        int pid;
        pid = hard_owner[free_slot];
        if (!j_drop_sent[pid_job(pid)]) begin
          count_skip_reread++;
          if (rd_skip_count[pid_job(pid)][pid_frame(pid)][pid_read(pid)] < cur_wait_limit) begin
            fail($sformatf(
                 "skipped read of job %0d read again with %0d waiting, limit %0d",
                 pid_job(
                     pid
                 ),
                 rd_skip_count[pid_job(
                     pid
                 )][pid_frame(
                     pid
                 )][pid_read(
                     pid
                 )],
                 cur_wait_limit
                 ));
          end
        end
      end
      hard_owner[free_slot] = -1;
      hard_skip[free_slot]  = 0;
    end
    free_ready <= chance(ready_pct);
  endtask

  function automatic bit lane_request(input cel_fb_rd_req_t r, input bit is_check, output lane_t l);
    int pid;
    int j;
    if (r.buffer.recovery) begin
      l.hard = -1;
      pid = rec_owner[r.buffer.index];
      if (pid < 0) begin
        fail($sformatf("stream request for recovery slot %0d that holds no read", r.buffer.index));
        return 0;
      end
    end else begin
      l.hard = r.buffer.index;
      pid = hard_owner[l.hard];
      if (pid < 0 || hard_stream[l.hard]) begin
        fail($sformatf("stream request for hard-read slot %0d that holds no plane", l.hard));
        return 0;
      end
    end
    j = pid_job(pid);
    if (pid_read(pid) != j_requests[j][pid_frame(pid)] - 1) begin
      fail($sformatf("stream request for job %0d reads an old read", j));
    end
    if (!r.free_at_end || r.plane != 0 || r.payload_bits != payload_of(
            j
        ) || r.kb != kb_of(
            j
        ) || r.mb != mb_of(
            j
        )) begin
      fail($sformatf("stream request fields for job %0d", j));
    end
    if (l.hard >= 0) hard_stream[l.hard] = 1;
    l.pid = pid;
    l.words = words_of(j);
    l.k = 0;
    l.ecc_word = is_check ? (att[j][pid_frame(pid)][pid_read(pid)].oc == OC_ECC) :
        att[j][pid_frame(pid)][pid_read(pid)].load_ecc;
    return 1;
  endfunction

  function automatic cel_fb_word_t lane_word(lane_t l);
    cel_fb_word_t w;
    w.col = COL_W'(col_of(pid_job(l.pid), l.k));
    w.last = (l.k == l.words - 1);
    w.ecc_fail = l.ecc_word && (l.k == 3);
    w.data = pattern(l.pid, l.k);
    return w;
  endfunction

  // read streams: engine loads and the bypass stream
  task automatic step_streams();
    for (int e = 0; e < NT1; e++) begin
      if (t1_req_valid[e] && t1_req_ready[e]) begin
        lane_t l;
        if (lane_request(t1_req[e], 0, l)) t1_lane[e].push_back(l);
      end
      if (t1_valid[e] && t1_ready[e]) begin
        t1_lane[e][0].k++;
        if (t1_lane[e][0].k == t1_lane[e][0].words) begin
          if (t1_lane[e][0].hard >= 0) begin
            hard_stream[t1_lane[e][0].hard] = 0;
            hard_owner[t1_lane[e][0].hard]  = -1;
          end
          void'(t1_lane[e].pop_front());
        end
      end
      t1_req_ready[e] <= (t1_lane[e].size() < 2) && chance(ready_pct);
      if (t1_lane[e].size() > 0 && (t1_valid[e] && !t1_ready[e] || chance(85))) begin
        t1_valid[e] <= 1;
        t1_word[e]  <= lane_word(t1_lane[e][0]);
      end else begin
        t1_valid[e] <= 0;
      end
    end

    if (check_req_valid && check_req_ready) begin
      lane_t l;
      if (lane_request(check_req, 1, l)) check_lane.push_back(l);
    end
    if (check_valid && check_ready) begin
      check_lane[0].k++;
      if (check_lane[0].k == check_lane[0].words) begin
        if (check_lane[0].hard >= 0) begin
          hard_stream[check_lane[0].hard] = 0;
          hard_owner[check_lane[0].hard]  = -1;
        end
        void'(check_lane.pop_front());
      end
    end
    check_req_ready <= (check_lane.size() < 2) && chance(ready_pct);
    if (check_lane.size() > 0 && (check_valid && !check_ready || chance(85))) begin
      check_valid <= 1;
      check_word  <= lane_word(check_lane[0]);
    end else begin
      check_valid <= 0;
    end
  endtask

  // precheck: four jobs at most, results in order
  task automatic step_precheck();
    // a skipped hard read waits for tier 2 within the limit, counted at its verdict
    if (pc_result_valid && pc_result_ready) begin
      int pid;
      pid = pc_q[0].pid;
      count_pc_results++;
      j_seen_pc[pid_job(pid)][pid_frame(pid)]++;
      if (pc_q[0].hard >= 0 && pc_result.verdict == PC_SKIP && !pc_result.ecc_fail) begin
        int waiting;
        waiting = 0;
        for (int h = 0; h < HARD_SLOTS; h++) waiting += hard_skip[h];
        rd_skip_count[pid_job(pid)][pid_frame(pid)][pid_read(pid)] = waiting;
        hard_skip[pc_q[0].hard] = 1;
        count_skip_wait++;
      end
      void'(pc_q.pop_front());
    end
    if (pc_job_valid && pc_job_ready) begin
      pc_entry_t p;
      int j;
      p.hard = pc_job.buffer.recovery ? -1 - int'(pc_job.buffer.index) : pc_job.buffer.index;
      p.pid  = pc_job.buffer.recovery ? rec_owner[pc_job.buffer.index] : hard_owner[p.hard];
      p.due  = cycle + range(24, 60);
      if (p.pid < 0) begin
        fail("precheck job for an empty slot");
      end else begin
        j = pid_job(p.pid);
        if (pc_job.slot != j_slot[j] || pc_job.code != j_code[j] || pc_job.plane != 0 ||
            pc_job.payload_bits != payload_of(
                j
            )) begin
          fail($sformatf("precheck job fields for job %0d", j));
        end
        pc_q.push_back(p);
        trigger(j, DROP_AT_PRECHECK);
      end
    end
    pc_job_ready <= (pc_q.size() < 4) && chance(ready_pct);
    pc_result_valid <= 0;
    if (pc_q.size() > 0 && (pc_q[0].due <= cycle)) begin
      attempt_t t;
      int pid;
      pid = pc_q[0].pid;
      t   = att[pid_job(pid)][pid_frame(pid)][pid_read(pid)];
      pc_result_valid <= 1;
      pc_result.slot <= SLOT_W'(j_slot[pid_job(pid)]);
      pc_result.buffer.recovery <= (pc_q[0].hard < 0);
      pc_result.buffer.index <= (pc_q[0].hard < 0) ? FB_SLOT_W'(-1 - pc_q[0].hard) :
          FB_SLOT_W'(pc_q[0].hard);
      pc_result.verdict <= t.verdict;
      pc_result.ecc_fail <= t.pc_ecc;
      pc_result.ones <= PC_ONES_W'(next_rand());
      pc_result.weight <= PC_WEIGHT_W'(t.weight);
    end
  endtask

  // tier-1 engines: two channel buffers, results and unloads in load order
  task automatic step_engines();
    for (int e = 0; e < NT1; e++) begin
      int buffers;
      int decoding;
      // stop requests
      if (stop[e]) begin
        foreach (en_q[e][i]) begin
          if (j_slot[pid_job(
                  en_q[e][i].pid
              )] == stop_slot[e] && en_q[e][i].state <= EN_DECODING) begin
            en_q[e][i].stopped = 1;
            if (en_q[e][i].state == EN_DECODING) en_q[e][i].due = cycle + 1;
          end
        end
      end

      // loads
      if (load_valid[e] && load_ready[e]) begin
        int idx;
        int pid;
        int j;
        int f;
        idx = -1;
        foreach (en_q[e][i]) if (en_q[e][i].state == EN_LOADING) idx = i;
        if (t1_lane[e].size() == 0) begin
          fail("load word without a stream");
        end else begin
          pid = t1_lane[e][0].pid;
          j   = pid_job(pid);
          f   = pid_frame(pid);
          if (idx < 0) begin
            en_frame_t n;
            logic [31:0] page;
            page = j_page[j];
            page[31] = f;
            n.pid = pid;
            n.state = EN_LOADING;
            n.stopped = 0;
            n.k = 0;
            n.due = 0;
            en_q[e].push_back(n);
            idx = en_q[e].size() - 1;
            if (load_job[e].slot != j_slot[j] || load_job[e].code != j_code[j] ||
                load_job[e].die != j_die[j] || load_job[e].page != page ||
                load_job[e].attempt != rung_of(
                    pid
                ) || load_job[e].payload_bits != payload_of(
                    j
                )) begin
              fail($sformatf("load job fields for job %0d frame %0d", j, f));
            end
            trigger(j, DROP_AT_LOAD);
          end
          if (en_q[e][idx].pid != pid || load_data[e] != pattern(
                  pid, en_q[e][idx].k
              ) || load_col[e] != col_of(
                  j, en_q[e][idx].k
              ) || load_last[e] != (en_q[e][idx].k == words_of(
                  j
              ) - 1)) begin
            fail($sformatf("load word %0d of job %0d", en_q[e][idx].k, j));
          end
          en_q[e][idx].k++;
          if (load_last[e]) begin
            en_q[e][idx].state = EN_WAITING;
            en_q[e][idx].k = 0;
          end
        end
      end

      // decode one frame at a time
      decoding = 0;
      foreach (en_q[e][i]) if (en_q[e][i].state == EN_DECODING) decoding = 1;
      foreach (en_q[e][i]) begin
        if (en_q[e][i].state == EN_DECODING && cycle >= en_q[e][i].due) begin
          en_q[e][i].state = EN_RESULT;
        end
      end
      if (!decoding && !engines_paused) begin
        foreach (en_q[e][i]) begin
          if (en_q[e][i].state == EN_WAITING) begin
            en_q[e][i].state = EN_DECODING;
            en_q[e][i].due   = en_q[e][i].stopped ? cycle + 1 : cycle + range(5, 60);
            break;
          end
        end
      end

      // result of the oldest frame not yet reported
      if (t1_result_valid[e] && t1_result_ready[e]) begin
        foreach (en_q[e][i]) begin
          if (en_q[e][i].state == EN_RESULT) begin
            en_q[e][i].state = EN_UNLOAD;
            j_seen_t1[pid_job(en_q[e][i].pid)][pid_frame(en_q[e][i].pid)]++;
            break;
          end
        end
      end
      t1_result_valid[e] <= 0;
      foreach (en_q[e][i]) begin
        if (en_q[e][i].state < EN_UNLOAD) begin
          if (en_q[e][i].state == EN_RESULT) begin
            attempt_t t;
            int pid;
            pid = en_q[e][i].pid;
            t   = att[pid_job(pid)][pid_frame(pid)][pid_read(pid)];
            t1_result_valid[e] <= 1;
            t1_result[e].slot <= SLOT_W'(j_slot[pid_job(pid)]);
            t1_result[e].stopped <= en_q[e][i].stopped;
            t1_result[e].converged <= t.converged && !en_q[e][i].stopped;
            t1_result[e].passes <= en_q[e][i].stopped ? 8'd0 : 8'(t.passes);
            t1_result[e].corrected_0to1 <= en_q[e][i].stopped ? 16'd0 : 16'(t.c01);
            t1_result[e].corrected_1to0 <= en_q[e][i].stopped ? 16'd0 : 16'(t.c10);
          end
          break;
        end
      end

      // unload of the oldest reported frame
      if (unload_valid[e] && unload_ready[e]) begin
        en_q[e][0].k++;
        if (en_q[e][0].k == words_of(pid_job(en_q[e][0].pid))) void'(en_q[e].pop_front());
      end
      if (en_q[e].size() > 0 && en_q[e][0].state == EN_UNLOAD &&
          (unload_valid[e] && !unload_ready[e] || chance(
              85
          ))) begin
        int pid;
        pid = en_q[e][0].pid;
        unload_valid[e] <= 1;
        unload_data[e]  <= decoded(pid, en_q[e][0].k);
        unload_last[e]  <= (en_q[e][0].k == words_of(pid_job(pid)) - 1);
        unload_slot[e]  <= SLOT_W'(j_slot[pid_job(pid)]);
      end else begin
        unload_valid[e] <= 0;
      end

      buffers = 0;
      foreach (en_q[e][i]) if (en_q[e][i].state <= EN_DECODING) buffers++;
      load_ready[e] <= (buffers < 2 || (buffers == 2 && en_q[e][en_q[e].size()-1].state ==
                                         EN_LOADING)) && chance(
          ready_pct
      );
    end
  endtask

  // output checker: four frames in flight, results in order after the writes
  task automatic step_checker();
    int open;
    if (oc_result_valid && oc_result_ready) begin
      j_seen_oc[pid_job(oc_q[0].pid)][pid_frame(oc_q[0].pid)]++;
      void'(oc_q.pop_front());
    end
    if (oc_drop) begin
      foreach (oc_q[i]) begin
        if (oc_q[i].slot == oc_drop_slot) oc_q[i].dropped = 1;
      end
    end
    if (oc_word_valid && oc_word_ready) begin
      int idx;
      idx = -1;
      foreach (oc_q[i]) if (!oc_q[i].complete) idx = i;
      if (idx < 0) begin
        oc_frame_t n;
        int j;
        int f;
        logic [31:0] page;
        j = slot_job[oc_job.slot];
        f = oc_job.page.frame;
        if (j < 0 || j_requests[j][f] == 0) begin
          fail($sformatf("checker frame of an idle slot %0d job %0d frame %0d", oc_job.slot, j, f));
          j = 0;
        end
        page = j_page[j];
        page[31] = f;
        n.pid = pid_of(j, f, j_requests[j][f] - 1);
        n.slot = oc_job.slot;
        n.relaxed = (oc_job.attempt == j_retries[j] + 2);
        n.dump = oc_dump_job.dump;
        n.bypass = (att[j][f][pid_read(n.pid)].verdict == PC_BYPASS) &&
            (rung_of(n.pid) <= j_retries[j]) && !n.dump;
        if (n.dump && (!n.relaxed || oc_dump_job.soft_addr != j_soft_addr[j])) begin
          fail($sformatf("soft-data dump context of job %0d frame %0d", j, f));
        end
        n.k = 0;
        n.words = words_of(j);
        n.ecc = 0;
        n.dropped = 0;
        n.complete = 0;
        n.due = 0;
        if ((!n.relaxed && oc_job.attempt != rung_of(
                n.pid
            )) || !oc_job.converged || oc_job.code != j_code[j] || oc_job.die != j_die[j] ||
                oc_job.page != page || oc_job.meta_len != j_meta[j] ||
                oc_job.data_addr != j_data_addr[j] || oc_job.meta_addr != j_meta_addr[j]) begin
          fail($sformatf("checker context of job %0d frame %0d", j, f));
        end
        oc_q.push_back(n);
        idx = oc_q.size() - 1;
        trigger(j, DROP_AT_CHECK);
      end
      if (oc_q[idx].dump) begin
        if (oc_dump.llr != llr_pattern(
                oc_q[idx].pid + 10, oc_q[idx].k
            ) || oc_dump.last != (oc_q[idx].k == oc_q[idx].words - 1)) begin
          fail($sformatf("dump word %0d of plane %0d", oc_q[idx].k, oc_q[idx].pid));
        end
      end else if (oc_word.data != (oc_q[idx].bypass ? pattern(
              oc_q[idx].pid, oc_q[idx].k
          ) : oc_q[idx].relaxed ? decoded_relaxed(
              oc_q[idx].pid, oc_q[idx].k
          ) : decoded(
              oc_q[idx].pid, oc_q[idx].k
          )) || oc_word.last != (oc_q[idx].k == oc_q[idx].words - 1)) begin
        fail($sformatf("checker word %0d of plane %0d", oc_q[idx].k, oc_q[idx].pid));
      end
      oc_q[idx].ecc |= oc_q[idx].dump ? oc_dump.ecc_fail : oc_word.ecc_fail;
      oc_q[idx].k++;
      if (oc_word.last) begin
        oc_q[idx].complete = 1;
        oc_q[idx].due = cycle + range(8, 120);
      end
    end
    open = 0;
    foreach (oc_q[i]) open++;
    oc_word_ready   <= chance(ready_pct) && (open < 4 || !oc_q[open-1].complete);
    oc_result_valid <= 0;
    if (oc_q.size() > 0 && oc_q[0].complete && oc_q[0].due <= cycle) begin
      int pid;
      int kind;
      pid = oc_q[0].pid;
      kind = oc_q[0].dump ? (att[pid_job(pid)][pid_frame(pid)][pid_read(pid)].d_bus ? OC_BUS :
                             OC_SUCCESS) : oc_q[0].relaxed ? att[pid_job(pid)][pid_frame(pid)][
          pid_read(pid)].r_oc : att[pid_job(pid)][pid_frame(pid)][pid_read(pid)].oc;
      if (oc_q[0].dump && kind == OC_BUS && !oc_q[0].dropped && !oc_result_valid) begin
        count_dump_refused++;
      end
      oc_result_valid <= 1;
      oc_result <= '0;
      oc_result.slot <= SLOT_W'(oc_q[0].slot);
      oc_result.frame <= pid_frame(pid);
      oc_result.attempt <= '0;
      if (oc_q[0].dropped) begin
        oc_result.dropped <= 1;
        if (!oc_result_valid) count_oc_dropped++;
      end else begin
        oc_result.ecc_fail <= oc_q[0].ecc;
        oc_result.bus_error <= (kind == OC_BUS);
        oc_result.crc_fail <= (kind == OC_CRC);
        oc_result.miscorrection <= !oc_q[0].ecc && (kind == OC_CRC);
        oc_result.success <= !oc_q[0].ecc && (kind == OC_SUCCESS);
      end
    end
  endtask

  function automatic int rung_of(int pid);
    walk(pid_job(pid), pid_frame(pid), j_base[pid_job(pid)]);
    return (pid_read(pid) < w_reads.size()) ? w_reads[pid_read(pid)].rung : -1;
  endfunction

  // soft stream of the frame buffer and the tier-2 engine
  task automatic step_tier2();
    int head_pid;
    bit head_relaxed;
    bit head_dump;
    head_pid = (soft_lane.size() > 0) ? soft_lane[0].pid : -1;
    head_dump = (soft_lane.size() > 0) && soft_lane[0].dump;
    head_relaxed = (soft_lane.size() > 0) ? soft_lane[0].relaxed : 0;
    if (soft_req_valid && soft_req_ready) begin
      soft_lane_t l;
      int pid;
      int j;
      int f;
      int n;
      bit ok;
      ok = 1;
      if (soft_req.buffer.recovery) begin
        l.hard = -1;
        l.rslot = soft_req.buffer.index;
        pid = rec_owner[l.rslot];
      end else begin
        l.hard = soft_req.buffer.index;
        l.rslot = -1;
        pid = hard_owner[l.hard];
        if (pid >= 0 && hard_stream[l.hard]) pid = -1;
      end
      if (pid < 0) begin
        fail("soft request for a slot that holds no read");
        ok = 0;
      end
      if (ok) begin
        j = pid_job(pid);
        f = pid_frame(pid);
        n = pid_read(pid);
        walk(j, f, j_base[j]);
        if (n >= w_reads.size()) begin
          fail($sformatf("soft request of job %0d for a read past its ladder", j));
        end else if (soft_req.planes != w_reads[n].planes_extra + 1 || soft_req.channel != j_channel[j] ||
                     soft_req.die != j_die[j] || soft_req.payload_bits != payload_of(
                j
            ) || soft_req.kb != kb_of(
                j
            ) || soft_req.mb != mb_of(
                j
            ) || !soft_req.free_at_end) begin
          fail($sformatf("soft request fields of job %0d frame %0d", j, f));
        end
        if (l.hard >= 0) begin
          // a skipped read taken by tier 2 waited within the limit
          hard_stream[l.hard] = 1;
          if (hard_skip[l.hard] && rd_skip_count[j][f][n] > cur_wait_limit) begin
            fail($sformatf(
                 "skipped read of job %0d waited with %0d others, limit %0d",
                 j,
                 rd_skip_count[j][f][n],
                 cur_wait_limit
                 ));
          end
          hard_skip[l.hard] = 0;
        end
        l.pid = pid;
        l.dump = (rd_t2[j][f][n] == 2);
        l.relaxed = (rd_t2[j][f][n] == 1);
        l.words = words_of(j);
        l.k = 0;
        l.ecc_word = l.dump ? 1'b0 : l.relaxed ? att[j][f][n].r_load_ecc : att[j][f][n].load_ecc;
        rd_t2[j][f][n]++;
        count_dump += l.dump;
        if (rd_t2[j][f][n] > 3 || (rd_t2[j][f][n] >= 2 && w_reads[n].planes_extra == 0)) begin
          fail($sformatf(
               "job %0d frame %0d read %0d loaded into tier 2 %0d times", j, f, n, rd_t2[j][f][n]));
        end
        count_soft += (w_reads[n].planes_extra > 0) && !l.relaxed && !l.dump;
        trace(j, $sformatf("soft request frame %0d read %0d relaxed %0d", f, n, l.relaxed));
        count_relaxed += l.relaxed;
        soft_lane.push_back(l);
      end
    end
    if (soft_valid && soft_ready) begin
      soft_lane[0].k++;
      if (soft_lane[0].k == soft_lane[0].words) begin
        if (soft_lane[0].hard >= 0) begin
          hard_stream[soft_lane[0].hard] = 0;
          hard_owner[soft_lane[0].hard]  = -1;
        end
        void'(soft_lane.pop_front());
      end
    end
    soft_req_ready <= (soft_lane.size() < 2) && chance(ready_pct);
    if (soft_lane.size() > 0 && (soft_valid && !soft_ready || chance(85))) begin
      soft_valid <= 1;
      soft_word.col <= COL_W'(col_of(pid_job(soft_lane[0].pid), soft_lane[0].k));
      soft_word.last <= (soft_lane[0].k == soft_lane[0].words - 1);
      soft_word.ecc_fail <= soft_lane[0].ecc_word && (soft_lane[0].k == 3);
      soft_word.llr <= llr_pattern(
          soft_lane[0].pid + (soft_lane[0].dump ? 10 : soft_lane[0].relaxed ? 5 : 0), soft_lane[0].k
      );
    end else begin
      soft_valid <= 0;
    end

    // the engine takes the stream as it is passed on, with the frame's context
    if (head_dump) begin
      if (t2_load_valid) fail("tier-2 load during a soft-data dump");
    end else if (t2_load_valid != soft_valid || (soft_valid && (t2_load_ready != soft_ready))) begin
      fail("tier-2 load is not the soft stream");
    end
    if (t2_stop && (t2_state == T2_LOADING || t2_state == T2_DECODING) &&
        t2_stop_slot == j_slot[pid_job(
            t2_pid
        )]) begin
      // the stop is held until the result, and the engine acts on its first cycle
      if (!t2_stopped) begin
        count_t2_stop++;
        if (t2_state == T2_DECODING) t2_due = cycle + 1;
      end
      t2_stopped = 1;
    end
    if (t2_load_valid && t2_load_ready) begin
      int pid;
      int j;
      pid = head_pid;
      j   = pid_job(pid);
      if (t2_state == T2_IDLE) begin
        t2_state = T2_LOADING;
        t2_pid = pid;
        t2_relaxed = head_relaxed;
        t2_stopped = 0;
        t2_load_ecc_seen = 0;
        t2_k = 0;
        if (t2_load_job.slot != j_slot[j] || t2_load_job.code != j_code[j] ||
            t2_load_job.payload_bits != payload_of(
                j
            ) || t2_load_job.relaxed != t2_relaxed) begin
          fail($sformatf("tier-2 job fields of job %0d", j));
        end
        trigger(j, DROP_AT_T2);
      end
      if (t2_pid != pid || t2_load_word.llr != llr_pattern(
              pid + (t2_relaxed ? 5 : 0), t2_k
          ) || t2_load_word.last != (t2_k == words_of(
              j
          ) - 1)) begin
        fail($sformatf("tier-2 load word %0d of job %0d", t2_k, j));
      end
      t2_load_ecc_seen |= t2_load_word.ecc_fail;
      t2_k++;
      if (t2_load_word.last) begin
        t2_state = T2_DECODING;
        t2_k = 0;
        t2_due = cycle + (t2_stopped || t2_load_ecc_seen ? 1 : range(5, 80));
      end
    end
    if (t2_state == T2_DECODING && cycle >= t2_due && !(t2_paused && !t2_stopped)) begin
      t2_state = T2_RESULT;
    end

    t2_result_valid <= 0;
    if (t2_result_valid && t2_result_ready) begin
      j_seen_t2[pid_job(t2_pid)][pid_frame(t2_pid)]++;
      t2_state = T2_UNLOAD;
    end else if (t2_state == T2_RESULT) begin
      attempt_t t;
      bit conv;
      bit mem_ecc;
      t = att[pid_job(t2_pid)][pid_frame(t2_pid)][pid_read(t2_pid)];
      mem_ecc = t2_relaxed ? t.r_t2_ecc : t.t2_ecc;
      conv = (t2_relaxed ? t.r_converged : t.converged) && !t2_stopped && !t2_load_ecc_seen &&
          !mem_ecc;
      t2_result_valid <= 1;
      trace(pid_job(t2_pid), $sformatf("tier-2 result converged %0d stopped %0d", conv, t2_stopped
            ));
      t2_result.slot <= SLOT_W'(j_slot[pid_job(t2_pid)]);
      t2_result.converged <= conv;
      t2_result.stopped <= t2_stopped;
      t2_result.ecc_fail <= mem_ecc && !t2_stopped && !t2_load_ecc_seen;
      t2_result.load_ecc_fail <= t2_load_ecc_seen;
      t2_result.iterations <= (t2_stopped || t2_load_ecc_seen) ? 8'd0 :
          8'(t2_relaxed ? t.r_passes : t.passes);
      t2_result.corrected_0to1 <= conv ? 16'(t2_relaxed ? t.r_c01 : t.c01) : 16'd0;
      t2_result.corrected_1to0 <= conv ? 16'(t2_relaxed ? t.r_c10 : t.c10) : 16'd0;
    end

    // every frame is unloaded after its result
    if (t2_unload_valid && t2_unload_ready) begin
      t2_k++;
      if (t2_unload_last) begin
        t2_state = T2_IDLE;
        t2_k = 0;
      end
    end
    if (t2_state == T2_UNLOAD && (t2_unload_valid && !t2_unload_ready || chance(85))) begin
      attempt_t t;
      t = att[pid_job(t2_pid)][pid_frame(t2_pid)][pid_read(t2_pid)];
      t2_unload_valid <= 1;
      t2_unload_data  <= t2_relaxed ? decoded_relaxed(t2_pid, t2_k) : decoded(t2_pid, t2_k);
      t2_unload_last  <= (t2_k == words_of(pid_job(t2_pid)) - 1);
      t2_unload_slot  <= SLOT_W'(j_slot[pid_job(t2_pid)]);
      t2_unload_ecc   <= (t2_relaxed ? t.r_unload_ecc : t.unload_ecc) && (t2_k == 2);
    end else begin
      t2_unload_valid <= 0;
    end
    t2_load_ready <= (t2_state == T2_IDLE || t2_state == T2_LOADING) && chance(ready_pct);
  endtask

  // tracked offsets move all the time
  task automatic step_offsets();
    if (chance(30)) begin
      int c;
      int d;
      int v;
      c = range(0, NCH - 1);
      d = range(0, NDIES - 1);
      v = range(0, 255);
      rl_offset[c][d] <= OFFSET_W'(v);
      offset_hist[c*NDIES+d].push_back('{cycle + 1, v});
    end
  endtask

  bit progress = $test$plusargs("progress");

  // tracker and log events: the die's epoch is fixed here, and a tier-2 memory report names the
  // frame that tier 2 holds
  int count_trk_read = 0;
  int count_trk_success = 0;
  int count_log = 0;
  int count_log_skip[2] = '{0, 0};
  int count_log_misc = 0;
  int count_oc_misc = 0;

  always @(posedge clk) begin
    if (rst_n && trk_read_valid) begin
      count_trk_read++;
      if (trk_read.bits == 0 || trk_read.erased && trk_read.failed)
        fail("tracker read event fields");
    end
    if (rst_n && trk_success_valid) begin
      count_trk_success++;
      if (trk_success.epoch != TRK_EPOCH_W'(3 * trk_success.channel + trk_success.die + 1)) begin
        fail($sformatf(
             "tracker success epoch %0d of channel %0d die %0d",
             trk_success.epoch,
             trk_success.channel,
             trk_success.die
             ));
      end
    end
    if (rst_n) begin
      count_log += $countones(log_valid);
      if (log_valid[0] && !(log_event[0].entry.kind inside {LOG_READ_ERROR, LOG_MISCORRECTION,
                                                             LOG_BUS_ERROR, LOG_SKIP})) begin
        fail("sequencer log event kind");
      end
      // every checker result with a miscorrection is logged once
      if (oc_result_valid && oc_result_ready && oc_result.miscorrection) count_oc_misc++;
      if (log_valid[0] && log_event[0].entry.kind == LOG_MISCORRECTION) count_log_misc++;
      // skips: detail 0 decoded by tier 2, 1 read again in a recovery slot, nothing decoded yet
      if (log_valid[0] && log_event[0].entry.kind == LOG_SKIP) begin
        if (log_event[0].entry.detail > 4'd1 || log_event[0].entry.tier != LOG_TIER_NONE)
          fail("skip log event fields");
        else count_log_skip[log_event[0].entry.detail]++;
      end
      // own memories: context, state and hold tables name the job's slot, pending reads only
      // the channel's queue
      for (int m = 0; m < SEQ_MEMORIES; m++) begin
        if (log_valid[1+T2_MEMORIES+m]) begin
          cel_log_event_t ev;
          int want_memory;
          ev = log_event[1+T2_MEMORIES+m];
          want_memory = (m == 3) ? 48 + ecc_channel : 44 + m;
          mem_events[m][ev.entry.kind == LOG_ECC_FAILED]++;
          if (!(ev.entry.kind inside {LOG_ECC_CORRECTED, LOG_ECC_FAILED}) ||
              ev.entry.memory != LOG_MEMORY_W'(want_memory) || ev.entry.detail != '0 ||
              ev.entry.tier != LOG_TIER_NONE || ev.slot_valid != (m != 3) ||
              (m != 3 && (ecc_target_job < 0 || ev.slot != SLOT_W'(j_slot[ecc_target_job])))) begin
            fail($sformatf("sequencer memory %0d log event fields: kind %0d memory %0d slot %0d/%0d",
                           m, ev.entry.kind, ev.entry.memory, ev.slot_valid, ev.slot));
          end
        end
      end
      // tier-2 memories are 13, 14 and 15 of the memory table, with detail 0
      for (int m = 0; m < T2_MEMORIES; m++) begin
        if (log_valid[1+m] && (log_event[1+m].entry.memory != LOG_MEMORY_W'(13 + m) ||
                               log_event[1+m].entry.detail != '0 ||
                               log_event[1+m].entry.tier != LOG_TIER_2 ||
                               log_event[1+m].entry.kind != LOG_ECC_CORRECTED)) begin
          fail($sformatf("tier-2 memory %0d log event fields", m));
        end
      end
    end
    t2_ecc_corrected <= chance(1) ? T2_MEMORIES'(1 << $urandom_range(T2_MEMORIES - 1)) : '0;
    t2_ecc_failed <= '0;
  end

  // dispatch order, seen where the sequencer hands a frame to an engine
  always @(posedge clk) begin
    if (rst_n) begin
      count_withdraw += dut.step_req_withdraw;
      count_stop += $countones(stop);
    end
    event_cycle++;
    if (!rst_n) first_results.delete();
    if (rst_n && dut.step_dispatch) begin
      dispatch_order.push_back(pid_of(
                               slot_job[dut.event_r.slot],
                               dut.event_r.frame,
                               j_requests[slot_job[dut.event_r.slot]][dut.event_r.frame] - 1
                               ));
      dispatch_retry.push_back(dut.step_t1_req.buffer.recovery);
      dispatch_cycle.push_back(event_cycle);
      engine_retry[2 * slot_job[dut.event_r.slot] + dut.event_r.frame] =
          dut.step_t1_req.buffer.recovery;
    end
    if (rst_n && dut.event_r.kind == cel_seq_pkg::EV_DECODED && slot_job[dut.event_r.slot] >= 0 &&
        !dut.event_r.stopped &&
        !engine_retry[2 * slot_job[dut.event_r.slot] + dut.event_r.frame]) begin
      first_results.push_back('{event_cycle, j_gc[slot_job[dut.event_r.slot]],
                                int'(dut.event_r.passes)});
    end
  end

  always @(posedge clk) begin
    if (rst_n && dut.event_r.kind != 0 && dut.step_unexpected) begin
      $display("%0d: unexpected event %0d slot %0d frame %0d job %0d states %0d %0d", cycle,
               dut.event_r.kind, dut.event_r.slot, dut.event_r.frame, slot_job[dut.event_r.slot],
               dut.state_in.frame[0].hold.state, dut.state_in.frame[FR-1].hold.state);
    end
    if (trace_job >= 0 && j_accepted[trace_job] && dut.event_r.kind != 0 &&
        dut.event_r.slot == j_slot[trace_job]) begin
      $display("%0d: dut event %0d slot %0d active %0d dropped %0d", cycle, dut.event_r.kind,
               dut.event_r.slot, dut.active[dut.event_r.slot], dut.dropped[dut.event_r.slot]);
    end
    cycle++;
    if (errors > 40) begin
      $display("FAIL: %s: %0d errors", TEST_NAME, errors);
      $fatal(1);
    end
    if (progress && cycle % 2000 == 0) begin
      $display("cycle %0d: results %0d, submit %0d, errors %0d", cycle, results_seen,
               submit_q.size(), errors);
      $fflush();
    end
    if (!rst_n) begin
      reset_models();
      if (present_at_reset_end && submit_q.size() > 0) begin
        present_next();
        rd_job_valid <= (presented >= 0);
      end
    end else begin
      // consumers first, so that each sees the word it takes
      step_job_manager();
      step_channels();
      step_precheck();
      step_engines();
      step_checker();
      step_frame_buffer();
      step_streams();
      step_tier2();
    end
    step_offsets();
  end

  // ---------------------------------------------------------------------------------------------
  // test phases

  int phase_jobs[$];

  task automatic submit(int j);
    submit_q.push_back(j);
    phase_jobs.push_back(j);
  endtask

  int max_slot_queue = 0;

  always @(posedge clk) begin
    if (rst_n && 32'(dut.u_recovery.wait_count) > max_slot_queue) begin
      max_slot_queue = 32'(dut.u_recovery.wait_count);
    end
  end

  task automatic wait_done(string name, int limit);
    int start;
    bit pending;
    start = cycle;
    do begin
      @(posedge clk);
      pending = 0;
      foreach (phase_jobs[i]) begin
        if (!j_done[phase_jobs[i]] && !j_forgotten[phase_jobs[i]]) pending = 1;
      end
    end while (pending && cycle - start < limit);
    if (pending) begin
      foreach (phase_jobs[i]) begin
        if (!j_done[phase_jobs[i]] && !j_forgotten[phase_jobs[i]]) begin
          fail($sformatf("%s: job %0d did not complete", name, phase_jobs[i]));
          break;
        end
      end
    end
    repeat (200) @(posedge clk);
    // decisions of a dropped frame may still be draining from tier 2
    for (int n = 0; n < 4000 && (t2_state != T2_IDLE || soft_lane.size() != 0); n++) begin
      @(posedge clk);
    end
    for (int h = 0; h < HARD_SLOTS; h++) begin
      if (hard_owner[h] >= 0) fail($sformatf("%s: hard-read slot %0d still held", name, h));
    end
    if (dut.u_recovery.used_r != 0 || t2_state != T2_IDLE || soft_lane.size() != 0) begin
      fail($sformatf(
           "%s: recovery slots or tier 2 still held (%0d slots, tier-2 model state %0d)",
           name,
           dut.u_recovery.used_r,
           t2_state
           ));
    end
    $display("%s: %0d jobs done by cycle %0d", name, phase_jobs.size(), cycle);
    phase_jobs.delete();
  endtask

  function automatic void set_all(int j, bit plane_err, cel_pc_verdict_e verdict, bit pc_ecc,
                                  bit load_ecc, bit converged, int oc);
    for (int f = 0; f < 2; f++) begin
      for (int a = 0; a < 2; a++) begin
        att[j][f][a].plane_err = plane_err;
        att[j][f][a].verdict = verdict;
        att[j][f][a].pc_ecc = pc_ecc;
        att[j][f][a].load_ecc = load_ecc;
        att[j][f][a].converged = converged;
        att[j][f][a].oc = oc;
      end
    end
  endfunction

  initial begin
    int j;
    int host_seen[$];
    int gc_seen  [$];

    for (int c = 0; c < NCH; c++)
    for (int d = 0; d < NDIES; d++) begin
      rl_offset[c][d] = OFFSET_W'(c * 16 + d);
      rl_epoch[c][d]  = TRK_EPOCH_W'(3 * c + d + 1);
      offset_hist[c*NDIES+d].push_back('{0, c * 16 + d});
    end
    t2_ecc_corrected = '0;
    t2_ecc_failed = '0;
    for (int c = 0; c < NUM_CODES; c++) begin
      code_dims[c].mb = MB_W'(8 + c);
      code_dims[c].nb = COL_W'(PAYLOAD_MAX_COLS + (c % 3) + 8 + c);
      code_dims[c].count = '0;
    end
    gc_guard = 8'd2;
    for (int s = 0; s < JOB_SLOTS; s++) slot_job[s] = -1;
    for (int i = 0; i < 16; i++) begin
      cur_retry[i] = (i % 2 ? -1 : 1) * ((i < 4) ? 6 * (i + 1) : (i < 8) ? 100 : 127 + i % 2);
    end
    set_ladder(0, 1, RECOVERY_SLOTS, RECOVERY_SLOTS, 2);
    for (int r = 0; r < RECOVERY_SLOTS; r++) begin
      rec_owner[r] = -1;
      rec_user[r]  = -1;
    end
    void'($value$plusargs("trace_job=%d", trace_job));
    if ($value$plusargs("seed=%d", rng)) rng = rng | 1;

    rst_n = 0;
    repeat (5) @(posedge clk);
    rst_n <= 1;
    repeat (5) @(posedge clk);

    // every verdict and checker outcome, one frame kind per job
    j = new_job();
    set_all(j, 1, PC_DECODE, 0, 0, 1, OC_SUCCESS);
    submit(j);
    j = new_job();
    set_all(j, 0, PC_ERASED, 0, 0, 1, OC_SUCCESS);
    submit(j);
    j = new_job();
    set_all(j, 0, PC_BYPASS, 0, 0, 1, OC_SUCCESS);
    submit(j);
    j = new_job();
    set_all(j, 0, PC_BYPASS, 0, 0, 1, OC_CRC);
    submit(j);
    j = new_job();
    set_all(j, 0, PC_BYPASS, 0, 0, 1, OC_BUS);
    submit(j);
    j = new_job();
    set_all(j, 0, PC_BYPASS, 0, 0, 1, OC_ECC);
    submit(j);
    j = new_job();
    set_all(j, 0, PC_DECODE, 0, 0, 1, OC_SUCCESS);
    submit(j);
    j = new_job();
    set_all(j, 0, PC_SKIP, 0, 0, 1, OC_SUCCESS);
    submit(j);
    j = new_job();
    set_all(j, 0, PC_DECODE, 0, 0, 0, OC_SUCCESS);
    submit(j);
    j = new_job();
    set_all(j, 0, PC_DECODE, 0, 0, 1, OC_CRC);
    submit(j);
    j = new_job();
    set_all(j, 0, PC_DECODE, 0, 0, 1, OC_BUS);
    submit(j);
    j = new_job();
    set_all(j, 0, PC_DECODE, 0, 1, 1, OC_SUCCESS);
    submit(j);
    j = new_job();
    set_all(j, 0, PC_DECODE, 1, 0, 1, OC_SUCCESS);
    submit(j);
    // one ecc failure, then a clean re-read
    j = new_job();
    set_all(j, 0, PC_DECODE, 0, 0, 1, OC_SUCCESS);
    for (int f = 0; f < 2; f++) att[j][f][0].pc_ecc = 1;
    submit(j);
    j = new_job();
    set_all(j, 0, PC_BYPASS, 0, 0, 1, OC_SUCCESS);
    for (int f = 0; f < 2; f++) att[j][f][0].oc = OC_ECC;
    submit(j);
    j = new_job();
    set_all(j, 0, PC_DECODE, 0, 0, 1, OC_SUCCESS);
    for (int f = 0; f < 2; f++) att[j][f][0].load_ecc = 1;
    submit(j);
    // two frames with different outcomes (the small build)
    j = new_job();
    set_all(j, 0, PC_DECODE, 0, 0, 1, OC_SUCCESS);
    att[j][1][0].verdict = PC_ERASED;
    att[j][1][1].verdict = PC_ERASED;
    submit(j);
    j = new_job();
    set_all(j, 0, PC_BYPASS, 0, 0, 1, OC_SUCCESS);
    att[j][1][0].converged = 0;
    att[j][1][0].verdict   = PC_DECODE;
    submit(j);
    j = new_job();
    set_all(j, 0, PC_ERASED, 0, 0, 1, OC_SUCCESS);
    att[j][1][0].verdict = PC_BYPASS;
    att[j][1][0].oc = OC_BUS;
    submit(j);
    j = new_job();
    set_all(j, 0, PC_DECODE, 0, 0, 1, OC_SUCCESS);
    att[j][0][0].pc_ecc = 1;
    att[j][0][1].pc_ecc = 1;
    att[j][1][0].oc = OC_CRC;
    submit(j);
    wait_done("verdicts", 40000);

    // the ladder, rung by rung, with three retries and two soft planes
    set_ladder(3, 2, RECOVERY_SLOTS, RECOVERY_SLOTS, 2);
    @(posedge clk);
    begin
      int first;
      first = num_jobs;
      for (int kind = 0; kind < 18; kind++) begin
        j = new_job();
        for (int f = 0; f < 2; f++) begin
          for (int a = 0; a < MAXR; a++) att[j][f][a].converged = 0;
          for (int a = 0; a < MAXR; a++) att[j][f][a].r_converged = 0;
          case (kind)
            // a retry rung converges
            0:  att[j][f][3].converged = 1;
            // the soft rung converges
            1:  att[j][f][4].converged = 1;
            // the relaxed rung converges
            2:  att[j][f][4].r_converged = 1;
            // exhausted
            3:  ;
            // the soft read fails on its last plane
            4: begin
              att[j][f][4].plane_err   = 1;
              att[j][f][4].err_plane   = 2;
              att[j][f][4].r_converged = 1;
            end
            // a skip at rung 0 converges in tier 2, and one that does not goes on to rung 1
            5: begin
              att[j][f][0].verdict   = PC_SKIP;
              att[j][f][0].converged = 1;
            end
            6: begin
              att[j][f][0].verdict = PC_SKIP;
              att[j][f][1].verdict = PC_BYPASS;
            end
            // one and two uncorrectable buffer words on a retry rung
            7: begin
              att[j][f][1].pc_ecc = 1;
              att[j][f][2].converged = 1;
            end
            8: begin
              att[j][f][1].pc_ecc = 1;
              att[j][f][2].pc_ecc = 1;
            end
            // one and two on the soft load
            9: begin
              att[j][f][4].load_ecc  = 1;
              att[j][f][5].converged = 1;
            end
            10: begin
              att[j][f][4].load_ecc = 1;
              att[j][f][5].load_ecc = 1;
            end
            // the soft rung reads at the lowest weight, the earliest of equal ones
            11: begin
              att[j][f][0].weight = 9;
              att[j][f][1].weight = 4;
              att[j][f][2].weight = 4;
              att[j][f][3].weight = 7;
              att[j][f][4].converged = 1;
            end
            // a miscorrection, and the ladder goes on
            12: begin
              att[j][f][0].converged = 1;
              att[j][f][0].oc = OC_CRC;
              att[j][f][1].verdict = PC_BYPASS;
            end
            // tier-2 memory and unload errors fail their attempt
            13: begin
              att[j][f][4].converged = 1;
              att[j][f][4].t2_ecc = 1;
              att[j][f][4].r_converged = 1;
            end
            14: begin
              att[j][f][4].converged = 1;
              att[j][f][4].unload_ecc = 1;
              att[j][f][4].r_converged = 1;
              att[j][f][4].r_unload_ecc = 1;
            end
            // a read error on a retry rung, and an erased page found by a retry
            15: begin
              att[j][f][1].plane_err = 1;
              att[j][f][2].verdict   = PC_ERASED;
            end
            // an exhausted ladder whose soft-data write is refused
            17: att[j][f][4].d_bus = 1;
            default: begin
              att[j][f][4].converged = 1;
              att[j][f][4].oc = OC_BUS;
            end
          endcase
        end
        submit(j);
      end
      wait_done("ladder", 200000);
      for (int n = first; n < num_jobs; n++) begin
        int rank;
        bit m;
        int p;
        int c01;
        int c10;
        int rg;
        bit rf;
        frame_outcome(n, 0, rank, m, p, c01, c10, rg, rf);
        $display("ladder case %0d: status %0d rung %0d passes %0d", n - first, rank_status(rank),
                 rg, p);
      end
    end

    // Skips past the wait limit: tier 2 is held, so at most one skipped read waits in its
    // hard-read slot and the others are read again in recovery slots.
    set_ladder(0, 1, RECOVERY_SLOTS, RECOVERY_SLOTS, 1);
    t2_paused = 1;
    @(posedge clk);
    for (int n = 0; n < HARD_SLOTS / FR + 2; n++) begin
      j = new_job();
      for (int f = 0; f < 2; f++) begin
        for (int a = 0; a < MAXR; a++) att[j][f][a].verdict = PC_SKIP;
      end
      submit(j);
    end
    repeat (6000) @(posedge clk);
    t2_paused = 0;
    wait_done("skip limit", 200000);
    if (count_skip_reread == 0) fail("skip limit: no skipped read was read again");
    if (count_log_skip[1] < count_skip_reread || count_log_skip[0] == 0)
      fail($sformatf("skip log events %0d to tier 2 and %0d read again, %0d skipped reads read again",
                     count_log_skip[0], count_log_skip[1], count_skip_reread));

    // The recovery queue: every frame fails rung 0 while tier 2 is held, with fewer recovery
    // jobs allowed than slots and a per-channel share of one.
    set_ladder(1, 1, (RECOVERY_SLOTS > 2) ? 3 : 1, 1, 2);
    max_holders = 0;
    @(posedge clk);
    for (int n = 0; n < 4 * RECOVERY_SLOTS; n++) begin
      j = new_job();
      for (int f = 0; f < 2; f++) begin
        att[j][f][0].converged = 0;
        att[j][f][1].verdict   = (n % 2) ? PC_SKIP : PC_DECODE;
        att[j][f][1].converged = (n % 3 != 0);
      end
      submit(j);
    end
    t2_paused = 1;
    repeat (4000) @(posedge clk);
    t2_paused = 0;
    wait_done("recovery queue", 300000);
    $display("recovery queue: at most %0d slots held, limit %0d, longest wait queue %0d",
             max_holders, cur_in_flight, max_slot_queue);
    if (max_holders < cur_in_flight || max_slot_queue < 2) fail("recovery queue: not filled");

    // drops in every rung
    set_ladder(2, 1, RECOVERY_SLOTS, 2, 2);
    @(posedge clk);
    for (int stage = 0; stage < 5; stage++) begin
      for (int n = 0; n < 4; n++) begin
        j = new_job();
        for (int f = 0; f < 2; f++) begin
          for (int a = 0; a < MAXR; a++) att[j][f][a].converged = 0;
          if (n % 2) att[j][f][1].verdict = PC_SKIP;
        end
        if (stage < 3) begin
          j_drop_stage[j] = DROP_AT_RUNG;
          j_drop_rung[j]  = stage + 1;
        end else begin
          // tier-2 loads: the first one of the frame, then the relaxed one
          j_drop_stage[j] = (stage == 3) ? DROP_AT_T2 : DROP_RANDOM;
        end
        submit(j);
      end
      wait_done($sformatf("drop in rung %0d", stage + 1), 100000);
    end

    // drops at every stage
    for (int stage = 1; stage < DROP_KINDS; stage++) begin
      if (stage == DROP_RANDOM) continue;
      for (int n = 0; n < 6; n++) begin
        j = new_job();
        set_all(j, 0, (n % 2) ? PC_BYPASS : PC_DECODE, 0, 0, 1, OC_SUCCESS);
        j_drop_stage[j] = stage;
        submit(j);
      end
      if (stage == DROP_AT_REGISTER) begin
        hold_requests = 1;
        repeat (40) @(posedge clk);
        hold_requests = 0;
      end
      wait_done($sformatf("drop at stage %0d", stage), 20000);
    end

    // Stale drop entry: every read of a job sits in the port, and the first plane is in transfer
    // at the drop. A second job takes the same slot and is dropped at its request. The planes
    // are long, so a first job reported before its last drop entry ends would let that entry's
    // release reach the second job. Neither job may be reported before its own entries have
    // ended. The second job's entry releases at once and waits for its plane, and a third job in
    // the slot reads behind it and must complete normally.
    tr_min = 300;
    tr_max = 300;
    xfer_min = 200;
    xfer_max = 200;
    force_slot = 7;
    for (int n = 0; n < 3; n++) begin
      j = new_job();
      set_all(j, 0, PC_DECODE, 0, 0, 1, OC_SUCCESS);
      j_channel[j] = NCH - 1;
      j_drop_stage[j] = (n == 0) ? DROP_AT_TRANSFER : (n == 1) ? DROP_AT_ISSUE : DROP_NONE;
      submit(j);
    end
    wait_done("stale drop entry", 20000);
    for (int n = num_jobs - 3; n < num_jobs - 1; n++) begin
      if (j_slot[n] != force_slot || !j_drop_sent[n]) fail("stale drop entry: case not set up");
    end
    tr_min = 10;
    tr_max = 120;
    xfer_min = 6;
    xfer_max = 30;
    force_slot = -1;

    // Host over gc with the guard in passes: fill the decode queues while the engines are held,
    // in rounds, since the small build queues few frames at once. Odd rounds give the gc frames
    // many passes and the host frames few, as beside a weak die. A result counts for the
    // dispatches whose event comes four or more cycles after its own, and the host sum restarts
    // with the results from three cycles before a gc dispatch's event.
    begin
      int gc_turns;
      int long_runs;
      int checked;
      int guard;
      gc_turns = 0;
      long_runs = 0;
      checked = 0;
      gc_guard = 8'(1 + FR % 2 * 2);
      guard = (gc_guard == 0) ? 1 : int'(gc_guard);
      for (int round = 0; round < ((HARD_SLOTS / FR > 4) ? 4 : 8); round++) begin
        int fill;
        int host_jobs;
        int gc_jobs;
        int host_left;
        int gc_left;
        int run;
        int first_test_job;
        longint round_start;
        fill = ENGINE_FRAMES_TB();
        host_jobs = (HARD_SLOTS / FR) * 5 / 8;
        gc_jobs = HARD_SLOTS / FR - host_jobs;
        engines_paused = 1;
        dispatch_order.delete();
        dispatch_cycle.delete();
        for (int n = 0; n < fill; n++) begin
          j = new_job();
          set_all(j, 0, PC_DECODE, 0, 0, 1, OC_SUCCESS);
          j_gc[j] = 0;
          submit(j);
        end
        first_test_job = num_jobs;
        // wait until the engines hold every filler frame
        while (dispatch_order.size() < fill * FR) @(posedge clk);
        repeat (50) @(posedge clk);
        host_seen.delete();
        gc_seen.delete();
        for (int n = 0; n < host_jobs + gc_jobs; n++) begin
          j = new_job();
          set_all(j, 0, PC_DECODE, 0, 0, 1, OC_SUCCESS);
          j_gc[j] = (n % 2 == 1) && (n / 2 < gc_jobs) || (n >= 2 * host_jobs);
          j_channel[j] = 0;
          if (round % 2 == 1) begin
            for (int f = 0; f < 2; f++) begin
              att[j][f][0].passes = j_gc[j] ? range(12, 16) : range(1, 4);
            end
          end
          submit(j);
        end
        // every test frame waits for an engine before the engines resume
        while (32'(dut.u_events.host_count) + 32'(dut.u_events.gc_count) <
               (host_jobs + gc_jobs) * FR) begin
          @(posedge clk);
        end
        repeat (20) @(posedge clk);
        round_start = event_cycle;
        engines_paused = 0;
        wait_done("priority", 40000);
        while (dispatch_order.size() > 0 && pid_job(
            dispatch_order[0]
        ) < first_test_job) begin
          void'(dispatch_order.pop_front());
          void'(dispatch_cycle.pop_front());
        end
        if (dispatch_order.size() != (host_jobs + gc_jobs) * FR) fail("priority: dispatch count");
        host_left = 0;
        gc_left   = 0;
        for (int n = 0; n < dispatch_order.size(); n++) begin
          if (j_gc[pid_job(dispatch_order[n])]) gc_left++;
          else host_left++;
        end
        run = 0;
        for (int n = 0; n < dispatch_order.size(); n++) begin
          bit want_gc;
          int host_sum;
          int last_gc;
          longint d;
          d = dispatch_cycle[n];
          host_sum = 0;
          last_gc = 1;
          foreach (first_results[i]) begin
            if (first_results[i].cycle + 4 > d) continue;
            if (first_results[i].gc) last_gc = first_results[i].passes;
            else if (first_results[i].cycle + 3 >= round_start) host_sum += first_results[i].passes;
          end
          want_gc = (gc_left > 0) && (host_left == 0 || host_sum >= guard * last_gc);
          if (j_gc[pid_job(dispatch_order[n])] != want_gc) begin
            fail($sformatf("round %0d dispatch %0d went to %s: host passes %0d, last gc passes %0d",
                           round, n, want_gc ? "host" : "gc", host_sum, last_gc));
          end
          if (want_gc) begin
            gc_left--;
            if (host_left > 0) gc_turns++;
            if (run > guard) long_runs++;
            run = 0;
            round_start = d;
          end else begin
            host_left--;
            run++;
          end
          checked++;
        end
      end
      // the passes, not the frame count, must have decided some turns
      if (gc_turns < 2 || long_runs == 0)
        fail($sformatf("priority: %0d gc turns with host frames waiting, %0d host runs past the guard",
                       gc_turns, long_runs));
      $display("priority: %0d dispatches checked, guard %0d, %0d gc turns, %0d longer host runs",
               checked, guard, gc_turns, long_runs);
    end

    // flipped words of the sequencer's tables and pending reads
    begin
      int ecc_before;
      ecc_before = count_status[ST_ECC_ERROR];
      for (int memory = 0; memory < 3; memory++) begin
        table_fault_case(memory, 1);
        table_fault_case(memory, 2);
      end
`ifndef CEL_SMALL
      pending_fault_case(1);
      pending_fault_case(2);
      if (count_status[ST_ECC_ERROR] - ecc_before != 4) begin
`else
      $display("pending reads are held in flops in the small build, so they have no RAM fault case");
      if (count_status[ST_ECC_ERROR] - ecc_before != 3) begin
`endif
        fail($sformatf("%0d ECC_ERROR completions in the memory fault cases",
                       count_status[ST_ECC_ERROR] - ecc_before));
      end
    end

    // random traffic with drops, on a ladder of two retries
    set_ladder(2, 1, RECOVERY_SLOTS, (RECOVERY_SLOTS > 2) ? 3 : 1, 3);
    gc_guard = 8'd3;
    for (int n = 0; n < 400; n++) begin
      j = random_job();
      if (chance(12)) j_drop_stage[j] = range(1, DROP_KINDS - 1);
      submit(j);
    end
    wait_done("random", 400000);

    // reset in mid-traffic, then a job in the first cycle after it
    for (int n = 0; n < 150; n++) begin
      j = random_job();
      if (chance(10)) j_drop_stage[j] = DROP_RANDOM;
      submit(j);
    end
    repeat (3000) @(posedge clk);
    rst_n <= 0;
    repeat (4) @(posedge clk);
    phase_jobs.delete();
    submit_q.delete();
    j = new_job();
    set_all(j, 0, PC_DECODE, 0, 0, 1, OC_SUCCESS);
    submit(j);
    present_at_reset_end = 1;
    @(posedge clk);
    rst_n <= 1;
    @(posedge clk);
    present_at_reset_end = 0;
    @(posedge clk);
    #1;
    if (!j_accepted[j]) fail("no job taken in the first cycle after reset");
    for (int n = 0; n < 100; n++) begin
      j = random_job();
      submit(j);
    end
    wait_done("after reset", 200000);

    $display("results %0d, aborted %0d", results_seen, count_drops_aborted);
    $display("status counts: ok %0d erased %0d uncorrectable %0d ecc %0d bus %0d aborted %0d",
             count_status[ST_OK], count_status[ST_ERASED], count_status[ST_UNCORRECTABLE],
             count_status[ST_ECC_ERROR], count_status[ST_BUS_ERROR], count_status[ST_ABORTED]);
    $display("withdrawn requests %0d, dropped reads reported %0d, stops %0d, dropped frames %0d",
             count_withdraw, count_dropped_report, count_stop, count_oc_dropped);
    $display("re-reads %0d, drops sent by stage %p", count_reread, count_stage_sent);
    $display("reads queued behind a released drop entry of their slot %0d", count_behind_released);
    for (int stage = 1; stage < DROP_KINDS; stage++) begin
      if (count_stage_sent[stage] < 3)
        fail($sformatf("drop stage %0d reached %0d times", stage, count_stage_sent[stage]));
    end
    if (reset_checks < 5) fail("outputs in reset were not checked");
    if (count_behind_released == 0) fail("no read queued behind a released drop entry");
    if (count_withdraw == 0 || count_dropped_report == 0 || count_stop == 0 ||
        count_oc_dropped == 0 || count_reread < 5) begin
      fail("a drop or re-read case was not reached");
    end
    $display("soft reads %0d, relaxed decodes %0d, skips waiting %0d, skips read again %0d",
             count_soft, count_relaxed, count_skip_wait, count_skip_reread);
    $display("tier-2 stops %0d, reads by rung %p", count_t2_stop, count_rung_hist);
    $display("soft-data dumps %0d, refused %0d, tracker reads %0d, successes %0d, log events %0d",
             count_dump, count_dump_refused, count_trk_read, count_trk_success, count_log);
    // a tracker read comes only from a verdict or a failed plane
    if (count_trk_read > count_pc_results + count_failed_planes) begin
      fail($sformatf("%0d tracker reads for %0d verdicts and %0d failed planes", count_trk_read,
                     count_pc_results, count_failed_planes));
    end
    if (count_log_misc != count_oc_misc || count_oc_misc == 0) begin
      fail($sformatf("%0d miscorrection log events for %0d checker results with a miscorrection",
                     count_log_misc, count_oc_misc));
    end
    if (count_dump < 2 || count_dump_refused == 0 || count_trk_read == 0 ||
        count_trk_success == 0 || count_log == 0) begin
      fail("a dump, tracker or log case was not reached");
    end
    if (count_soft < 10 || count_relaxed < 5 || count_skip_reread == 0 || count_t2_stop == 0 ||
        count_rung_hist[3] == 0) begin
      fail("a ladder case was not reached");
    end
    if (count_status[ST_OK] == 0 || count_status[ST_ERASED] == 0 ||
        count_status[ST_UNCORRECTABLE] == 0 || count_status[ST_ECC_ERROR] == 0 ||
        count_status[ST_BUS_ERROR] == 0 || count_status[ST_ABORTED] < 20) begin
      fail("a status was not reached");
    end
    if (errors != 0) begin
      $display("FAIL: %s: %0d errors", TEST_NAME, errors);
      $fatal(1);
    end
    $display("PASS: %s", TEST_NAME);
    $finish;
  end

  // Table words are flipped in the flop model of the RAM while the job's dispatch, decode result
  // or checker result reads them, the first of them with no write of the slot in flight. The flips hit the job's channel in the context and hold
  // words and frame 0's ladder state in the state word, and two flips are neighbours in one
  // check group.
  function automatic int flip_position(int memory, int n);
    int top;
    case (memory)
      0: top = $bits(cel_seq_pkg::cel_seq_ctx_t) - 2 - CODE_W;
      1: top = $bits(cel_seq_pkg::cel_seq_frame_t) - 1;
      default: top = $bits(cel_seq_pkg::cel_seq_hold_t) - 1;
    endcase
    return top - n;
  endfunction

  task automatic flip_table_bit(int memory, int slot, int b);
    case (memory)
      0: dut.u_ctx_ram.u_ram.g_flops.mem_r[slot][b] = !dut.u_ctx_ram.u_ram.g_flops.mem_r[slot][b];
      1: dut.u_state_ram.u_ram.g_flops.mem_r[slot][b] = !dut.u_state_ram.u_ram.g_flops.mem_r[slot][b];
      default: dut.u_hold_ram.u_ram.g_flops.mem_r[slot][b] = !dut.u_hold_ram.u_ram.g_flops.mem_r[slot][b];
    endcase
  endtask

  always @(negedge clk) begin
    if (rst_n && ecc_target_job >= 0 && !ecc_placed && ecc_target_memory < 3 &&
        j_accepted[ecc_target_job] &&
        (dut.u_events.event_nxt.kind inside {cel_seq_pkg::EV_DISPATCH, cel_seq_pkg::EV_DECODED,
                                             cel_seq_pkg::EV_CHECKED}) &&
        dut.read_addr == SLOT_W'(j_slot[ecc_target_job]) &&
        !(dut.event_r.kind != cel_seq_pkg::EV_NONE && dut.event_r.slot == dut.read_addr) &&
        !(dut.u_events.read_kind_r != cel_seq_pkg::EV_NONE &&
          dut.u_events.read_data_r.slot == dut.read_addr)) begin
      for (int n = 0; n < ecc_target_bits; n++) begin
        flip_table_bit(ecc_target_memory, j_slot[ecc_target_job], flip_position(ecc_target_memory, n));
      end
      ecc_placed = 1;
      if (ecc_target_bits > 1) j_drop_sent[ecc_target_job] = 1;
    end
  end

  // one job, one flipped table word: a single flip is corrected and the job ends as its scenario
  // gives, a double flip ends it ECC_ERROR once and gives back what it held
  task automatic table_fault_case(int memory, int bits);
    int j;
    int corrected;
    int failed;
    string name;
    name = $sformatf("%s table, %0d flipped bits", (memory == 0) ? "context" :
                     (memory == 1) ? "state" : "hold", bits);
    corrected = mem_events[memory][0];
    failed = mem_events[memory][1];
    if (flip_position(memory, 0) / 64 != flip_position(memory, 1) / 64) begin
      fail($sformatf("%s: the two flips fall in two check groups", name));
    end
    j = new_job();
    set_all(j, 0, PC_DECODE, 0, 0, 1, OC_SUCCESS);
    j_ecc_expect[j] = (bits > 1);
    ecc_target_job = j;
    ecc_target_memory = memory;
    ecc_target_bits = bits;
    ecc_placed = 0;
    submit(j);
    wait_done(name, 20000);
    corrected = mem_events[memory][0] - corrected;
    failed = mem_events[memory][1] - failed;
    if (!ecc_placed) fail($sformatf("%s: no flip placed", name));
    if ((bits == 1) ? (corrected == 0 || failed != 0) : (failed != 1 || corrected != 0)) begin
      fail($sformatf("%s: %0d corrected and %0d uncorrectable events", name, corrected, failed));
    end
    if (dut.active != '0 || dut.dropped != '0 || dut.ecc_failed != '0) begin
      fail($sformatf("%s: slot flags left set", name));
    end
    ecc_target_job = -1;
    $display("%s: %0d corrected, %0d uncorrectable events", name, corrected, failed);
  endtask

`ifndef CEL_SMALL
  // RAM address of a slot's entry among the pending reads of channel 1, or -1
  function automatic int pending_address(int slot);
    int rd;
    int held;
    rd = 32'(dut.u_events.g_channel[1].u_pending.u_fifo.g_ram.rd_ptr_r);
    held = 32'(dut.u_events.g_channel[1].u_pending.u_fifo.g_ram.ram_count_r);
    for (int k = 0; k < held; k++) begin
      int a;
      a = (rd + k) % cel_seq_pkg::PENDING_DEPTH;
      if (dut.u_events.g_channel[1].u_pending.u_fifo.g_ram.u_ram.u_ram.g_flops.mem_r[a][SLOT_W-1:0] ==
          SLOT_W'(slot)) begin
        return a;
      end
    end
    return -1;
  endfunction

  // Jobs queue on channel 1 behind a request the port does not take, so later entries sit in the
  // RAM. One entry is flipped: one bit is corrected at its issue, two bits drop the entry and
  // its job ends ECC_ERROR once the entries behind it have issued.
  task automatic pending_fault_case(int bits);
    int jobs[$];
    int target;
    int address;
    int corrected;
    int failed;
    string name;
    name = $sformatf("pending reads, %0d flipped bits", bits);
    corrected = mem_events[3][0];
    failed = mem_events[3][1];
    hold_requests = 1;
    for (int n = 0; n < 8; n++) begin
      int j;
      j = new_job();
      set_all(j, 0, PC_DECODE, 0, 0, 1, OC_SUCCESS);
      j_channel[j] = 1;
      submit(j);
      jobs.push_back(j);
    end
    while (!j_accepted[jobs[7]]) @(posedge clk);
    repeat (20) @(posedge clk);
    @(negedge clk);
    target = -1;
    address = -1;
    for (int n = 5; n >= 3 && target < 0; n--) begin
      address = pending_address(j_slot[jobs[n]]);
      if (address >= 0) target = jobs[n];
    end
    if (target < 0) begin
      fail($sformatf("%s: no entry of the test jobs is held in the RAM", name));
    end else begin
      for (int b = 0; b < bits; b++) begin
        dut.u_events.g_channel[1].u_pending.u_fifo.g_ram.u_ram.u_ram.g_flops.mem_r[address][b] =
            !dut.u_events.g_channel[1].u_pending.u_fifo.g_ram.u_ram.u_ram.g_flops.mem_r[address][b];
      end
      j_ecc_expect[target] = (bits > 1);
      j_drop_sent[target] = (bits > 1);
    end
    ecc_channel = 1;
    hold_requests = 0;
    wait_done(name, 40000);
    corrected = mem_events[3][0] - corrected;
    failed = mem_events[3][1] - failed;
    if ((bits == 1) ? (corrected != 1 || failed != 0) : (failed != 1 || corrected != 0)) begin
      fail($sformatf("%s: %0d corrected and %0d uncorrectable events", name, corrected, failed));
    end
    if (dut.active != '0 || dut.dropped != '0 || dut.ecc_failed != '0) begin
      fail($sformatf("%s: slot flags left set", name));
    end
    $display("%s: job %0d, %0d corrected, %0d uncorrectable events", name, target, corrected, failed);
  endtask
`endif

  function automatic int ENGINE_FRAMES_TB();
    return (2 * NT1 + FR - 1) / FR;
  endfunction

  initial begin
    #40us;
    $display("FAIL: %s: watchdog, no end after 4 million cycles", TEST_NAME);
    $fatal(1);
  end

endmodule
