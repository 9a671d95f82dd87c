module cel_t2_engine
  import cel_pkg::*;
  import cel_t2_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [ ITER_W-1:0] i_iter_limit,
    input logic [RELAX_W-1:0] i_relax_m,
    input logic [ NORM_W-1:0] i_norm,

    input  logic       i_bcast_valid,
    input  cel_bcast_t i_bcast,
    output logic       o_bcast_ack,

    input  logic             i_load_valid,
    output logic             o_load_ready,
    input  cel_t2_job_t      i_load_job,
    input  cel_fb_llr_word_t i_load_word,

    input logic              i_stop,
    input logic [SLOT_W-1:0] i_stop_slot,

    output logic           o_result_valid,
    input  logic           i_result_ready,
    output cel_t2_result_t o_result,

    output logic              o_unload_valid,
    input  logic              i_unload_ready,
    output logic [ COL_W-1:0] o_unload_col,
    output logic [     Z-1:0] o_unload_data,
    output logic              o_unload_last,
    output logic [SLOT_W-1:0] o_unload_slot,
    output logic              o_unload_ecc_fail,

    // APP, message and hard-decision memories
    output logic [2:0] o_ecc_corrected,
    output logic [2:0] o_ecc_failed,

    // edge FIFO and replay queue
    output logic [1:0] o_queue_corrected,
    output logic [1:0] o_queue_failed,

    // code copy
    output logic                 o_copy_corrected,
    output logic                 o_copy_failed,
    output logic [NUM_CODES-1:0] o_copy_bad,

    output logic o_busy
);

  localparam int unsigned APP_WORD_W = Z * APP_W;
  localparam int unsigned STORE_WORD_W = Z * STORE_W;

  // code copy
  cel_code_dims_t [  NUM_CODES-1:0]                                   dims;
  logic                                                               list_re;
  logic           [      SLOTS-1:0]                                   list_present;
  logic           [     ROWS_W-1:0]                                   list_row;
  logic           [     PAIR_W-1:0]                                   list_pair;
  logic           [      SLOTS-1:0][       COL_W-1:0]                 list_col;
  logic           [      SLOTS-1:0][         Z_W-1:0]                 list_shift;
  logic                                                               list_error;
  logic           [     ROWS_W-1:0]                                   count_row;
  logic           [      SLOTS-1:0][LIST_COUNT_W-1:0]                 count;

  // frame control
  logic                                                               frame_busy;
  logic                                                               decoding;
  logic                                                               start;
  logic           [       MB_W-1:0]                                   mb;
  logic           [      COL_W-1:0]                                   kb;
  logic           [      COL_W-1:0]                                   pc;
  logic                                                               tail;
  logic           [     ITER_W-1:0]                                   limit;
  logic                                                               stop_decode;
  logic           [     CODE_W-1:0]                                   code;
  logic                                                               relaxed;
  logic           [    RELAX_W-1:0]                                   relax_m;
  logic           [     NORM_W-1:0]                                   norm;
  logic           [          Z-1:0]                                   tail_mask;
  logic                                                               load_we;
  logic           [BANK_ADDR_W-1:0]                                   load_addr;
  logic                                                               load_bank;
  logic           [ APP_WORD_W-1:0]                                   load_app;
  logic           [          Z-1:0]                                   load_hard;
  logic           [      SLOTS-1:0]                                   frame_app_re;
  logic           [BANK_ADDR_W-1:0]                                   frame_app_raddr;
  logic                                                               hard_re;
  logic           [      SLOTS-1:0][           Z-1:0]                 hard_rdata;
  logic           [      SLOTS-1:0]                                   hard_double;
  logic           [      SLOTS-1:0]                                   hard_single;

  // decode control
  logic                                                               done;
  logic                                                               converged;
  logic                                                               stopped;
  logic                                                               ecc_fail;
  logic           [     ITER_W-1:0]                                   iterations;
  logic                                                               sched_busy;
  logic                                                               p1_request;
  cel_t2_pair_t                                                       p1_request_pair;
  logic                                                               p1_issue;
  cel_t2_pair_t                                                       p1_pair;
  logic                                                               p1_kill;
  logic                                                               p2_issue;
  cel_t2_pair_t                                                       p2_pair;
  logic                                                               p2_kill_all;
  logic                                                               p2_kill_young;
  logic                                                               p1_ecc_valid;
  logic           [    LAYER_W-1:0]                                   p1_ecc_layer;
  logic                                                               p2_ecc_valid;
  logic           [    LAYER_W-1:0]                                   p2_ecc_layer;
  logic                                                               layer_valid;
  logic           [    LAYER_W-1:0]                                   layer;
  logic                                                               layer_ok;
  logic                                                               layer_flip;
  logic                                                               release_valid;
  cel_t2_pair_t                                                       release_pair;
  logic                                                               early_write;
  cel_t2_pair_t                                                       early_write_pair;
  logic           [      SLOTS-1:0][  APP_WORD_W-1:0]                 early_write_app;
  logic                                                               next_write;
  cel_t2_pair_t                                                       next_write_pair;
  logic                                                               write;
  cel_t2_pair_t                                                       write_pair;
  logic           [      SLOTS-1:0][  APP_WORD_W-1:0]                 write_app;
  logic           [      SLOTS-1:0][STORE_WORD_W-1:0]                 write_store;
  logic                                                               row_valid;
  logic           [    LAYER_W-1:0]                                   row_layer;
  cel_t2_row_t    [          Z-1:0]                                   row;
  logic                                                               row_ok;

  // memories, requested a cycle ahead of their ports
  logic                                                               load_write_r;
  logic           [ APP_WORD_W-1:0]                                   load_app_r;
  logic           [          Z-1:0]                                   load_hard_r;
  logic           [      SLOTS-1:0]                                   app_we;
  logic           [      SLOTS-1:0][ BANK_ADDR_W-1:0]                 app_waddr;
  logic           [      SLOTS-1:0][  APP_WORD_W-1:0]                 app_wdata;
  logic           [      SLOTS-1:0]                                   app_re;
  logic           [      SLOTS-1:0][ BANK_ADDR_W-1:0]                 app_raddr;
  logic           [      SLOTS-1:0][  APP_WORD_W-1:0]                 app_rdata;
  logic           [      SLOTS-1:0]                                   app_double;
  logic           [            0:0][       SLOTS-1:0][APP_WORD_W-1:0] bypass_app;
  logic           [      SLOTS-1:0]                                   store_we;
  logic           [      SLOTS-1:0]                                   store_re;
  logic           [      SLOTS-1:0][STORE_WORD_W-1:0]                 store_rdata;
  logic           [      SLOTS-1:0]                                   store_double;
  logic                                                               push_next;
  logic           [      SLOTS-1:0][    Z*EDGE_W-1:0]                 push_data;
  logic                                                               pop_next;
  logic           [      SLOTS-1:0][    Z*EDGE_W-1:0]                 edge_data;
  logic           [      SLOTS-1:0]                                   edge_double;
  logic           [      SLOTS-1:0]                                   edge_single;
  logic                                                               replay_corrected;
  logic                                                               replay_failed;
  logic           [      SLOTS-1:0]                                   app_single;
  logic           [      SLOTS-1:0]                                   store_single;
  logic           [      SLOTS-1:0][             2:0]                 unused_valid;
  logic                                                               unused_row;
  logic                                                               unused_pairs;

  cel_t2_code_copy u_code_copy (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bcast_valid (i_bcast_valid),
      .i_bcast       (i_bcast),
      .o_bcast_ack   (o_bcast_ack),
      .i_list_re     (list_re),
      .i_list_present(list_present),
      .i_list_code   (code),
      .i_list_row    (list_row),
      .i_list_pair   (list_pair),
      .o_list_col    (list_col),
      .o_list_shift  (list_shift),
      .o_list_error  (list_error),
      .i_count_code  (code),
      .i_count_row   (count_row),
      .o_count       (count),
      .o_corrected   (o_copy_corrected),
      .o_failed      (o_copy_failed),
      .o_bad         (o_copy_bad),
      .o_dims        (dims)
  );

  cel_t2_frame u_frame (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_iter_limit     (i_iter_limit),
      .i_relax_m        (i_relax_m),
      .i_norm           (i_norm),
      .i_dims           (dims),
      .i_load_valid     (i_load_valid),
      .o_load_ready     (o_load_ready),
      .i_load_job       (i_load_job),
      .i_load_word      (i_load_word),
      .i_stop           (i_stop),
      .i_stop_slot      (i_stop_slot),
      .o_result_valid   (o_result_valid),
      .i_result_ready   (i_result_ready),
      .o_result         (o_result),
      .o_unload_valid   (o_unload_valid),
      .i_unload_ready   (i_unload_ready),
      .o_unload_col     (o_unload_col),
      .o_unload_data    (o_unload_data),
      .o_unload_last    (o_unload_last),
      .o_unload_slot    (o_unload_slot),
      .o_unload_ecc_fail(o_unload_ecc_fail),
      .o_busy           (frame_busy),
      .o_decoding       (decoding),
      .o_start          (start),
      .o_mb             (mb),
      .o_kb             (kb),
      .o_pc             (pc),
      .o_tail           (tail),
      .o_limit          (limit),
      .o_stop_decode    (stop_decode),
      .i_done           (done),
      .i_converged      (converged),
      .i_stopped        (stopped),
      .i_ecc_fail       (ecc_fail),
      .i_iterations     (iterations),
      .o_code           (code),
      .o_relaxed        (relaxed),
      .o_relax_m        (relax_m),
      .o_norm           (norm),
      .o_tail_mask      (tail_mask),
      .o_load_we        (load_we),
      .o_load_addr      (load_addr),
      .o_load_bank      (load_bank),
      .o_load_app       (load_app),
      .o_load_hard      (load_hard),
      .o_app_re         (frame_app_re),
      .o_app_raddr      (frame_app_raddr),
      .i_app_rdata      (app_rdata),
      .i_app_double     (app_double),
      .o_hard_re        (hard_re),
      .i_hard_rdata     (hard_rdata),
      .i_hard_double    (hard_double)
  );

  cel_t2_sched u_sched (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (start),
      .i_mb             (mb),
      .i_kb             (kb),
      .i_pc             (pc),
      .i_tail           (tail),
      .i_limit          (limit),
      .i_stop           (stop_decode),
      .o_list_re        (list_re),
      .o_list_present   (list_present),
      .o_list_row       (list_row),
      .o_list_pair      (list_pair),
      .i_list_col       (list_col),
      .i_list_shift     (list_shift),
      .i_list_error     (list_error),
      .o_count_row      (count_row),
      .i_count          (count),
      .o_p1_request     (p1_request),
      .o_p1_request_pair(p1_request_pair),
      .o_p1_issue       (p1_issue),
      .o_p1_pair        (p1_pair),
      .o_p1_kill        (p1_kill),
      .o_p2_issue       (p2_issue),
      .o_p2_pair        (p2_pair),
      .o_p2_kill_all    (p2_kill_all),
      .o_p2_kill_young  (p2_kill_young),
      .i_p1_ecc_valid   (p1_ecc_valid),
      .i_p1_ecc_layer   (p1_ecc_layer),
      .i_p2_ecc_valid   (p2_ecc_valid),
      .i_p2_ecc_layer   (p2_ecc_layer),
      .i_layer_valid    (layer_valid),
      .i_layer          (layer),
      .i_layer_ok       (layer_ok),
      .i_layer_flip     (layer_flip),
      .i_release        (release_valid),
      .i_release_active (release_pair.active),
      .i_release_col    (release_pair.col),
      .o_done           (done),
      .o_converged      (converged),
      .o_stopped        (stopped),
      .o_ecc_fail       (ecc_fail),
      .o_iterations     (iterations),
      .o_busy           (sched_busy),
      .o_replay_corrected(replay_corrected),
      .o_replay_failed   (replay_failed)
  );

  cel_t2_pass1 u_pass1 (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_issue       (p1_issue),
      .i_pair        (p1_pair),
      .i_kill        (p1_kill),
      .i_app         (bypass_app[0]),
      .i_app_double  (app_double),
      .i_store       (store_rdata),
      .i_store_double(store_double),
      .o_ecc_valid   (p1_ecc_valid),
      .o_ecc_layer   (p1_ecc_layer),
      .o_push_next   (push_next),
      .o_push_data   (push_data),
      .o_row_valid   (row_valid),
      .o_row_layer   (row_layer),
      .o_row         (row),
      .o_row_ok      (row_ok)
  );

  cel_t2_pass2 u_pass2 (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_issue           (p2_issue),
      .i_pair            (p2_pair),
      .i_kill_all        (p2_kill_all),
      .i_kill_young      (p2_kill_young),
      .i_relaxed         (relaxed),
      .i_relax_m         (relax_m),
      .i_norm            (norm),
      .i_tail_mask       (tail_mask),
      .o_pop_next        (pop_next),
      .i_edge            (edge_data),
      .i_edge_double     (edge_double),
      .i_row             (row),
      .i_row_ok          (row_ok),
      .o_ecc_valid       (p2_ecc_valid),
      .o_ecc_layer       (p2_ecc_layer),
      .o_layer_valid     (layer_valid),
      .o_layer           (layer),
      .o_layer_ok        (layer_ok),
      .o_layer_flip      (layer_flip),
      .o_release         (release_valid),
      .o_release_pair    (release_pair),
      .o_early_write     (early_write),
      .o_early_write_pair(early_write_pair),
      .o_early_write_app (early_write_app),
      .o_next_write      (next_write),
      .o_next_write_pair (next_write_pair),
      .o_write           (write),
      .o_write_pair      (write_pair),
      .o_write_app       (write_app),
      .o_write_store     (write_store)
  );

  assign unused_row = row_valid ^ (^row_layer);
  assign unused_pairs = ^{write_pair, release_pair, early_write_pair, next_write_pair, p1_request_pair};

  cel_t2_edge_fifo u_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_clear    (start),
      .i_push_next(push_next),
      .i_push_data(push_data),
      .i_pop_next (pop_next),
      .o_data     (edge_data),
      .o_single   (edge_single),
      .o_double   (edge_double)
  );

  // pass-1 reads see the pass-2 writes of the three cycles after them
  cel_t2_bypass #(
      .READERS(1)
  ) u_bypass (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_read              (p1_issue),
      .i_read_active       (p1_pair.active),
      .i_read_col          (p1_pair.col),
      .i_early_write       (early_write),
      .i_early_write_active(early_write_pair.active),
      .i_early_write_col   (early_write_pair.col),
      .i_early_write_app   (early_write_app),
      .i_next_write        (next_write),
      .i_next_write_active (next_write_pair.active),
      .i_next_write_col    (next_write_pair.col),
      .i_write             (write),
      .i_write_active      (write_pair.active),
      .i_write_col         (write_pair.col),
      .i_write_app         (write_app),
      .i_app               (app_rdata),
      .o_app               (bypass_app)
  );

  // load words are written a cycle after their request
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_write_r <= 1'b0;
    end else begin
      load_write_r <= load_we;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_we) begin
      load_app_r  <= load_app;
      load_hard_r <= load_hard;
    end
  end

  // app writes come from the load or from pass 2, slot s always on bank s
  for (genvar s = 0; s < SLOTS; s++) begin : g_bank
    assign app_we[s] = decoding ? (next_write && next_write_pair.active[s]) :
        (load_we && (load_bank == 1'(s)));
    assign app_waddr[s] = decoding ? BANK_ADDR_W'(next_write_pair.col[s] >> 1) : load_addr;
    assign app_wdata[s] = load_write_r ? load_app_r : write_app[s];
    assign app_re[s] = decoding ? (p1_request && p1_request_pair.active[s]) : frame_app_re[s];
    assign app_raddr[s] = decoding ? BANK_ADDR_W'(p1_request_pair.col[s] >> 1) : frame_app_raddr;

    // message bank s holds the slot that mswap sends to it
    assign store_we[s] = next_write && next_write_pair.active[1'(s)^next_write_pair.mswap];
    assign store_re[s] = p1_request && p1_request_pair.active[1'(s)^p1_request_pair.mswap] &&
        !p1_request_pair.first_iter;

    cel_t2_ecc_ram #(
        .WIDTH(APP_WORD_W),
        .DEPTH(BANK_WORDS)
    ) u_app (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_we_next   (app_we[s]),
        .i_waddr_next(app_waddr[s]),
        .i_wdata     (app_wdata[s]),
        .i_re_next   (app_re[s]),
        .i_raddr_next(app_raddr[s]),
        .o_valid     (unused_valid[s][0]),
        .o_rdata     (app_rdata[s]),
        .o_single    (app_single[s]),
        .o_double    (app_double[s])
    );

    cel_t2_ecc_ram #(
        .WIDTH(STORE_WORD_W),
        .DEPTH(MSG_WORDS)
    ) u_store (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_we_next   (store_we[s]),
        .i_waddr_next(next_write_pair.maddr[s]),
        .i_wdata     (write_store[s]),
        .i_re_next   (store_re[s]),
        .i_raddr_next(p1_request_pair.maddr[s]),
        .o_valid     (unused_valid[s][1]),
        .o_rdata     (store_rdata[s]),
        .o_single    (store_single[s]),
        .o_double    (store_double[s])
    );

    cel_t2_ecc_ram #(
        .WIDTH(Z),
        .DEPTH(BANK_WORDS)
    ) u_hard (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_we_next   (load_we && (load_bank == 1'(s))),
        .i_waddr_next(load_addr),
        .i_wdata     (load_hard_r),
        .i_re_next   (hard_re && frame_app_re[s]),
        .i_raddr_next(frame_app_raddr),
        .o_valid     (unused_valid[s][2]),
        .o_rdata     (hard_rdata[s]),
        .o_single    (hard_single[s]),
        .o_double    (hard_double[s])
    );
  end

  assign o_busy = frame_busy || sched_busy;

  // secded reports of every read, a double error taking precedence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc_corrected   <= '0;
      o_ecc_failed      <= '0;
      o_queue_corrected <= '0;
      o_queue_failed    <= '0;
    end else begin
      o_ecc_failed <= {|hard_double, |store_double, |app_double};
      o_ecc_corrected <= {
        (|hard_single) && !(|hard_double),
        (|store_single) && !(|store_double),
        (|app_single) && !(|app_double)
      };
      o_queue_failed <= {replay_failed, |edge_double};
      o_queue_corrected <= {replay_corrected, (|edge_single) && !(|edge_double)};
    end
  end

  // assertions
  a_load_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_we |-> !decoding);

  a_pass_banks :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      p1_issue |-> (!p1_pair.active[0] || !p1_pair.col[0][0]) &&
                   (!p1_pair.active[1] || p1_pair.col[1][0]));

  a_frame_read_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (|frame_app_re) |-> !decoding);

  a_result_handshake :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_result_valid && !i_result_ready) |=> o_result_valid);

  a_no_load_while_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sched_busy |-> !o_load_ready);

endmodule
