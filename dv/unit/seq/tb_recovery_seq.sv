// the models compute in 32-bit integers
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
module tb_recovery_seq;
  import cel_pkg::*;
  import cel_oc_pkg::*;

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

  // drop points
  localparam int DROP_NONE = 0;
  localparam int DROP_AT_ISSUE = 1;
  localparam int DROP_AT_PRECHECK = 2;
  localparam int DROP_AT_LOAD = 3;
  localparam int DROP_AT_CHECK = 4;
  localparam int DROP_RANDOM = 5;
  localparam int DROP_AT_REGISTER = 6;
  localparam int DROP_AT_TRANSFER = 7;
  localparam int DROP_KINDS = 8;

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
  logic                                            clk = 1'b0;
  logic                                            rst_n = 1'b0;
  logic           [      OFFSET_W-1:0]             rl_offset         [      NCH] [NDIES];
  logic           [               7:0]             gc_guard;
  cel_code_dims_t                                  code_dims         [NUM_CODES];
  logic                                            rd_job_valid;
  logic                                            rd_job_ready;
  cel_read_job_t                                   rd_job;
  logic                                            rd_drop;
  logic           [        SLOT_W-1:0]             rd_drop_slot;
  logic                                            rd_result_valid;
  logic                                            rd_result_ready;
  cel_result_t                                     rd_result;
  logic           [           NCH-1:0]             req_valid;
  logic           [           NCH-1:0]             req_ready;
  cel_chan_req_t  [           NCH-1:0]             req;
  cel_fb_target_t [           NCH-1:0]             req_target;
  logic           [           NCH-1:0]             chan_drop;
  logic           [           NCH-1:0][SLOT_W-1:0] chan_drop_slot;
  logic           [           NCH-1:0]             drop_release;
  logic           [           NCH-1:0][SLOT_W-1:0] drop_release_slot;
  logic           [           NCH-1:0]             port_done_valid;
  logic           [           NCH-1:0]             port_done_ready;
  logic                                            bind_valid;
  logic                                            bind_ready;
  cel_fb_bind_t                                    bind_report;
  logic                                            plane_valid;
  logic                                            plane_ready;
  cel_fb_done_t                                    plane_report;
  logic                                            free_valid;
  logic                                            free_ready;
  logic           [FB_HARD_SLOT_W-1:0]             free_slot;
  logic           [           NT1-1:0]             t1_req_valid;
  logic           [           NT1-1:0]             t1_req_ready;
  cel_fb_rd_req_t [           NT1-1:0]             t1_req;
  logic           [           NT1-1:0]             t1_valid;
  logic           [           NT1-1:0]             t1_ready;
  cel_fb_word_t   [           NT1-1:0]             t1_word;
  logic                                            check_req_valid;
  logic                                            check_req_ready;
  cel_fb_rd_req_t                                  check_req;
  logic                                            check_valid;
  logic                                            check_ready;
  cel_fb_word_t                                    check_word;
  logic                                            pc_job_valid;
  logic                                            pc_job_ready;
  cel_pc_job_t                                     pc_job;
  logic                                            pc_result_valid;
  logic                                            pc_result_ready;
  cel_pc_result_t                                  pc_result;
  logic           [           NT1-1:0]             load_valid;
  logic           [           NT1-1:0]             load_ready;
  cel_t1_job_t    [           NT1-1:0]             load_job;
  logic           [           NT1-1:0][       7:0] load_col;
  logic           [           NT1-1:0][     Z-1:0] load_data;
  logic           [           NT1-1:0]             load_last;
  logic           [           NT1-1:0]             stop;
  logic           [           NT1-1:0][SLOT_W-1:0] stop_slot;
  logic           [           NT1-1:0]             t1_result_valid;
  logic           [           NT1-1:0]             t1_result_ready;
  cel_t1_result_t [           NT1-1:0]             t1_result;
  logic           [           NT1-1:0]             unload_valid;
  logic           [           NT1-1:0]             unload_ready;
  logic           [           NT1-1:0][     Z-1:0] unload_data;
  logic           [           NT1-1:0]             unload_last;
  logic           [           NT1-1:0][SLOT_W-1:0] unload_slot;
  logic                                            oc_word_valid;
  logic                                            oc_word_ready;
  cel_oc_word_t                                    oc_word;
  cel_oc_job_t                                     oc_job;
  logic                                            oc_drop;
  logic           [        SLOT_W-1:0]             oc_drop_slot;
  logic                                            oc_result_valid;
  logic                                            oc_result_ready;
  cel_oc_result_t                                  oc_result;

  always #5 clk = ~clk;

  cel_recovery_seq dut (
      .i_clk               (clk),
      .i_rst_n             (rst_n),
      .i_rl_offset         (rl_offset),
      .i_gc_guard          (gc_guard),
      .i_code_dims         (code_dims),
      .i_rd_job_valid      (rd_job_valid),
      .o_rd_job_ready      (rd_job_ready),
      .i_rd_job            (rd_job),
      .i_rd_drop           (rd_drop),
      .i_rd_drop_slot      (rd_drop_slot),
      .o_rd_result_valid   (rd_result_valid),
      .i_rd_result_ready   (rd_result_ready),
      .o_rd_result         (rd_result),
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
      .o_oc_word_valid     (oc_word_valid),
      .i_oc_word_ready     (oc_word_ready),
      .o_oc_word           (oc_word),
      .o_oc_job            (oc_job),
      .o_oc_drop           (oc_drop),
      .o_oc_drop_slot      (oc_drop_slot),
      .i_oc_result_valid   (oc_result_valid),
      .o_oc_result_ready   (oc_result_ready),
      .i_oc_result         (oc_result)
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

  // nothing is offered or taken while the block is in reset, the first clock included
  int reset_checks = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_checks++;
      if (rd_job_ready || rd_result_valid || (|req_valid) || (|chan_drop) || bind_ready ||
          plane_ready || free_valid || (|t1_req_valid) || (|t1_ready) || check_req_valid ||
          check_ready || pc_job_valid || pc_result_ready || (|load_valid) || (|stop) ||
          (|t1_result_ready) || (|unload_ready) || oc_word_valid || oc_drop ||
          oc_result_ready) begin
        fail("output active in reset");
      end
    end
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

  // ---------------------------------------------------------------------------------------------
  // jobs and their scenarios

  typedef struct {
    bit              plane_err;
    cel_pc_verdict_e verdict;
    bit              pc_ecc;
    bit              load_ecc;
    bit              converged;
    int              passes;
    int              c01;
    int              c10;
    int              oc;
  } attempt_t;

  attempt_t        att           [MAXJ] [2] [2];
  int              j_slot        [MAXJ];
  int              j_channel     [MAXJ];
  int              j_die         [MAXJ];
  int              j_code        [MAXJ];
  bit              j_gc          [MAXJ];
  int              j_meta        [MAXJ];
  logic     [31:0] j_page        [MAXJ];
  logic     [63:0] j_data_addr   [MAXJ];
  logic     [63:0] j_meta_addr   [MAXJ];
  logic     [63:0] j_soft_addr   [MAXJ];
  int              j_drop_stage  [MAXJ];
  int              j_drop_delay  [MAXJ];
  bit              j_accepted    [MAXJ];
  bit              j_done        [MAXJ];
  bit              j_forgotten   [MAXJ];
  bit              j_drop_sent   [MAXJ];
  bit              j_drop_queued [MAXJ];
  int              j_accept_cycle[MAXJ];
  bit              j_base_seen   [MAXJ];
  int              j_base        [MAXJ];
  int              j_requests    [MAXJ] [2];
  int              j_status      [MAXJ];
  int              num_jobs = 0;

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
    j_accepted[j] = 0;
    j_done[j] = 0;
    j_forgotten[j] = 0;
    j_drop_sent[j] = 0;
    j_drop_queued[j] = 0;
    j_base_seen[j] = 0;
    for (int f = 0; f < 2; f++) begin
      j_requests[j][f] = 0;
      for (int a = 0; a < 2; a++) begin
        att[j][f][a].plane_err = 0;
        att[j][f][a].verdict = PC_DECODE;
        att[j][f][a].pc_ecc = 0;
        att[j][f][a].load_ecc = 0;
        att[j][f][a].converged = 1;
        att[j][f][a].passes = range(1, 16);
        att[j][f][a].c01 = range(0, 40);
        att[j][f][a].c10 = range(0, 40);
        att[j][f][a].oc = OC_SUCCESS;
      end
    end
    return j;
  endfunction

  function automatic void random_attempt(int j, int f, int a);
    int pick;
    pick = range(0, 99);
    att[j][f][a].plane_err = (pick < 4);
    att[j][f][a].pc_ecc = (pick >= 4 && pick < 8);
    pick = range(0, 99);
    att[j][f][a].verdict = (pick < 8) ? PC_ERASED : (pick < 40) ? PC_BYPASS :
        (pick < 50) ? PC_SKIP : PC_DECODE;
    att[j][f][a].load_ecc = chance(4);
    att[j][f][a].converged = chance(85);
    pick = range(0, 99);
    att[j][f][a].oc = (pick < 80) ? OC_SUCCESS : (pick < 88) ? OC_CRC : (pick < 94) ? OC_BUS :
        OC_ECC;
    if (att[j][f][a].verdict != PC_BYPASS && att[j][f][a].oc == OC_ECC) begin
      att[j][f][a].oc = OC_SUCCESS;
    end
  endfunction

  function automatic int random_job();
    int j;
    j = new_job();
    for (int f = 0; f < 2; f++) begin
      for (int a = 0; a < 2; a++) begin
        random_attempt(j, f, a);
      end
    end
    return j;
  endfunction

  // expected outcome of one frame, from its scenario
  function automatic void frame_outcome(int j, int f, output int rank, output bit misc,
                                        output int passes, output int c01, output int c10);
    rank = R_UNCORR;
    misc = 0;
    passes = 0;
    c01 = 0;
    c10 = 0;
    for (int a = 0; a < 2; a++) begin
      attempt_t t;
      t = att[j][f][a];
      passes = 0;
      if (t.plane_err) begin
        rank = R_UNCORR;
        return;
      end
      if (t.pc_ecc) begin
        rank = R_ECC;
        continue;
      end
      if (t.verdict == PC_ERASED) begin
        rank = R_ERASED;
        return;
      end
      if (t.verdict != PC_BYPASS) begin
        if (t.load_ecc) begin
          rank = R_ECC;
          continue;
        end
        passes = t.passes;
        if (!t.converged) begin
          rank = R_UNCORR;
          return;
        end
      end
      case (t.oc)
        OC_BUS: rank = R_BUS;
        OC_CRC: begin
          rank = R_UNCORR;
          misc = 1;
        end
        OC_ECC: begin
          rank = R_ECC;
          continue;
        end
        default: begin
          rank = R_OK;
          if (t.verdict != PC_BYPASS) begin
            c01 = t.c01;
            c10 = t.c10;
          end
        end
      endcase
      return;
    end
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
  // data of a plane: pid = 4 * job + 2 * frame + attempt

  function automatic int pid_of(int j, int f, int a);
    return 4 * j + 2 * f + a;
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

  // hard-read slots: owner plane or -1
  int hard_owner [HARD_SLOTS];
  bit hard_stream[HARD_SLOTS];

  typedef struct {
    int hard;
    int pid;
    int words;
    int k;
    bit ecc_word;
  } lane_t;

  lane_t t1_lane   [NT1] [$];
  lane_t check_lane[  $];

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

  typedef struct {
    int pid;
    int slot;
    bit bypass;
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
    foreach (pc_q[i]) if (pc_q[i].pid / 4 == j) where = "precheck";
    for (int e = 0; e < NT1; e++) begin
      foreach (t1_lane[e][i]) if (t1_lane[e][i].pid / 4 == j) where = "engine load stream";
      foreach (en_q[e][i]) begin
        if (en_q[e][i].pid / 4 == j && en_q[e][i].state < EN_UNLOAD) where = "engine";
      end
    end
    foreach (check_lane[i]) if (check_lane[i].pid / 4 == j) where = "check stream";
    foreach (oc_q[i]) if (oc_q[i].pid / 4 == j) where = "checker";
    return where != "";
  endfunction

  task automatic check_result(cel_result_t r);
    int j;
    int worst;
    int iters;
    int sum01;
    int sum10;
    bit misc;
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
    misc  = 0;
    for (int f = 0; f < FR; f++) begin
      int rank;
      bit m;
      int p;
      int c01;
      int c10;
      frame_outcome(j, f, rank, m, p, c01, c10);
      if (rank > worst) worst = rank;
      if (p > iters) iters = p;
      sum01 += c01;
      sum10 += c10;
      misc |= m;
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
    if (r.poison != (worst == R_UNCORR)) fail($sformatf("job %0d poison %0d", j, r.poison));
    if (r.miscorrection != misc) fail($sformatf("job %0d miscorrection %0d", j, r.miscorrection));
    if (r.rung != 0 || r.refresh_hint) fail($sformatf("job %0d rung or refresh hint", j));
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
    end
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
      // requests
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
          page = j_page[j];
          page[31] = f;
          if (c != j_channel[j] || req[c].die != j_die[j] || req[c].page != page ||
              req[c].soft_count != 0 || req[c].payload_bits != payload_of(
                  j
              ) || req[c].kb != kb_of(
                  j
              ) || req[c].mb != mb_of(
                  j
              ) || req_target[c] != '0 || f >= FR) begin
            fail($sformatf("request fields of job %0d frame %0d", j, f));
          end
          if (!j_base_seen[j]) begin
            if (!offset_seen(c, j_die[j], req[c].offset, j_accept_cycle[j], cycle)) begin
              fail($sformatf("job %0d offset %0d was not the die's offset", j, req[c].offset));
            end
            j_base_seen[j] = 1;
            j_base[j] = req[c].offset;
          end else if (req[c].offset != j_base[j]) begin
            fail($sformatf("job %0d offset %0d, base %0d", j, req[c].offset, j_base[j]));
          end
          if (j_requests[j][f] > 1) fail($sformatf("job %0d frame %0d read three times", j, f));
          e.job = j;
          e.frame = f;
          e.attempt = (j_requests[j][f] > 1) ? 1 : j_requests[j][f];
          count_reread += e.attempt;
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
          trace(j, $sformatf("request frame %0d attempt %0d", f, e.attempt));
          trigger(j, DROP_AT_ISSUE);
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
            xfer_left[c]  = range(xfer_min, xfer_max);
            xfer_state[c] = outq[c][0].dropped ? XF_ABSORB : XF_BIND;
            if (!outq[c][0].dropped) trigger(outq[c][0].job, DROP_AT_TRANSFER);
          end
        end
        XF_LIVE, XF_ABSORB: begin
          if (chance(80)) xfer_left[c]--;
          if (xfer_left[c] <= 0) begin
            entry_t e;
            item_t  it;
            e = outq[c].pop_front();
            it.slot = j_slot[e.job];
            it.job = e.job;
            it.frame = e.frame;
            it.attempt = e.attempt;
            it.hard = xfer_hard[c];
            it.status = att[e.job][e.frame][e.attempt].plane_err ? PLANE_READ_ERR : PLANE_OK;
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
            end else if (!e.released) begin
              it.is_release = 1;
              portq[c].push_back(it);
            end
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
      if (plane_out.status != PLANE_OK) hard_owner[plane_out.hard] = -1;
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
          plane_report.plane <= '0;
          plane_report.status <= plane_out.status;
          plane_report.held <= (plane_out.status == PLANE_OK);
          plane_report.buffer.recovery <= 0;
          plane_report.buffer.index <= FB_SLOT_W'(plane_out.hard);
          plane_rr = c + 1;
          break;
        end
      end
    end

    // frees
    if (free_valid && free_ready) begin
      if (hard_owner[free_slot] < 0 || hard_stream[free_slot]) begin
        fail($sformatf("free of hard-read slot %0d that is not held", free_slot));
      end
      hard_owner[free_slot] = -1;
    end
    free_ready <= chance(ready_pct);
  endtask

  function automatic bit lane_request(input cel_fb_rd_req_t r, input bit is_check, output lane_t l);
    int pid;
    int j;
    l.hard = r.buffer.index;
    pid = hard_owner[l.hard];
    if (r.buffer.recovery || pid < 0 || hard_stream[l.hard]) begin
      fail($sformatf("stream request for hard-read slot %0d that holds no plane", l.hard));
      return 0;
    end
    j = pid / 4;
    if (!r.free_at_end || r.plane != 0 || r.payload_bits != payload_of(
            j
        ) || r.kb != kb_of(
            j
        ) || r.mb != mb_of(
            j
        )) begin
      fail($sformatf("stream request fields for job %0d", j));
    end
    hard_stream[l.hard] = 1;
    l.pid = pid;
    l.words = words_of(j);
    l.k = 0;
    l.ecc_word = is_check ? (att[j][(pid/2)%2][pid%2].oc == OC_ECC) :
        att[j][(pid/2)%2][pid%2].load_ecc;
    return 1;
  endfunction

  function automatic cel_fb_word_t lane_word(lane_t l);
    cel_fb_word_t w;
    w.col = COL_W'(col_of(l.pid / 4, l.k));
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
          hard_stream[t1_lane[e][0].hard] = 0;
          hard_owner[t1_lane[e][0].hard]  = -1;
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
        hard_stream[check_lane[0].hard] = 0;
        hard_owner[check_lane[0].hard]  = -1;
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
    if (pc_result_valid && pc_result_ready) begin
      void'(pc_q.pop_front());
    end
    if (pc_job_valid && pc_job_ready) begin
      pc_entry_t p;
      int j;
      p.hard = pc_job.buffer.index;
      p.pid  = hard_owner[p.hard];
      p.due  = cycle + range(24, 60);
      if (pc_job.buffer.recovery || p.pid < 0) begin
        fail("precheck job for an empty hard-read slot");
      end else begin
        j = p.pid / 4;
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
      t   = att[pid/4][(pid/2)%2][pid%2];
      pc_result_valid <= 1;
      pc_result.slot <= SLOT_W'(j_slot[pid/4]);
      pc_result.buffer.recovery <= 0;
      pc_result.buffer.index <= FB_SLOT_W'(pc_q[0].hard);
      pc_result.verdict <= t.verdict;
      pc_result.ecc_fail <= t.pc_ecc;
      pc_result.ones <= PC_ONES_W'(next_rand());
      pc_result.weight <= PC_WEIGHT_W'(next_rand() % 500);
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
          if (j_slot[en_q[e][i].pid/4] == stop_slot[e] && en_q[e][i].state <= EN_DECODING) begin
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
          j   = pid / 4;
          f   = (pid / 2) % 2;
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
                load_job[e].attempt != 0 || load_job[e].payload_bits != payload_of(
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
            t   = att[pid/4][(pid/2)%2][pid%2];
            t1_result_valid[e] <= 1;
            t1_result[e].slot <= SLOT_W'(j_slot[pid/4]);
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
        if (en_q[e][0].k == words_of(en_q[e][0].pid / 4)) void'(en_q[e].pop_front());
      end
      if (en_q[e].size() > 0 && en_q[e][0].state == EN_UNLOAD &&
          (unload_valid[e] && !unload_ready[e] || chance(
              85
          ))) begin
        int pid;
        pid = en_q[e][0].pid;
        unload_valid[e] <= 1;
        unload_data[e]  <= decoded(pid, en_q[e][0].k);
        unload_last[e]  <= (en_q[e][0].k == words_of(pid / 4) - 1);
        unload_slot[e]  <= SLOT_W'(j_slot[pid/4]);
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
    if (oc_result_valid && oc_result_ready) void'(oc_q.pop_front());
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
          fail("checker frame of an idle slot");
          j = 0;
        end
        page = j_page[j];
        page[31] = f;
        n.pid = pid_of(j, f, j_requests[j][f] - 1);
        n.slot = oc_job.slot;
        n.bypass = (att[j][f][n.pid%2].verdict == PC_BYPASS);
        n.k = 0;
        n.words = words_of(j);
        n.ecc = 0;
        n.dropped = 0;
        n.complete = 0;
        n.due = 0;
        if (oc_job.attempt != 0 || !oc_job.converged || oc_job.code != j_code[j] ||
            oc_job.die != j_die[j] || oc_job.page != page || oc_job.meta_len != j_meta[j] ||
            oc_job.data_addr != j_data_addr[j] || oc_job.meta_addr != j_meta_addr[j]) begin
          fail($sformatf("checker context of job %0d frame %0d", j, f));
        end
        oc_q.push_back(n);
        idx = oc_q.size() - 1;
        trigger(j, DROP_AT_CHECK);
      end
      if (oc_word.data != (oc_q[idx].bypass ? pattern(
              oc_q[idx].pid, oc_q[idx].k
          ) : decoded(
              oc_q[idx].pid, oc_q[idx].k
          )) || oc_word.last != (oc_q[idx].k == oc_q[idx].words - 1)) begin
        fail($sformatf("checker word %0d of plane %0d", oc_q[idx].k, oc_q[idx].pid));
      end
      oc_q[idx].ecc |= oc_word.ecc_fail;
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
      pid  = oc_q[0].pid;
      kind = att[pid/4][(pid/2)%2][pid%2].oc;
      oc_result_valid <= 1;
      oc_result <= '0;
      oc_result.slot <= SLOT_W'(oc_q[0].slot);
      oc_result.frame <= (pid / 2) % 2;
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

  // dispatch order, seen where the sequencer hands a frame to an engine
  always @(posedge clk) begin
    if (rst_n) begin
      count_withdraw += dut.step_req_withdraw;
      count_stop += $countones(stop);
    end
    if (rst_n && dut.step_dispatch) begin
      dispatch_order.push_back(pid_of(
                               slot_job[dut.event_r.slot],
                               dut.event_r.frame,
                               j_requests[slot_job[dut.event_r.slot]][dut.event_r.frame] - 1
                               ));
    end
  end

  always @(posedge clk) begin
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
    for (int h = 0; h < HARD_SLOTS; h++) begin
      if (hard_owner[h] >= 0) fail($sformatf("%s: hard-read slot %0d still held", name, h));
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
      offset_hist[c*NDIES+d].push_back('{0, c * 16 + d});
    end
    for (int c = 0; c < NUM_CODES; c++) begin
      code_dims[c].mb = MB_W'(8 + c);
      code_dims[c].nb = COL_W'(PAYLOAD_MAX_COLS + (c % 3) + 8 + c);
      code_dims[c].count = '0;
    end
    gc_guard = 8'd2;
    for (int s = 0; s < JOB_SLOTS; s++) slot_job[s] = -1;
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
    wait_done("verdicts", 20000);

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

    // host over gc with the guard: fill the decode queues while the engines are held
    begin
      int fill;
      int host_jobs;
      int gc_jobs;
      int expect_order[$];
      int host_left;
      int gc_left;
      int run;
      int guard;
      int first_test_job;
      fill = ENGINE_FRAMES_TB();
      host_jobs = (HARD_SLOTS / FR) * 5 / 8;
      gc_jobs = HARD_SLOTS / FR - host_jobs;
      gc_guard = 8'(1 + FR % 2 * 2);
      guard = gc_guard;
      engines_paused = 1;
      dispatch_order.delete();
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
        submit(j);
      end
      // every test frame waits for an engine before the engines resume
      while (32'(dut.u_events.host_count) + 32'(dut.u_events.gc_count) <
             (host_jobs + gc_jobs) * FR) begin
        @(posedge clk);
      end
      repeat (20) @(posedge clk);
      engines_paused = 0;
      wait_done("priority", 40000);
      // expected order from the guard rule, over the test frames
      while (dispatch_order.size() > 0 && dispatch_order[0] / 4 < first_test_job) begin
        void'(dispatch_order.pop_front());
      end
      host_left = 0;
      gc_left   = 0;
      for (int n = 0; n < dispatch_order.size(); n++) begin
        if (j_gc[dispatch_order[n]/4]) gc_left++;
        else host_left++;
      end
      run = 0;
      for (int n = 0; n < dispatch_order.size(); n++) begin
        bit want_gc;
        want_gc = (gc_left > 0) && (host_left == 0 || run >= ((guard == 0) ? 1 : guard));
        if (j_gc[dispatch_order[n]/4] != want_gc) begin
          fail($sformatf("dispatch %0d went to %s", n, want_gc ? "host" : "gc"));
        end
        if (want_gc) begin
          gc_left--;
          run = 0;
        end else begin
          host_left--;
          run = (gc_left > 0) ? run + 1 : 0;
        end
      end
      $display("priority: %0d dispatches checked, guard %0d", dispatch_order.size(), guard);
      if (dispatch_order.size() != (host_jobs + gc_jobs) * FR) fail("priority: dispatch count");
    end

    // random traffic with drops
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

  function automatic int ENGINE_FRAMES_TB();
    return (2 * NT1 + FR - 1) / FR;
  endfunction

  initial begin
    #40us;
    $display("FAIL: %s: watchdog, no end after 4 million cycles", TEST_NAME);
    $fatal(1);
  end

endmodule
