module cel_t1_engine
  import cel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [ 2:0] i_k,
    input logic [ 1:0] i_beta,
    input logic [ 2:0] i_alpha,
    input logic [ 7:0] i_iter_cap,
    input logic [31:0] i_seed,

    input  logic       i_bcast_valid,
    input  cel_bcast_t i_bcast,
    output logic       o_bcast_ack,

    input  logic                i_load_valid,
    output logic                o_load_ready,
    input  cel_t1_job_t         i_load_job,
    input  logic        [  7:0] i_load_col,
    input  logic        [Z-1:0] i_load_data,
    input  logic                i_load_last,

    input logic              i_stop,
    input logic [SLOT_W-1:0] i_stop_slot,

    output logic           o_result_valid,
    input  logic           i_result_ready,
    output cel_t1_result_t o_result,

    output logic              o_unload_valid,
    input  logic              i_unload_ready,
    output logic [       7:0] o_unload_col,
    output logic [     Z-1:0] o_unload_data,
    output logic              o_unload_last,
    output logic [SLOT_W-1:0] o_unload_slot,

    output logic o_busy,

    output logic                 o_ecc_error,
    output logic                 o_edge_error,
    output logic                 o_frame_error,
    output logic                 o_copy_corrected,
    output logic                 o_copy_failed,
    output logic [NUM_CODES-1:0] o_copy_bad,

    // frame of the reported code-copy read
    output logic [SLOT_W-1:0] o_copy_slot,
    output logic              o_copy_frame,
    output logic [       7:0] o_copy_rung
);

  localparam int unsigned SLOTS = 8;
  localparam int unsigned KMAX = 4;
  localparam int unsigned S_W = 6;
  localparam int unsigned EDGE_W = S_W + KMAX;
  localparam int unsigned LANE_W = KMAX + 1;
  localparam int unsigned TOTAL_W = Z * KMAX;
  localparam int unsigned THR_W = 7;
  localparam int unsigned SEED_W = 31;
  localparam int unsigned GENERATORS = SLOTS * KMAX;
  localparam int unsigned PRIOR_W = 6;
  localparam int unsigned PASS_W = 8;
  localparam int unsigned STAGES = 8;
  localparam int unsigned BANKS = 8;
  localparam int unsigned COL_WORDS = NB_MAX / BANKS;
  localparam int unsigned COL_ADDR_W = $clog2(COL_WORDS);
  localparam int unsigned ENTRY_W = 1 + ROW_W + COL_W + SHIFT_W;
  localparam int unsigned CODE_WORD_W = SLOTS * ENTRY_W;
  localparam int unsigned CODE_WORDS = NB_MAX;
  localparam int unsigned WORD_ADDR_W = $clog2(NUM_CODES * CODE_WORDS);
  localparam int unsigned START_ADDR_W = $clog2(NUM_CODES * NB_MAX);
  localparam int unsigned WIDX_W = $clog2(CODE_WORDS + 1);
  localparam int unsigned WORD_W = $clog2(CODE_WORDS);
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned EDGE_WORDS = MAX_CIRC / SLOTS;
  localparam int unsigned EDGE_ADDR_W = $clog2(EDGE_WORDS);

  // code copy
  cel_code_dims_t [   NUM_CODES-1:0]                             dims;
  logic           [   NUM_CODES-1:0][       MB_W-1:0]            dims_mb;
  logic           [   NUM_CODES-1:0][      COL_W-1:0]            dims_nb;
  logic                                                          word_re;
  logic           [ WORD_ADDR_W-1:0]                             word_addr;
  logic           [ CODE_WORD_W-1:0]                             code_word;
  logic                                                          start_re;
  logic           [START_ADDR_W-1:0]                             start_addr;
  logic           [      WIDX_W-1:0]                             start_data;
  logic           [   NUM_CODES-1:0][     WIDX_W-1:0]            code_info_words;
  logic           [   NUM_CODES-1:0][     WIDX_W-1:0]            code_parity_words;

  // frame control
  logic                                                          mem_load_we;
  logic                                                          mem_load_buf;
  logic           [       COL_W-1:0]                             mem_load_fc;
  logic           [           Z-1:0]                             mem_load_data;
  logic                                                          prep_go;
  cel_t1_job_t                                                   prep_job;
  logic                                                          go;
  logic                                                          cur_buf;
  logic                                                          cur_stop;
  logic                                                          count_go;
  logic                                                          count_buf;
  logic           [       COL_W-1:0]                             count_nfc;
  logic                                                          count_busy;
  logic                                                          count_done;
  logic           [     COUNT_W-1:0]                             count_0to1;
  logic           [     COUNT_W-1:0]                             count_1to0;
  logic                                                          unl_go;
  logic                                                          unl_buf;
  logic           [      SLOT_W-1:0]                             unl_slot;
  logic           [       COL_W-1:0]                             unl_pc;
  logic           [       COL_W-1:0]                             unl_kb;
  logic           [       COL_W-1:0]                             unl_nfc;
  logic                                                          unl_busy;
  logic                                                          unl_done;
  logic                                                          unl_rd_re;
  logic                                                          unl_rd_buf;
  logic           [       COL_W-1:0]                             unl_rd_fc;
  logic           [           Z-1:0]                             unl_rd_data;
  logic                                                          scan_re;
  logic                                                          scan_buf;
  logic           [  COL_ADDR_W-1:0]                             scan_addr;
  logic           [       BANKS-1:0][          Z-1:0]            scan_hard;
  logic           [       BANKS-1:0][          Z-1:0]            scan_dec;

  // frame setup
  logic                                                          prep_done;
  logic                                                          prep_fresh;
  logic                                                          unused_prep_busy;
  logic           [ WORD_ADDR_W-1:0]                             prep_base;
  logic           [      WIDX_W-1:0]                             prep_info_words;
  logic           [      WIDX_W-1:0]                             prep_parity_base;
  logic           [      WIDX_W-1:0]                             prep_length;
  logic           [       COL_W-1:0]                             prep_pc;
  logic           [       COL_W-1:0]                             prep_kb;
  logic           [       COL_W-1:0]                             prep_nfc;
  logic           [           Z_W:0]                             prep_tail;
  logic           [             2:0]                             prep_k;
  logic           [             1:0]                             prep_beta;
  logic           [     PRIOR_W-1:0]                             prep_prior;
  logic           [      PASS_W-1:0]                             prep_cap;
  logic           [  GENERATORS-1:0][     SEED_W-1:0]            seeds;

  // decode control
  logic                                                          run_busy;
  logic                                                          run_done;
  logic                                                          run_converged;
  logic                                                          run_stopped;
  logic           [      PASS_W-1:0]                             run_passes;
  logic                                                          clear;
  logic                                                          kill;
  logic                                                          zero;
  logic           [             2:0]                             cur_k;
  logic           [             1:0]                             cur_beta;
  logic           [     PRIOR_W-1:0]                             cur_prior;
  logic           [       COL_W-1:0]                             cur_pc;
  logic           [           Z_W:0]                             cur_tail;

  // word pipeline
  logic                                                          issue_valid;
  logic           [      PASS_W-1:0]                             issue_pass;
  logic                                                          issue_last_in_pass;
  logic                                                          issue_last_issue;
  logic           [      WORD_W-1:0]                             issue_word;
  logic           [       SLOTS-1:0]                             issue_live;
  logic           [       SLOTS-1:0][      ROW_W-1:0]            issue_row;
  logic           [       SLOTS-1:0][      COL_W-1:0]            issue_fc;
  logic           [       SLOTS-1:0][        Z_W-1:0]            issue_shift;
  logic           [        STAGES:0]                             pipe_valid;
  logic           [        STAGES:0][     PASS_W-1:0]            pipe_pass;
  logic           [        STAGES:0]                             pipe_last_in_pass;
  logic           [        STAGES:0]                             pipe_last_issue;
  logic           [        STAGES:0][     WORD_W-1:0]            pipe_word;
  logic           [        STAGES:0][      SLOTS-1:0]            pipe_live;
  logic           [        STAGES:0][      SLOTS-1:0][ROW_W-1:0] pipe_row;
  logic           [        STAGES:0][      SLOTS-1:0][COL_W-1:0] pipe_fc;
  logic           [        STAGES:0][      SLOTS-1:0][  Z_W-1:0] pipe_shift;
  logic           [        STAGES:0]                             pipe_pass0;
  logic                                                          unused_pipe;

  // datapath
  logic           [       SLOTS-1:0][    TOTAL_W-1:0]            rd_total;
  logic           [       SLOTS-1:0]                             edge_re;
  logic           [       SLOTS-1:0][     WORD_W-1:0]            edge_raddr;
  logic           [       SLOTS-1:0][   Z*EDGE_W-1:0]            edge_rdata;
  logic           [       SLOTS-1:0]                             edge_we;
  logic           [       SLOTS-1:0][     WORD_W-1:0]            edge_waddr;
  logic           [       SLOTS-1:0][   Z*EDGE_W-1:0]            edge_wdata;
  logic           [       SLOTS-1:0]                             edge_high_w;
  logic           [       SLOTS-1:0]                             edge_high_r;
  logic           [       SLOTS-1:0]                             edge_high_q;
  logic           [       SLOTS-1:0]                             edge_lo_we;
  logic           [       SLOTS-1:0]                             edge_hi_we;
  logic           [       SLOTS-1:0]                             edge_lo_re;
  logic           [       SLOTS-1:0]                             edge_hi_re;
  logic           [       SLOTS-1:0][EDGE_ADDR_W-1:0]            edge_lo_waddr;
  logic           [       SLOTS-1:0][EDGE_ADDR_W-1:0]            edge_hi_waddr;
  logic           [       SLOTS-1:0][EDGE_ADDR_W-1:0]            edge_lo_raddr;
  logic           [       SLOTS-1:0][EDGE_ADDR_W-1:0]            edge_hi_raddr;
  logic           [       SLOTS-1:0][   Z*EDGE_W-1:0]            edge_lo_rdata;
  logic           [       SLOTS-1:0][   Z*EDGE_W-1:0]            edge_hi_rdata;
  logic           [       SLOTS-1:0][      Z*S_W-1:0]            state4;
  logic           [       SLOTS-1:0][    TOTAL_W-1:0]            msg4;
  logic           [       SLOTS-1:0][          Z-1:0]            hard5;
  logic           [       SLOTS-1:0][          Z-1:0]            dec_old5;
  logic           [       SLOTS-1:0][       KMAX-1:0][THR_W-1:0] thr5;
  logic           [       SLOTS-1:0][   Z*LANE_W-1:0]            delta6;
  logic           [       SLOTS-1:0][          Z-1:0]            dec6;
  logic           [       SLOTS-1:0][          Z-1:0]            hard6;
  logic           [       SLOTS-1:0]                             last6;
  logic           [       SLOTS-1:0]                             up_valid;
  logic           [       SLOTS-1:0][      ROW_W-1:0]            up_row;
  logic           [       SLOTS-1:0][   Z*LANE_W-1:0]            up_delta;
  logic           [       BANKS-1:0]                             dec_we;
  logic           [       BANKS-1:0][ COL_ADDR_W-1:0]            dec_waddr;
  logic           [       BANKS-1:0][          Z-1:0]            dec_wdata;
  logic           [       BANKS-1:0][          Z-1:0]            dec_whard;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              frame;
    logic [7:0]        rung;
  } copy_job_t;

  // memory checks: a frame whose decode, scan or code-copy read hit a bad word does not converge
  localparam int unsigned BUFFERS = 2;
  cel_t1_result_t                 ctrl_result;
  logic                           edge_error3;
  logic                           edge_lo_error3;
  logic                           edge_hi_error3;
  logic           [  BUFFERS-1:0] mem_error_buf;
  logic                           mem_error;
  logic                           go_r;
  logic                           res_buf_r;
  logic           [  BUFFERS-1:0] failed_r;
  logic           [  BUFFERS-1:0] failed_nxt;
  logic                           ecc_error_r;
  logic                           edge_error_r;
  logic                           frame_error_r;
  logic                           copy_corrected_r;
  logic                           copy_failed_r;
  logic           [   CODE_W-1:0] run_code_r;
  logic                           code_word_error;
  logic                           code_start_error;
  logic                           code_corrected;
  logic                           code_reported_failed;
  logic                           code_report_start;
  logic           [NUM_CODES-1:0] code_bad;
  copy_job_t                      prep_copy_job;
  copy_job_t                      run_job_r;
  copy_job_t                      start_job_r;
  copy_job_t                      copy_job;
  copy_job_t                      copy_job_r;
  logic                           code_failed;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CODES; c++) begin
      dims_mb[c] = dims[c].mb;
      dims_nb[c] = dims[c].nb;
    end
    for (int unsigned s = 0; s <= STAGES; s++) begin
      pipe_pass0[s] = (pipe_pass[s] == '0);
    end
  end

  // taps of the word pipeline that no stage reads
  assign unused_pipe = ^{pipe_valid, pipe_last_in_pass, pipe_last_issue, pipe_word, pipe_live,
      pipe_row, pipe_fc, pipe_shift, pipe_pass0};

  cel_t1_code_copy u_code (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bcast_valid (i_bcast_valid),
      .i_bcast       (i_bcast),
      .o_bcast_ack   (o_bcast_ack),
      .i_word_re     (word_re),
      .i_word_addr   (word_addr),
      .i_word_code   (run_code_r),
      .o_word        (code_word),
      .o_word_error  (code_word_error),
      .i_start_re    (start_re),
      .i_start_addr  (start_addr),
      .i_start_code  (prep_job.code),
      .o_start       (start_data),
      .o_start_error (code_start_error),
      .o_corrected   (code_corrected),
      .o_failed      (code_reported_failed),
      .o_report_start(code_report_start),
      .o_bad         (code_bad),
      .o_dims        (dims),
      .o_info_words  (code_info_words),
      .o_parity_words(code_parity_words)
  );

  cel_t1_frame_ctrl u_frames (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_mb           (dims_mb),
      .i_nb           (dims_nb),
      .i_load_valid   (i_load_valid),
      .o_load_ready   (o_load_ready),
      .i_load_job     (i_load_job),
      .i_load_col     (i_load_col),
      .i_load_data    (i_load_data),
      .i_load_last    (i_load_last),
      .o_mem_load_we  (mem_load_we),
      .o_mem_load_buf (mem_load_buf),
      .o_mem_load_fc  (mem_load_fc),
      .o_mem_load_data(mem_load_data),
      .i_stop         (i_stop),
      .i_stop_slot    (i_stop_slot),
      .o_prep_go      (prep_go),
      .o_prep_job     (prep_job),
      .i_prep_done    (prep_done),
      .i_prep_fresh   (prep_fresh),
      .i_prep_pc      (prep_pc),
      .i_prep_kb      (prep_kb),
      .i_prep_nfc     (prep_nfc),
      .o_go           (go),
      .o_cur_buf      (cur_buf),
      .o_cur_stop     (cur_stop),
      .i_run_busy     (run_busy),
      .i_run_done     (run_done),
      .i_run_converged(run_converged),
      .i_run_stopped  (run_stopped),
      .i_run_passes   (run_passes),
      .o_count_go     (count_go),
      .o_count_buf    (count_buf),
      .o_count_nfc    (count_nfc),
      .i_count_busy   (count_busy),
      .i_count_done   (count_done),
      .i_count_0to1   (count_0to1),
      .i_count_1to0   (count_1to0),
      .o_unl_go       (unl_go),
      .o_unl_buf      (unl_buf),
      .o_unl_slot     (unl_slot),
      .o_unl_pc       (unl_pc),
      .o_unl_kb       (unl_kb),
      .o_unl_nfc      (unl_nfc),
      .i_unl_busy     (unl_busy),
      .i_unl_done     (unl_done),
      .o_result_valid (o_result_valid),
      .i_result_ready (i_result_ready),
      .o_result       (ctrl_result),
      .o_busy         (o_busy)
  );

  cel_t1_prep u_prep (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_go          (prep_go),
      .i_job         (prep_job),
      .i_dims        (dims),
      .i_info_words  (code_info_words),
      .i_parity_words(code_parity_words),
      .i_k           (i_k),
      .i_beta        (i_beta),
      .i_alpha       (i_alpha),
      .i_iter_cap    (i_iter_cap),
      .i_seed        (i_seed),
      .o_busy        (unused_prep_busy),
      .o_start_re    (start_re),
      .o_start_addr  (start_addr),
      .i_start_data  (start_data),
      .i_start_error (code_start_error),
      .o_done        (prep_done),
      .o_fresh       (prep_fresh),
      .o_base        (prep_base),
      .o_info_words  (prep_info_words),
      .o_parity_base (prep_parity_base),
      .o_length      (prep_length),
      .o_pc          (prep_pc),
      .o_kb          (prep_kb),
      .o_nfc         (prep_nfc),
      .o_tail        (prep_tail),
      .o_k           (prep_k),
      .o_beta        (prep_beta),
      .o_prior       (prep_prior),
      .o_cap         (prep_cap),
      .o_seeds       (seeds)
  );

  cel_t1_sched u_sched (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_go           (go),
      .i_base         (prep_base),
      .i_info_words   (prep_info_words),
      .i_parity_base  (prep_parity_base),
      .i_length       (prep_length),
      .i_pc           (prep_pc),
      .i_kb           (prep_kb),
      .i_tail         (prep_tail),
      .i_k            (prep_k),
      .i_beta         (prep_beta),
      .i_prior        (prep_prior),
      .i_cap          (prep_cap),
      .i_stop         (cur_stop),
      .i_zero         (zero),
      .i_valid7       (pipe_valid[7]),
      .i_last_in_pass7(pipe_last_in_pass[7]),
      .i_last_issue7  (pipe_last_issue[7]),
      .i_pass7        (pipe_pass[7]),
      .o_word_re      (word_re),
      .o_word_addr    (word_addr),
      .i_word         (code_word),
      .i_word_error   (code_word_error),
      .o_valid0       (issue_valid),
      .o_pass0        (issue_pass),
      .o_last_in_pass0(issue_last_in_pass),
      .o_last_issue0  (issue_last_issue),
      .o_word0        (issue_word),
      .o_live0        (issue_live),
      .o_row0         (issue_row),
      .o_fc0          (issue_fc),
      .o_shift0       (issue_shift),
      .o_k            (cur_k),
      .o_beta         (cur_beta),
      .o_prior        (cur_prior),
      .o_pc           (cur_pc),
      .o_tail         (cur_tail),
      .o_clear        (clear),
      .o_kill         (kill),
      .o_busy         (run_busy),
      .o_done         (run_done),
      .o_converged    (run_converged),
      .o_stopped      (run_stopped),
      .o_passes       (run_passes)
  );

  cel_t1_word_pipe #(
      .STAGES(STAGES)
  ) u_pipe (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_kill        (kill),
      .i_valid       (issue_valid),
      .i_pass        (issue_pass),
      .i_last_in_pass(issue_last_in_pass),
      .i_last_issue  (issue_last_issue),
      .i_word        (issue_word),
      .i_live        (issue_live),
      .i_row         (issue_row),
      .i_fc          (issue_fc),
      .i_shift       (issue_shift),
      .o_valid       (pipe_valid),
      .o_pass        (pipe_pass),
      .o_last_in_pass(pipe_last_in_pass),
      .o_last_issue  (pipe_last_issue),
      .o_word        (pipe_word),
      .o_live        (pipe_live),
      .o_row         (pipe_row),
      .o_fc          (pipe_fc),
      .o_shift       (pipe_shift)
  );

  cel_t1_lfsr_bank u_lfsr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_load   (go),
      .i_seeds  (seeds),
      .i_advance(issue_valid),
      .o_thr5   (thr5)
  );

  cel_t1_checks u_checks (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_clear   (clear),
      .i_rd_row  (issue_row),
      .o_rd_total(rd_total),
      .i_up_valid(up_valid),
      .i_up_row  (up_row),
      .i_up_delta(up_delta),
      .o_zero    (zero)
  );

  cel_t1_front u_front (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_k         (cur_k),
      .i_beta      (cur_beta),
      .i_total0    (rd_total),
      .i_valid0    (issue_valid),
      .i_live0     (issue_live),
      .i_word0     (issue_word),
      .i_valid1    (pipe_valid[1]),
      .i_pass0_1   (pipe_pass0[1]),
      .i_shift1    (pipe_shift[1]),
      .i_live1     (pipe_live[1]),
      .o_edge_re   (edge_re),
      .o_edge_raddr(edge_raddr),
      .i_pass0_2   (pipe_pass0[2]),
      .i_edge_rdata(edge_rdata),
      .i_pass0_3   (pipe_pass0[3]),
      .o_state4    (state4),
      .o_msg4      (msg4)
  );

  // A code packs into at most NB_MAX words, more than one edge memory holds, so a second one
  // takes the words from EDGE_WORDS on.
  always_comb begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      edge_high_w[j] = (edge_waddr[j] >= WORD_W'(EDGE_WORDS));
      edge_high_r[j] = (edge_raddr[j] >= WORD_W'(EDGE_WORDS));
      edge_lo_we[j] = edge_we[j] && !edge_high_w[j];
      edge_hi_we[j] = edge_we[j] && edge_high_w[j];
      edge_lo_re[j] = edge_re[j] && !edge_high_r[j];
      edge_hi_re[j] = edge_re[j] && edge_high_r[j];
      edge_lo_waddr[j] = EDGE_ADDR_W'(edge_waddr[j]);
      edge_hi_waddr[j] = EDGE_ADDR_W'(edge_waddr[j] - WORD_W'(EDGE_WORDS));
      edge_lo_raddr[j] = EDGE_ADDR_W'(edge_raddr[j]);
      edge_hi_raddr[j] = EDGE_ADDR_W'(edge_raddr[j] - WORD_W'(EDGE_WORDS));
    end
  end

  always_ff @(posedge i_clk) begin
    edge_high_q <= edge_high_r;
  end

  cel_t1_edge_mem u_edges (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_we         (edge_lo_we),
      .i_waddr      (edge_lo_waddr),
      .i_wdata      (edge_wdata),
      .i_re         (edge_lo_re),
      .i_raddr      (edge_lo_raddr),
      .o_rdata      (edge_lo_rdata),
      .o_error3     (edge_lo_error3)
  );

  cel_t1_edge_mem u_edges_high (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_we         (edge_hi_we),
      .i_waddr      (edge_hi_waddr),
      .i_wdata      (edge_wdata),
      .i_re         (edge_hi_re),
      .i_raddr      (edge_hi_raddr),
      .o_rdata      (edge_hi_rdata),
      .o_error3     (edge_hi_error3)
  );

  assign edge_error3 = edge_lo_error3 || edge_hi_error3;

  always_comb begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      edge_rdata[j] = edge_high_q[j] ? edge_hi_rdata[j] : edge_lo_rdata[j];
    end
  end

  cel_t1_vn u_vn (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_k         (cur_k),
      .i_prior     (cur_prior),
      .i_pc        (cur_pc),
      .i_tail      (cur_tail),
      .i_valid4    (pipe_valid[4]),
      .i_live4     (pipe_live[4]),
      .i_word4     (pipe_word[4]),
      .i_state4    (state4),
      .i_msg4      (msg4),
      .i_valid5    (pipe_valid[5]),
      .i_pass0_5   (pipe_pass0[5]),
      .i_live5     (pipe_live[5]),
      .i_fc5       (pipe_fc[5]),
      .i_hard5     (hard5),
      .i_dec_old5  (dec_old5),
      .i_thr5      (thr5),
      .o_edge_we   (edge_we),
      .o_edge_waddr(edge_waddr),
      .o_edge_wdata(edge_wdata),
      .o_delta6    (delta6),
      .o_dec6      (dec6),
      .o_hard6     (hard6),
      .o_last6     (last6)
  );

  cel_t1_back u_back (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_valid6   (pipe_valid[6]),
      .i_shift6   (pipe_shift[6]),
      .i_delta6   (delta6),
      .i_dec6     (dec6),
      .i_hard6    (hard6),
      .i_last6    (last6),
      .i_valid7   (pipe_valid[7]),
      .i_live7    (pipe_live[7]),
      .i_row7     (pipe_row[7]),
      .o_up_valid (up_valid),
      .o_up_row   (up_row),
      .o_up_delta (up_delta),
      .i_valid8   (pipe_valid[8]),
      .i_fc8      (pipe_fc[8]),
      .o_dec_we   (dec_we),
      .o_dec_waddr(dec_waddr),
      .o_dec_wdata(dec_wdata),
      .o_dec_whard(dec_whard)
  );

  cel_t1_frame_mem u_mem (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_load_we  (mem_load_we),
      .i_load_buf (mem_load_buf),
      .i_load_fc  (mem_load_fc),
      .i_load_data(mem_load_data),
      .i_cur_buf  (cur_buf),
      .i_rd_valid3(pipe_valid[3]),
      .i_rd_live3 (pipe_live[3]),
      .i_rd_fc3   (pipe_fc[3]),
      .o_hard5    (hard5),
      .o_dec_old5 (dec_old5),
      .i_dec_we   (dec_we),
      .i_dec_waddr(dec_waddr),
      .i_dec_wdata(dec_wdata),
      .i_dec_whard(dec_whard),
      .i_scan_re  (scan_re),
      .i_scan_buf (scan_buf),
      .i_scan_addr(scan_addr),
      .o_scan_hard(scan_hard),
      .o_scan_dec (scan_dec),
      .i_unl_re   (unl_rd_re),
      .i_unl_buf  (unl_rd_buf),
      .i_unl_fc   (unl_rd_fc),
      .o_unl_data (unl_rd_data),
      .i_scan_nfc (count_nfc),
      .o_error_buf(mem_error_buf),
      .o_error    (mem_error)
  );

  cel_t1_count u_count (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_go        (count_go),
      .i_buf       (count_buf),
      .i_nfc       (count_nfc),
      .o_busy      (count_busy),
      .o_scan_re   (scan_re),
      .o_scan_buf  (scan_buf),
      .o_scan_addr (scan_addr),
      .i_scan_hard (scan_hard),
      .i_scan_dec  (scan_dec),
      .o_done      (count_done),
      .o_count_0to1(count_0to1),
      .o_count_1to0(count_1to0)
  );

  cel_t1_unload u_unload (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_go          (unl_go),
      .i_buf         (unl_buf),
      .i_slot        (unl_slot),
      .i_pc          (unl_pc),
      .i_kb          (unl_kb),
      .i_nfc         (unl_nfc),
      .o_busy        (unl_busy),
      .o_done        (unl_done),
      .o_rd_re       (unl_rd_re),
      .o_rd_buf      (unl_rd_buf),
      .o_rd_fc       (unl_rd_fc),
      .i_rd_data     (unl_rd_data),
      .o_unload_valid(o_unload_valid),
      .i_unload_ready(i_unload_ready),
      .o_unload_col  (o_unload_col),
      .o_unload_data (o_unload_data),
      .o_unload_last (o_unload_last),
      .o_unload_slot (o_unload_slot)
  );

  // The setup of a frame reads the column starts of its code and the decode reads the code words,
  // so the code of the frame being set up or decoded names the copy that a read error marks bad.
  always_ff @(posedge i_clk) begin
    if (go) begin
      run_code_r <= prep_job.code;
    end
  end

  // frame of each code-copy read, for the copy's log events
  assign prep_copy_job.slot  = prep_job.slot;
  assign prep_copy_job.frame = prep_job.page.frame;
  assign prep_copy_job.rung  = prep_job.attempt;

  always_ff @(posedge i_clk) begin
    if (go) begin
      run_job_r <= prep_copy_job;
    end
    if (start_re) begin
      start_job_r <= prep_copy_job;
    end
    copy_job_r <= copy_job;
  end

  assign copy_job = code_report_start ? start_job_r : run_job_r;

  // A decode of a code whose copy is bad fails as soon as it starts, so nothing decoded against
  // a damaged copy converges until the code is broadcast again.
  assign code_failed = code_bad[run_code_r] || code_start_error;

  // Results leave in frame order, so the buffer of the next result toggles with each one taken.
  // A buffer's flag is set or cleared in the cycle after its decode starts.
  always_comb begin
    failed_nxt = failed_r | mem_error_buf;
    if (go_r) begin
      failed_nxt[cur_buf] = code_failed;
    end
    if (edge_error3 || code_word_error) begin
      failed_nxt[cur_buf] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      go_r             <= 1'b0;
      res_buf_r        <= 1'b0;
      failed_r         <= '0;
      ecc_error_r      <= 1'b0;
      edge_error_r     <= 1'b0;
      frame_error_r    <= 1'b0;
      copy_corrected_r <= 1'b0;
      copy_failed_r    <= 1'b0;
    end else begin
      go_r             <= go;
      res_buf_r        <= res_buf_r ^ (o_result_valid && i_result_ready);
      failed_r         <= failed_nxt;
      ecc_error_r      <= edge_error3 || mem_error || code_word_error || code_start_error;
      edge_error_r     <= edge_error3;
      frame_error_r    <= mem_error;
      copy_corrected_r <= code_corrected;
      copy_failed_r    <= code_reported_failed;
    end
  end

  always_comb begin
    o_result = ctrl_result;
    if (failed_r[res_buf_r]) begin
      o_result.converged = 1'b0;
    end
  end

  assign o_ecc_error      = ecc_error_r;
  assign o_edge_error     = edge_error_r;
  assign o_frame_error    = frame_error_r;
  assign o_copy_corrected = copy_corrected_r;
  assign o_copy_failed    = copy_failed_r;
  assign o_copy_bad       = code_bad;
  assign o_copy_slot      = copy_job_r.slot;
  assign o_copy_frame     = copy_job_r.frame;
  assign o_copy_rung      = copy_job_r.rung;

  a_result_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && !i_result_ready |=> o_result_valid && $stable(
      o_result
  ));

  a_unload_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_unload_valid && !i_unload_ready |=> o_unload_valid && $stable(
      o_unload_col
  ) && $stable(
      o_unload_data
  ) && $stable(
      o_unload_last
  ) && $stable(
      o_unload_slot
  ));

  a_load_ready_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(o_load_ready));

  a_converged_zero_syndrome :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && o_result.converged |-> !o_result.stopped);

endmodule
