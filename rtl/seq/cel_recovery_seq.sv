module cel_recovery_seq
  import cel_pkg::*;
  import cel_oc_pkg::*;
  import cel_t2_pkg::*;
  import cel_trk_pkg::*;
  import cel_log_pkg::*;
  import cel_seq_pkg::*;
#(
    parameter int unsigned LOG_EVENTS = 1 + T2_MEMORIES + SEQ_MEMORIES
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic           [    OFFSET_W-1:0] i_rl_offset    [NUM_CHANNELS][DIES_PER_CHANNEL],
    input logic           [ TRK_EPOCH_W-1:0] i_rl_epoch     [NUM_CHANNELS][DIES_PER_CHANNEL],
    input logic           [             7:0] i_gc_guard,
    input cel_code_dims_t                    i_code_dims    [   NUM_CODES],
    input logic           [            15:0] i_ladder,
    input logic           [    OFFSET_W-1:0] i_retry_table  [          16],
    input logic           [WAIT_LIMIT_W-1:0] i_t2_wait_limit,
    input logic           [             7:0] i_t1_iter_cap,
    input logic           [      ITER_W-1:0] i_t2_iter_limit,

    input  logic                       i_rd_job_valid,
    output logic                       o_rd_job_ready,
    input  cel_read_job_t              i_rd_job,
    input  logic                       i_rd_drop,
    input  logic          [SLOT_W-1:0] i_rd_drop_slot,
    output logic                       o_rd_result_valid,
    input  logic                       i_rd_result_ready,
    output cel_result_t                o_rd_result,
    output cel_log_tier_e              o_rd_result_tier,

    output logic           [NUM_CHANNELS-1:0]             o_req_valid,
    input  logic           [NUM_CHANNELS-1:0]             i_req_ready,
    output cel_chan_req_t  [NUM_CHANNELS-1:0]             o_req,
    output cel_fb_target_t [NUM_CHANNELS-1:0]             o_req_target,
    output logic           [NUM_CHANNELS-1:0]             o_chan_drop,
    output logic           [NUM_CHANNELS-1:0][SLOT_W-1:0] o_chan_drop_slot,
    input  logic           [NUM_CHANNELS-1:0]             i_drop_release,
    input  logic           [NUM_CHANNELS-1:0][SLOT_W-1:0] i_drop_release_slot,
    input  logic           [NUM_CHANNELS-1:0]             i_port_done_valid,
    input  logic           [NUM_CHANNELS-1:0]             i_port_done_ready,

    input  logic                              i_bind_valid,
    output logic                              o_bind_ready,
    input  cel_fb_bind_t                      i_bind,
    input  logic                              i_plane_valid,
    output logic                              o_plane_ready,
    input  cel_fb_done_t                      i_plane,
    output logic                              o_free_valid,
    input  logic                              i_free_ready,
    output logic         [FB_HARD_SLOT_W-1:0] o_free_slot,

    output logic           [NUM_T1-1:0] o_fb_t1_req_valid,
    input  logic           [NUM_T1-1:0] i_fb_t1_req_ready,
    output cel_fb_rd_req_t [NUM_T1-1:0] o_fb_t1_req,
    input  logic           [NUM_T1-1:0] i_fb_t1_valid,
    output logic           [NUM_T1-1:0] o_fb_t1_ready,
    input  cel_fb_word_t   [NUM_T1-1:0] i_fb_t1,

    output logic           o_fb_check_req_valid,
    input  logic           i_fb_check_req_ready,
    output cel_fb_rd_req_t o_fb_check_req,
    input  logic           i_fb_check_valid,
    output logic           o_fb_check_ready,
    input  cel_fb_word_t   i_fb_check,

    output logic             o_fb_soft_req_valid,
    input  logic             i_fb_soft_req_ready,
    output cel_fb_soft_req_t o_fb_soft_req,
    input  logic             i_fb_soft_valid,
    output logic             o_fb_soft_ready,
    input  cel_fb_llr_word_t i_fb_soft,

    output logic           o_pc_job_valid,
    input  logic           i_pc_job_ready,
    output cel_pc_job_t    o_pc_job,
    input  logic           i_pc_result_valid,
    output logic           o_pc_result_ready,
    input  cel_pc_result_t i_pc_result,

    output logic        [NUM_T1-1:0]             o_t1_load_valid,
    input  logic        [NUM_T1-1:0]             i_t1_load_ready,
    output cel_t1_job_t [NUM_T1-1:0]             o_t1_load_job,
    output logic        [NUM_T1-1:0][       7:0] o_t1_load_col,
    output logic        [NUM_T1-1:0][     Z-1:0] o_t1_load_data,
    output logic        [NUM_T1-1:0]             o_t1_load_last,
    output logic        [NUM_T1-1:0]             o_t1_stop,
    output logic        [NUM_T1-1:0][SLOT_W-1:0] o_t1_stop_slot,

    input  logic           [NUM_T1-1:0] i_t1_result_valid,
    output logic           [NUM_T1-1:0] o_t1_result_ready,
    input  cel_t1_result_t [NUM_T1-1:0] i_t1_result,

    input  logic [NUM_T1-1:0]             i_t1_unload_valid,
    output logic [NUM_T1-1:0]             o_t1_unload_ready,
    input  logic [NUM_T1-1:0][     Z-1:0] i_t1_unload_data,
    input  logic [NUM_T1-1:0]             i_t1_unload_last,
    input  logic [NUM_T1-1:0][SLOT_W-1:0] i_t1_unload_slot,

    output logic                               o_t2_load_valid,
    input  logic                               i_t2_load_ready,
    output cel_t2_job_t                        o_t2_load_job,
    output cel_fb_llr_word_t                   o_t2_load_word,
    output logic                               o_t2_stop,
    output logic             [     SLOT_W-1:0] o_t2_stop_slot,
    input  logic                               i_t2_result_valid,
    output logic                               o_t2_result_ready,
    input  cel_t2_result_t                     i_t2_result,
    input  logic                               i_t2_unload_valid,
    output logic                               o_t2_unload_ready,
    input  logic             [          Z-1:0] i_t2_unload_data,
    input  logic                               i_t2_unload_last,
    input  logic             [     SLOT_W-1:0] i_t2_unload_slot,
    input  logic                               i_t2_unload_ecc_fail,
    input  logic             [T2_MEMORIES-1:0] i_t2_ecc_corrected,
    input  logic             [T2_MEMORIES-1:0] i_t2_ecc_failed,

    output logic                          o_oc_word_valid,
    input  logic                          i_oc_word_ready,
    output cel_oc_word_t                  o_oc_word,
    output cel_oc_job_t                   o_oc_job,
    output cel_oc_dump_job_t              o_oc_dump_job,
    output cel_fb_llr_word_t              o_oc_dump,
    output logic                          o_oc_drop,
    output logic             [SLOT_W-1:0] o_oc_drop_slot,
    input  logic                          i_oc_result_valid,
    output logic                          o_oc_result_ready,
    input  cel_oc_result_t                i_oc_result,

    output logic             o_trk_read_valid,
    output cel_trk_read_t    o_trk_read,
    output logic             o_trk_success_valid,
    output cel_trk_success_t o_trk_success,

    output logic           [LOG_EVENTS-1:0] o_log_valid,
    output cel_log_event_t                  o_log_event[LOG_EVENTS],
    output logic                            o_fb_owner_valid,
    output cel_log_owner_t                  o_fb_owner
);

  localparam int unsigned STATE_COUNT_W = $clog2(JOB_SLOTS * FRAMES_PER_SECTOR + 1);
  localparam int unsigned BYPASS_DEPTH = 2;

  logic unused_ladder;

  assign unused_ladder = ^i_ladder[7:6];

  // slot flags
  logic               [         JOB_SLOTS-1:0] active;
  logic               [         JOB_SLOTS-1:0] dropped;
  logic               [         JOB_SLOTS-1:0] ecc_failed;
  logic                                        drop_valid;
  logic               [            SLOT_W-1:0] drop_slot;
  logic                                        take_drop;

  // engines
  logic               [            NUM_T1-1:0] engine_available;
  logic               [            NUM_T1-1:0] engine_idle;
  logic               [            NUM_T1-1:0] engine_reserve;
  logic               [            NUM_T1-1:0] engine_cancel;
  logic               [            NUM_T1-1:0] engine_dispatch;
  logic               [            NUM_T1-1:0] loaded_valid;
  logic               [            NUM_T1-1:0] loaded_frame;
  logic               [            NUM_T1-1:0] loaded_ecc;

  // tier 2 and recovery slots
  logic                                        t2_available;
  logic                                        t2_reserve;
  logic                                        t2_held_frame;
  logic               [      WAIT_LIMIT_W-1:0] skip_held;
  logic                                        grant_valid;
  cel_seq_slot_wait_t                          grant_entry;
  logic                                        grant_reserve;
  logic               [FB_RECOVERY_SLOT_W-1:0] grant_slot;
  logic                                        grant_take;
  cel_seq_slot_wait_t                          slot_wait_entry;
  logic                                        t2_unload_end;

  // output queues
  logic                                        pc_in_ready;
  logic                                        free_in_ready;
  logic                                        check_req_in_ready;
  logic                                        result_in_ready;
  logic               [       OUT_COUNT_W-1:0] pc_count;
  logic               [       OUT_COUNT_W-1:0] free_count;
  logic               [       OUT_COUNT_W-1:0] check_req_count;
  logic               [       OUT_COUNT_W-1:0] result_count;
  logic               [     CHECK_GRANT_W-1:0] grant_count;
  logic                                        pc_space;
  logic                                        free_space;
  logic                                        check_req_space;
  logic                                        result_space;
  logic                                        grant_space;
  cel_seq_result_t                             result_head;

  // channel request registers
  logic               [      NUM_CHANNELS-1:0] out_valid_r;
  logic               [      NUM_CHANNELS-1:0] out_taken;
  cel_chan_req_t      [      NUM_CHANNELS-1:0] out_req_r;

  // pipeline
  cel_seq_event_t                              event_r;
  logic                                        read_slot;
  logic               [            SLOT_W-1:0] read_addr;
  cel_seq_ctx_t                                job_ctx;
  cel_seq_ctx_t                                ctx_rdata;
  cel_seq_ctx_t                                ctx;
  cel_seq_state_t                              state_rdata;
  cel_seq_hold_t                               hold_rdata;
  cel_seq_hold_t                               hold_wdata;
  logic                                        ctx_corrected;
  logic                                        ctx_failed;
  logic                                        state_corrected;
  logic                                        state_failed;
  logic                                        hold_corrected;
  logic                                        hold_failed;
  cel_seq_state_t                              state_in;
  logic               [      BYPASS_DEPTH-1:0] bypass_valid_r;
  logic               [      BYPASS_DEPTH-1:0] bypass_match;
  logic                                        bypass_hit;
  logic               [            SLOT_W-1:0] bypass_slot_r    [BYPASS_DEPTH];
  cel_seq_state_t                              bypass_state_r   [BYPASS_DEPTH];
  logic               [            CHAN_W-1:0] bypass_channel_r [BYPASS_DEPTH];
  cel_seq_state_t                              bypass_state;
  logic               [            CHAN_W-1:0] bypass_channel;

  // jobs ended by a memory error
  logic                                        event_of_job;
  logic                                        table_failed;
  logic                                        ecc_kill;
  logic                                        step_dropped;
  logic                                        step_ecc_failed;
  logic                                        pending_corrected;
  logic                                        pending_failed;
  logic               [            CHAN_W-1:0] pending_channel;
  logic               [      SEQ_MEMORIES-1:0] mem_corrected;
  logic               [      SEQ_MEMORIES-1:0] mem_failed;
  logic               [      SEQ_MEMORIES-1:0] mem_valid_r;
  logic               [      SEQ_MEMORIES-1:0] mem_failed_r;
  logic                                        mem_slot_valid_r;
  logic               [            SLOT_W-1:0] mem_slot_r;
  cel_page_t                                   mem_page_r;
  logic               [            RUNG_W-1:0] mem_rung;
  logic               [            RUNG_W-1:0] mem_rung_r;
  logic               [            CHAN_W-1:0] mem_channel_r;

  // step outputs
  logic                                        step_state_write;
  cel_seq_state_t                              step_state;
  logic                                        step_active_set;
  logic                                        step_complete;
  cel_seq_result_t                             step_result;
  logic                                        step_pending_push;
  logic                                        step_pending_pop;
  logic                                        step_req_write;
  cel_chan_req_t                               step_req;
  logic                                        step_req_withdraw;
  logic                                        step_pc_push;
  cel_pc_job_t                                 step_pc_job;
  logic                                        step_free_push;
  logic               [    FB_HARD_SLOT_W-1:0] step_free_slot;
  logic                                        step_check_req_push;
  cel_fb_rd_req_t                              step_check_req;
  logic                                        step_grant_push;
  cel_seq_grant_t                              step_grant;
  logic                                        step_decode_push;
  logic                                        step_decode_gc;
  logic                                        step_decode_retry;
  cel_seq_frame_ref_t                          step_decode_entry;
  cel_fb_target_t                              step_req_target;
  logic                                        step_t2_wait_push;
  logic                                        step_recovery_issue_push;
  logic                                        step_slot_wait_push;
  logic                                        step_recovery_free;
  logic               [FB_RECOVERY_SLOT_W-1:0] step_recovery_free_slot;
  logic                                        step_skip_hold;
  logic                                        step_skip_unhold;
  logic                                        step_t2_dispatch;
  logic                                        step_t2_cancel;
  cel_fb_soft_req_t                            step_t2_req;
  cel_t2_job_t                                 step_t2_job;
  logic                                        step_t2_stop;
  logic                                        step_read_end;
  logic                                        step_dispatch;
  logic                                        step_dispatch_cancel;
  cel_fb_rd_req_t                              step_t1_req;
  cel_t1_job_t                                 step_t1_job;
  logic                                        step_chan_drop;
  logic               [            NUM_T1-1:0] step_t1_stop;
  logic                                        step_oc_drop;
  logic                                        step_unexpected;
  logic                                        step_t2_dump;
  logic                                        step_trk_read_valid;
  cel_trk_read_t                               step_trk_read;
  logic                                        step_trk_success_valid;
  cel_trk_success_t                            step_trk_success;
  logic                                        step_log_valid;
  cel_log_event_t                              step_log_event;

  // dump words from the soft stream to the checker
  logic                                        dump_valid;
  logic                                        dump_ready;
  cel_fb_llr_word_t                            dump_word;

  // tracker and log events, registered
  logic                                        trk_read_valid_r;
  cel_trk_read_t                               trk_read_r;
  logic                                        trk_success_valid_r;
  cel_trk_success_t                            trk_success_r;
  logic                                        log_valid_r;
  cel_log_event_t                              log_event_r;
  logic               [       T2_MEMORIES-1:0] t2_corrected_r;
  logic               [       T2_MEMORIES-1:0] t2_failed_r;
  cel_log_event_t                              t2_context_r;
  logic                                        fb_owner_valid_r;
  cel_log_owner_t                              fb_owner_r;

  // drop pulses
  logic               [      NUM_CHANNELS-1:0] chan_drop_r;
  logic               [            SLOT_W-1:0] drop_out_slot_r;
  logic               [            NUM_T1-1:0] t1_stop_r;
  logic                                        t2_stop_r;
  logic                                        oc_drop_r;

  cel_seq_slots u_slots (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_drop      (i_rd_drop),
      .i_drop_slot (i_rd_drop_slot),
      .i_job_taken (o_rd_job_ready),
      .i_job_slot  (i_rd_job.slot),
      .i_event_kind(event_r.kind),
      .i_event_slot(event_r.slot),
      .i_active_set(step_active_set),
      .i_complete  (step_complete),
      .i_ecc_fail  (ecc_kill),
      .o_active    (active),
      .o_dropped   (dropped),
      .o_ecc_failed(ecc_failed),
      .o_drop_valid(drop_valid),
      .o_drop_slot (drop_slot),
      .i_take_drop (take_drop)
  );

  // room for what one event may push, behind the events in the second and third stages
  assign pc_space = (pc_count <= OUT_COUNT_W'(OUT_DEPTH - 3));
  assign free_space = (free_count <= OUT_COUNT_W'(OUT_DEPTH - 3));
  assign check_req_space = (check_req_count <= OUT_COUNT_W'(OUT_DEPTH - 3));
  assign result_space = (result_count <= OUT_COUNT_W'(OUT_DEPTH - 3));
  assign grant_space = (grant_count <= CHECK_GRANT_W'(CHECK_GRANTS - 3));

  cel_seq_events u_events (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_gc_guard           (i_gc_guard),
      .i_active             (active),
      .i_dropped            (dropped),
      .i_drop_valid         (drop_valid),
      .i_drop_slot          (drop_slot),
      .o_take_drop          (take_drop),
      .i_pc_space           (pc_space),
      .i_free_space         (free_space),
      .i_check_req_space    (check_req_space),
      .i_result_space       (result_space),
      .i_grant_space        (grant_space),
      .i_rd_job_valid       (i_rd_job_valid),
      .o_rd_job_ready       (o_rd_job_ready),
      .i_rd_job_slot        (i_rd_job.slot),
      .i_rd_job_channel     (i_rd_job.channel),
      .i_drop_release       (i_drop_release),
      .i_drop_release_slot  (i_drop_release_slot),
      .i_port_done_valid    (i_port_done_valid),
      .i_port_done_ready    (i_port_done_ready),
      .i_bind_valid         (i_bind_valid),
      .o_bind_ready         (o_bind_ready),
      .i_bind               (i_bind),
      .i_plane_valid        (i_plane_valid),
      .o_plane_ready        (o_plane_ready),
      .i_plane              (i_plane),
      .i_pc_result_valid    (i_pc_result_valid),
      .o_pc_result_ready    (o_pc_result_ready),
      .i_pc_result          (i_pc_result),
      .i_t1_result_valid    (i_t1_result_valid),
      .o_t1_result_ready    (o_t1_result_ready),
      .i_t1_result          (i_t1_result),
      .i_oc_result_valid    (i_oc_result_valid),
      .o_oc_result_ready    (o_oc_result_ready),
      .i_oc_result          (i_oc_result),
      .i_t2_result_valid    (i_t2_result_valid),
      .o_t2_result_ready    (o_t2_result_ready),
      .i_t2_result          (i_t2_result),
      .i_t2_held_frame      (t2_held_frame),
      .i_t2_available       (t2_available),
      .o_t2_reserve         (t2_reserve),
      .i_grant_valid        (grant_valid),
      .i_grant_entry        (grant_entry),
      .i_grant_reserve      (grant_reserve),
      .i_grant_slot         (grant_slot),
      .o_grant_take         (grant_take),
      .i_engine_available   (engine_available),
      .i_engine_idle        (engine_idle),
      .i_loaded_valid       (loaded_valid),
      .i_loaded_frame       (loaded_frame),
      .i_loaded_ecc         (loaded_ecc),
      .o_engine_reserve     (engine_reserve),
      .i_out_valid          (out_valid_r),
      .i_pending_push       (step_pending_push),
      .i_pending_pop        (step_pending_pop),
      .i_decode_push        (step_decode_push),
      .i_decode_gc          (step_decode_gc),
      .i_decode_retry       (step_decode_retry),
      .i_decode_entry       (step_decode_entry),
      .i_t2_wait_push       (step_t2_wait_push),
      .i_recovery_issue_push(step_recovery_issue_push),
      .i_ctx_channel        (ctx.channel),
      .o_read               (read_slot),
      .o_read_slot          (read_addr),
      .o_event              (event_r),
      .o_pending_corrected  (pending_corrected),
      .o_pending_failed     (pending_failed),
      .o_pending_channel    (pending_channel)
  );

  // table
  assign job_ctx.gc = i_rd_job.gc;
  assign job_ctx.code = i_rd_job.code;
  assign job_ctx.channel = i_rd_job.channel;
  assign job_ctx.die = i_rd_job.die;
  assign job_ctx.page = i_rd_job.page;
  assign job_ctx.meta_len = i_rd_job.meta_len;
  assign job_ctx.data_addr = i_rd_job.data_addr;
  assign job_ctx.meta_addr = i_rd_job.meta_addr;
  assign job_ctx.soft_addr = i_rd_job.soft_addr;

  // The words of the three tables are corrected in the cycle after the read and registered, so
  // the step sees them a cycle later and the correction and the step are not on one path. The
  // context is written when the job is taken, so the next event reads it back.
  cel_sram_secded_1r1w #(
      .WIDTH  ($bits(cel_seq_ctx_t)),
      .DEPTH  (JOB_SLOTS),
      .OUT_REG(1'b1)
  ) u_ctx_ram (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_we           (o_rd_job_ready),
      .i_waddr        (i_rd_job.slot),
      .i_wdata        (job_ctx),
      .i_re           (read_slot),
      .i_raddr        (read_addr),
      .o_rdata        (ctx_rdata),
      .o_corrected    (ctx_corrected),
      .o_uncorrectable(ctx_failed)
  );

  cel_sram_secded_1r1w #(
      .WIDTH  ($bits(cel_seq_state_t)),
      .DEPTH  (JOB_SLOTS),
      .OUT_REG(1'b1)
  ) u_state_ram (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_we           (step_state_write),
      .i_waddr        (event_r.slot),
      .i_wdata        (step_state),
      .i_re           (read_slot),
      .i_raddr        (read_addr),
      .o_rdata        (state_rdata),
      .o_corrected    (state_corrected),
      .o_uncorrectable(state_failed)
  );

  // what each frame holds, written with the state; the channel comes from the context
  always_comb begin
    hold_wdata.channel   = (event_r.kind == EV_JOB) ? event_r.channel : ctx.channel;
    hold_wdata.retries   = step_state.retries;
    hold_wdata.first_out = step_state.first_out;
    for (int unsigned f = 0; f < FRAMES_PER_SECTOR; f++) begin
      hold_wdata.frame[f] = step_state.frame[f].hold;
    end
  end

  cel_sram_secded_1r1w #(
      .WIDTH  ($bits(cel_seq_hold_t)),
      .DEPTH  (JOB_SLOTS),
      .OUT_REG(1'b1)
  ) u_hold_ram (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_we           (step_state_write),
      .i_waddr        (event_r.slot),
      .i_wdata        (hold_wdata),
      .i_re           (read_slot),
      .i_raddr        (read_addr),
      .o_rdata        (hold_rdata),
      .o_corrected    (hold_corrected),
      .o_uncorrectable(hold_failed)
  );

  // The rams miss the writes of the two events just before, the later of which wins. A state word
  // that cannot be corrected takes its held fields from the hold table, and a context word its
  // channel, so that the job can still be stopped and its slots given back.
  always_comb begin
    for (int unsigned b = 0; b < BYPASS_DEPTH; b++) begin
      bypass_match[b] = bypass_valid_r[b] && (bypass_slot_r[b] == event_r.slot);
    end
    bypass_state   = bypass_state_r[1];
    bypass_channel = bypass_channel_r[1];
    if (bypass_match[0]) begin
      bypass_state   = bypass_state_r[0];
      bypass_channel = bypass_channel_r[0];
    end
  end

  assign bypass_hit = (bypass_match != '0);

  always_comb begin
    state_in = state_rdata;
    if (bypass_hit) begin
      state_in = bypass_state;
    end else if (state_failed) begin
      state_in.retries   = hold_rdata.retries;
      state_in.first_out = hold_rdata.first_out;
      for (int unsigned f = 0; f < FRAMES_PER_SECTOR; f++) begin
        state_in.frame[f].hold = hold_rdata.frame[f];
      end
    end
    ctx = ctx_rdata;
    if (ctx_failed) begin
      ctx.channel = bypass_hit ? bypass_channel : hold_rdata.channel;
    end
  end

  // A job whose word of any table cannot be corrected, or whose pending read was rebuilt after
  // its entry could not be, ends ECC_ERROR. It is stopped as by a drop from this event on.
  assign event_of_job = (event_r.kind != EV_NONE) && (event_r.kind != EV_JOB) &&
      active[event_r.slot];
  assign table_failed = ctx_failed || state_failed || hold_failed;
  assign ecc_kill = event_of_job && (table_failed || ((event_r.kind == EV_ISSUE) && event_r.lost));
  assign step_dropped = dropped[event_r.slot] || ecc_kill;
  assign step_ecc_failed = ecc_failed[event_r.slot] || ecc_kill;

  cel_seq_step u_step (
      .i_event              (event_r),
      .i_state              (state_in),
      .i_ctx                (ctx),
      .i_active             (active[event_r.slot]),
      .i_dropped            (step_dropped),
      .i_ecc_failed         (step_ecc_failed),
      .i_dims               (i_code_dims[ctx.code]),
      .i_rl_offset          (i_rl_offset[ctx.channel][ctx.die]),
      .i_rl_epoch           (i_rl_epoch[ctx.channel][ctx.die]),
      .i_out_valid          (out_valid_r[ctx.channel]),
      .i_out_slot           (out_req_r[ctx.channel].slot),
      .i_out_frame          (out_req_r[ctx.channel].page.frame),
      .i_out_taken          (out_taken[ctx.channel]),
      .i_ladder             (i_ladder[5:0]),
      .i_retry_table        (i_retry_table),
      .i_wait_limit         (i_t2_wait_limit),
      .i_skip_held          (skip_held),
      .o_state_write        (step_state_write),
      .o_state              (step_state),
      .o_active_set         (step_active_set),
      .o_complete           (step_complete),
      .o_result             (step_result),
      .o_pending_push       (step_pending_push),
      .o_pending_pop        (step_pending_pop),
      .o_req_write          (step_req_write),
      .o_req                (step_req),
      .o_req_target         (step_req_target),
      .o_req_withdraw       (step_req_withdraw),
      .o_pc_push            (step_pc_push),
      .o_pc_job             (step_pc_job),
      .o_free_push          (step_free_push),
      .o_free_slot          (step_free_slot),
      .o_check_req_push     (step_check_req_push),
      .o_check_req          (step_check_req),
      .o_grant_push         (step_grant_push),
      .o_grant              (step_grant),
      .o_decode_push        (step_decode_push),
      .o_decode_gc          (step_decode_gc),
      .o_decode_retry       (step_decode_retry),
      .o_decode_entry       (step_decode_entry),
      .o_t2_wait_push       (step_t2_wait_push),
      .o_recovery_issue_push(step_recovery_issue_push),
      .o_slot_wait_push     (step_slot_wait_push),
      .o_recovery_free      (step_recovery_free),
      .o_recovery_free_slot (step_recovery_free_slot),
      .o_skip_hold          (step_skip_hold),
      .o_skip_unhold        (step_skip_unhold),
      .o_t2_dispatch        (step_t2_dispatch),
      .o_t2_dump            (step_t2_dump),
      .o_t2_cancel          (step_t2_cancel),
      .o_t2_req             (step_t2_req),
      .o_t2_job             (step_t2_job),
      .o_t2_stop            (step_t2_stop),
      .o_read_end           (step_read_end),
      .o_dispatch           (step_dispatch),
      .o_dispatch_cancel    (step_dispatch_cancel),
      .o_t1_req             (step_t1_req),
      .o_t1_job             (step_t1_job),
      .o_chan_drop          (step_chan_drop),
      .o_t1_stop            (step_t1_stop),
      .o_oc_drop            (step_oc_drop),
      .o_unexpected         (step_unexpected),
      .o_trk_read_valid     (step_trk_read_valid),
      .o_trk_read           (step_trk_read),
      .o_trk_success_valid  (step_trk_success_valid),
      .o_trk_success        (step_trk_success),
      .o_log_valid          (step_log_valid),
      .o_log_event          (step_log_event)
  );


  cel_seq_chan_req u_chan_req (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_write           (step_req_write),
      .i_write_channel   (event_r.channel),
      .i_write_req       (step_req),
      .i_write_target    (step_req_target),
      .i_withdraw        (step_req_withdraw),
      .i_withdraw_channel(ctx.channel),
      .o_held            (out_valid_r),
      .o_taken           (out_taken),
      .o_req_valid       (o_req_valid),
      .i_req_ready       (i_req_ready),
      .o_req             (out_req_r),
      .o_req_target      (o_req_target)
  );

  assign o_req = out_req_r;

  // output queues
  cel_fifo #(
      .WIDTH($bits(cel_pc_job_t)),
      .DEPTH(OUT_DEPTH)
  ) u_pc_jobs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(step_pc_push),
      .o_ready(pc_in_ready),
      .i_data (step_pc_job),
      .o_valid(o_pc_job_valid),
      .i_ready(i_pc_job_ready),
      .o_data (o_pc_job),
      .o_count(pc_count)
  );

  cel_fifo #(
      .WIDTH(FB_HARD_SLOT_W),
      .DEPTH(OUT_DEPTH)
  ) u_frees (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(step_free_push),
      .o_ready(free_in_ready),
      .i_data (step_free_slot),
      .o_valid(o_free_valid),
      .i_ready(i_free_ready),
      .o_data (o_free_slot),
      .o_count(free_count)
  );

  cel_fifo #(
      .WIDTH($bits(cel_fb_rd_req_t)),
      .DEPTH(OUT_DEPTH)
  ) u_check_reqs (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(step_check_req_push),
      .o_ready(check_req_in_ready),
      .i_data (step_check_req),
      .o_valid(o_fb_check_req_valid),
      .i_ready(i_fb_check_req_ready),
      .o_data (o_fb_check_req),
      .o_count(check_req_count)
  );

  cel_fifo #(
      .WIDTH($bits(cel_seq_result_t)),
      .DEPTH(OUT_DEPTH)
  ) u_results (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(step_complete),
      .o_ready(result_in_ready),
      .i_data (step_result),
      .o_valid(o_rd_result_valid),
      .i_ready(i_rd_result_ready),
      .o_data (result_head),
      .o_count(result_count)
  );

  assign o_rd_result_tier = result_head.tier;

  // frame counts of the sector
  always_comb begin
    o_rd_result.slot = result_head.slot;
    o_rd_result.status = result_head.status;
    o_rd_result.poison = result_head.poison;
    o_rd_result.miscorrection = result_head.miscorrection;
    o_rd_result.refresh_hint = 1'b0;
    o_rd_result.rung = 8'(result_head.rung);
    o_rd_result.iterations = '0;
    o_rd_result.corrected_0to1 = '0;
    o_rd_result.corrected_1to0 = '0;
    for (int unsigned f = 0; f < FRAMES_PER_SECTOR; f++) begin
      if (result_head.passes[f] > o_rd_result.iterations) begin
        o_rd_result.iterations = result_head.passes[f];
      end
      o_rd_result.corrected_0to1 = o_rd_result.corrected_0to1 + result_head.corrected_0to1[f];
      o_rd_result.corrected_1to0 = o_rd_result.corrected_1to0 + result_head.corrected_1to0[f];
    end
  end

  // engines
  for (genvar e = 0; e < NUM_T1; e++) begin : g_engine
    assign engine_cancel[e]   = step_dispatch_cancel && (event_r.engine == ENGINE_W'(e));
    assign engine_dispatch[e] = step_dispatch && (event_r.engine == ENGINE_W'(e));

    cel_seq_engine_port u_port (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_reserve     (engine_reserve[e]),
        .i_cancel      (engine_cancel[e]),
        .i_result_taken(o_t1_result_ready[e]),
        .o_available   (engine_available[e]),
        .o_idle        (engine_idle[e]),
        .i_dispatch    (engine_dispatch[e]),
        .i_dispatch_req(step_t1_req),
        .i_dispatch_job(step_t1_job),
        .o_loaded_valid(loaded_valid[e]),
        .o_loaded_frame(loaded_frame[e]),
        .o_loaded_ecc  (loaded_ecc[e]),
        .o_fb_req_valid(o_fb_t1_req_valid[e]),
        .i_fb_req_ready(i_fb_t1_req_ready[e]),
        .o_fb_req      (o_fb_t1_req[e]),
        .i_fb_valid    (i_fb_t1_valid[e]),
        .o_fb_ready    (o_fb_t1_ready[e]),
        .i_fb          (i_fb_t1[e]),
        .o_load_valid  (o_t1_load_valid[e]),
        .i_load_ready  (i_t1_load_ready[e]),
        .o_load_job    (o_t1_load_job[e]),
        .o_load_col    (o_t1_load_col[e]),
        .o_load_data   (o_t1_load_data[e]),
        .o_load_last   (o_t1_load_last[e])
    );

    assign o_t1_stop[e] = t1_stop_r[e];
    assign o_t1_stop_slot[e] = drop_out_slot_r;
  end

  // recovery slots and their queue
  assign slot_wait_entry.slot = event_r.slot;
  assign slot_wait_entry.frame = step_decode_entry.frame;
  assign slot_wait_entry.channel = ctx.channel;

  cel_seq_recovery u_recovery (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_in_flight    (i_ladder[11:8]),
      .i_share        (i_ladder[15:12]),
      .i_dropped      (dropped),
      .i_wait_push    (step_slot_wait_push),
      .i_wait_entry   (slot_wait_entry),
      .o_grant_valid  (grant_valid),
      .o_grant_entry  (grant_entry),
      .o_grant_reserve(grant_reserve),
      .o_grant_slot   (grant_slot),
      .i_grant_take   (grant_take),
      .i_free         (step_recovery_free),
      .i_free_slot    (step_recovery_free_slot),
      .i_free_channel (ctx.channel)
  );

  // tier 2
  assign t2_unload_end = i_t2_unload_valid && o_t2_unload_ready && i_t2_unload_last;

  cel_seq_t2_port u_t2_port (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_reserve       (t2_reserve),
      .i_cancel        (step_t2_cancel),
      .o_available     (t2_available),
      .i_dispatch      (step_t2_dispatch),
      .i_dispatch_req  (step_t2_req),
      .i_dispatch_job  (step_t2_job),
      .i_dispatch_frame(step_decode_entry.frame),
      .i_dispatch_dump (step_t2_dump),
      .o_held_frame    (t2_held_frame),
      .i_hold          (step_skip_hold),
      .i_unhold        (step_skip_unhold),
      .o_hold_count    (skip_held),
      .o_fb_req_valid  (o_fb_soft_req_valid),
      .i_fb_req_ready  (i_fb_soft_req_ready),
      .o_fb_req        (o_fb_soft_req),
      .i_fb_valid      (i_fb_soft_valid),
      .o_fb_ready      (o_fb_soft_ready),
      .i_fb            (i_fb_soft),
      .o_load_valid    (o_t2_load_valid),
      .i_load_ready    (i_t2_load_ready),
      .o_load_job      (o_t2_load_job),
      .o_load_word     (o_t2_load_word),
      .i_stop          (t2_stop_r),
      .o_stop          (o_t2_stop),
      .o_stop_slot     (o_t2_stop_slot),
      .o_dump_valid    (dump_valid),
      .i_dump_ready    (dump_ready),
      .o_dump          (dump_word),
      .i_result_taken  (o_t2_result_ready),
      .i_unload_end    (t2_unload_end)
  );

  cel_seq_check_mux u_check_mux (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_grant_valid    (step_grant_push),
      .i_grant          (step_grant),
      .o_grant_count    (grant_count),
      .i_fb_valid       (i_fb_check_valid),
      .o_fb_ready       (o_fb_check_ready),
      .i_fb             (i_fb_check),
      .i_unload_valid   (i_t1_unload_valid),
      .o_unload_ready   (o_t1_unload_ready),
      .i_unload_data    (i_t1_unload_data),
      .i_unload_last    (i_t1_unload_last),
      .i_unload_slot    (i_t1_unload_slot),
      .i_t2_unload_valid(i_t2_unload_valid),
      .o_t2_unload_ready(o_t2_unload_ready),
      .i_t2_unload_data (i_t2_unload_data),
      .i_t2_unload_last (i_t2_unload_last),
      .i_t2_unload_slot (i_t2_unload_slot),
      .i_t2_unload_ecc  (i_t2_unload_ecc_fail),
      .i_dump_valid     (dump_valid),
      .o_dump_ready     (dump_ready),
      .i_dump           (dump_word),
      .o_word_valid     (o_oc_word_valid),
      .i_word_ready     (i_oc_word_ready),
      .o_word           (o_oc_word),
      .o_job            (o_oc_job),
      .o_dump_job       (o_oc_dump_job),
      .o_dump           (o_oc_dump)
  );

  // tracker and log events, one cycle after their step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trk_read_valid_r    <= 1'b0;
      trk_success_valid_r <= 1'b0;
      log_valid_r         <= 1'b0;
      fb_owner_valid_r    <= 1'b0;
      t2_corrected_r      <= '0;
      t2_failed_r         <= '0;
    end else begin
      trk_read_valid_r    <= step_trk_read_valid && (event_r.kind != EV_NONE);
      trk_success_valid_r <= step_trk_success_valid && (event_r.kind != EV_NONE);
      log_valid_r         <= step_log_valid && (event_r.kind != EV_NONE);
      fb_owner_valid_r    <= (event_r.kind == EV_PLANE);
      t2_corrected_r      <= i_t2_ecc_corrected;
      t2_failed_r         <= i_t2_ecc_failed;
    end
  end

  always_ff @(posedge i_clk) begin
    trk_read_r    <= step_trk_read;
    trk_success_r <= step_trk_success;
    log_event_r   <= step_log_event;
    if (step_t2_dispatch) begin
      t2_context_r <= step_log_event;
    end
  end

  // A plane report names the frame that its frame-buffer slot holds until the slot is written
  // again. A report that finds no frame names a slot that nothing reads.
  always_ff @(posedge i_clk) begin
    fb_owner_r.buffer.recovery <= event_r.recovery;
    fb_owner_r.buffer.index <= event_r.recovery ? FB_SLOT_W'(event_r.recovery_slot) :
        FB_SLOT_W'(event_r.buffer);
    fb_owner_r.slot <= event_r.slot;
    fb_owner_r.frame <= step_log_event.entry.page.frame;
    fb_owner_r.rung <= step_log_event.entry.rung;
  end

  assign o_fb_owner_valid = fb_owner_valid_r;
  assign o_fb_owner = fb_owner_r;

  assign o_trk_read_valid = trk_read_valid_r;
  assign o_trk_read = trk_read_r;
  assign o_trk_success_valid = trk_success_valid_r;
  assign o_trk_success = trk_success_r;

  // Table events name the job whose event read the word, and an uncorrectable word is logged
  // once for its job. A pending-read event names only the channel of its queue.
  assign mem_corrected[SEQ_MEM_CONTEXT] = event_of_job && ctx_corrected;
  assign mem_corrected[SEQ_MEM_STATE] = event_of_job && state_corrected;
  assign mem_corrected[SEQ_MEM_HOLD] = event_of_job && hold_corrected;
  assign mem_corrected[SEQ_MEM_PENDING] = pending_corrected;
  assign mem_failed[SEQ_MEM_CONTEXT] = event_of_job && ctx_failed && !ecc_failed[event_r.slot];
  assign mem_failed[SEQ_MEM_STATE] = event_of_job && state_failed && !ecc_failed[event_r.slot];
  assign mem_failed[SEQ_MEM_HOLD] = event_of_job && hold_failed && !ecc_failed[event_r.slot];
  assign mem_failed[SEQ_MEM_PENDING] = pending_failed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_valid_r <= '0;
    end else begin
      mem_valid_r <= mem_corrected | mem_failed;
    end
  end

  // the job's rung, the highest of its frames
  always_comb begin
    mem_rung = '0;
    for (int unsigned f = 0; f < FRAMES_PER_SECTOR; f++) begin
      if (state_in.frame[f].hold.rung > mem_rung) begin
        mem_rung = state_in.frame[f].hold.rung;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    mem_failed_r     <= mem_failed;
    mem_rung_r       <= mem_rung;
    mem_slot_valid_r <= event_of_job;
    mem_slot_r       <= event_r.slot;
    mem_page_r       <= ctx_failed ? '0 : ctx.page;
    mem_channel_r    <= pending_channel;
  end

  // tier-2 memory reports name the frame that tier 2 holds
  always_comb begin
    o_log_valid[0] = log_valid_r;
    o_log_event[0] = log_event_r;
    for (int unsigned m = 0; m < T2_MEMORIES; m++) begin
      o_log_valid[1+m] = t2_corrected_r[m] || t2_failed_r[m];
      o_log_event[1+m] = t2_context_r;
      o_log_event[1+m].entry.kind = t2_failed_r[m] ? LOG_ECC_FAILED : LOG_ECC_CORRECTED;
      o_log_event[1+m].entry.detail = '0;
      o_log_event[1+m].entry.memory = LOG_MEM_T2_APP + LOG_MEMORY_W'(m);
      o_log_event[1+m].entry.tier = LOG_TIER_2;
    end
    for (int unsigned m = 0; m < SEQ_MEMORIES; m++) begin
      o_log_valid[1+T2_MEMORIES+m] = mem_valid_r[m];
      o_log_event[1+T2_MEMORIES+m] = '0;
      o_log_event[1+T2_MEMORIES+m].entry.kind = mem_failed_r[m] ? LOG_ECC_FAILED :
          LOG_ECC_CORRECTED;
      o_log_event[1+T2_MEMORIES+m].entry.tier = LOG_TIER_NONE;
      o_log_event[1+T2_MEMORIES+m].slot_valid = mem_slot_valid_r && (m != SEQ_MEM_PENDING);
      o_log_event[1+T2_MEMORIES+m].slot = mem_slot_r;
      o_log_event[1+T2_MEMORIES+m].entry.page = (m != SEQ_MEM_PENDING) ? mem_page_r : '0;
      o_log_event[1+T2_MEMORIES+m].entry.rung = (m != SEQ_MEM_PENDING) ? 8'(mem_rung_r) : '0;
    end
    o_log_event[1+T2_MEMORIES+SEQ_MEM_CONTEXT].entry.memory = LOG_MEM_SEQ_CONTEXT;
    o_log_event[1+T2_MEMORIES+SEQ_MEM_STATE].entry.memory = LOG_MEM_SEQ_STATE;
    o_log_event[1+T2_MEMORIES+SEQ_MEM_HOLD].entry.memory = LOG_MEM_SEQ_HOLD;
    o_log_event[1+T2_MEMORIES+SEQ_MEM_PENDING].entry.memory = LOG_MEM_SEQ_PENDING +
        LOG_MEMORY_W'(mem_channel_r);
  end

  // drop pulses to the channel ports, engines and checker
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    assign o_chan_drop[c] = chan_drop_r[c];
    assign o_chan_drop_slot[c] = drop_out_slot_r;
  end

  assign o_oc_drop = oc_drop_r;
  assign o_oc_drop_slot = drop_out_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bypass_valid_r <= '0;
      chan_drop_r    <= '0;
      t1_stop_r      <= '0;
      t2_stop_r      <= 1'b0;
      oc_drop_r      <= 1'b0;
    end else begin
      bypass_valid_r <= {bypass_valid_r[0], step_state_write};
      chan_drop_r    <= step_chan_drop ? (NUM_CHANNELS'(1) << ctx.channel) : '0;
      t1_stop_r      <= step_t1_stop;
      t2_stop_r      <= step_t2_stop;
      oc_drop_r      <= step_oc_drop;
    end
  end

  // datapath registers
  always_ff @(posedge i_clk) begin
    bypass_slot_r <= '{event_r.slot, bypass_slot_r[0]};
    bypass_state_r <= '{step_state, bypass_state_r[0]};
    bypass_channel_r <= '{hold_wdata.channel, bypass_channel_r[0]};
    drop_out_slot_r <= event_r.slot;
  end

  // frames in each ladder state, for the bounds below
  logic [STATE_COUNT_W-1:0] state_count_r  [NUM_FSTATES];
  logic [STATE_COUNT_W-1:0] state_count_nxt[NUM_FSTATES];
  logic                     counted;
  logic [   HARD_SLOTS-1:0] hard_owned_r;
  logic [   HARD_SLOTS-1:0] hard_take;
  logic [   HARD_SLOTS-1:0] hard_give;

  assign counted = step_state_write && (active[event_r.slot] || (event_r.kind == EV_JOB));

  always_comb begin
    state_count_nxt = state_count_r;
    if (counted) begin
      for (int unsigned f = 0; f < FRAMES_PER_SECTOR; f++) begin
        if (event_r.kind != EV_JOB) begin
          state_count_nxt[state_in.frame[f].hold.state] =
              state_count_nxt[state_in.frame[f].hold.state] - 1'b1;
        end
        if (!step_complete) begin
          state_count_nxt[step_state.frame[f].hold.state] =
              state_count_nxt[step_state.frame[f].hold.state] + 1'b1;
        end
      end
    end
  end

  // hard-read slots the sequencer owns: taken from a plane report, given back once
  always_comb begin
    hard_take = '0;
    hard_give = '0;
    if ((event_r.kind == EV_PLANE) && event_r.plane_held && !event_r.recovery) begin
      hard_take[event_r.buffer] = 1'b1;
    end
    if (step_free_push) begin
      hard_give[step_free_slot] = 1'b1;
    end
    if (step_check_req_push && !step_check_req.buffer.recovery) begin
      hard_give[step_check_req.buffer.index[FB_HARD_SLOT_W-1:0]] = 1'b1;
    end
    if (step_dispatch && !step_t1_req.buffer.recovery) begin
      hard_give[step_t1_req.buffer.index[FB_HARD_SLOT_W-1:0]] = 1'b1;
    end
    if (step_t2_dispatch && !step_t2_req.buffer.recovery) begin
      hard_give[step_t2_req.buffer.index[FB_HARD_SLOT_W-1:0]] = 1'b1;
    end
  end

  // reads of each slot held by the channel ports: taken by a port, ended by a report or release
  localparam int unsigned PORT_READS_W = $clog2(FRAMES_PER_SECTOR + 1);

  logic [JOB_SLOTS-1:0][PORT_READS_W-1:0] port_reads_r;
  logic [JOB_SLOTS-1:0][PORT_READS_W-1:0] port_reads_nxt;
  logic                                   port_read_end;

  assign port_read_end = step_read_end;

  always_comb begin
    port_reads_nxt = port_reads_r;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (out_taken[c]) begin
        port_reads_nxt[out_req_r[c].slot] = port_reads_nxt[out_req_r[c].slot] + 1'b1;
      end
    end
    if (port_read_end) begin
      port_reads_nxt[event_r.slot] = port_reads_nxt[event_r.slot] - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_count_r <= '{default: '0};
      hard_owned_r  <= '0;
      port_reads_r  <= '0;
    end else begin
      state_count_r <= state_count_nxt;
      hard_owned_r  <= (hard_owned_r | hard_take) & ~hard_give;
      port_reads_r  <= port_reads_nxt;
    end
  end

  // one fault at a time: a word of the job's tables is always readable from the other table
  a_table_backup :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_of_job |-> !(hold_failed && !bypass_hit && (ctx_failed || state_failed)));

  a_lost_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (event_r.kind == EV_ISSUE) && event_r.lost |-> active[event_r.slot]);

  a_expected_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_r.kind != EV_NONE |-> !step_unexpected);

  a_hard_take_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (hard_take & hard_owned_r) == '0);

  a_hard_give_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (hard_give & ~(hard_owned_r | hard_take)) == '0);

  a_hard_give_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(hard_give));

  a_slots_held_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(state_count_r[FS_PRECHECK]) + 32'(state_count_r[FS_DECODE_WAIT]) +
      32'(state_count_r[FS_T2_WAIT]) <= HARD_SLOTS + RECOVERY_SLOTS);

  a_decode_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(state_count_r[FS_DECODE]) <= ENGINE_FRAMES * NUM_T1 && state_count_r[FS_T2] <= 1);

  // the ladder bound: no frame past rung R + 2, no decode past the cap of its tier
  for (genvar f = 0; f < FRAMES_PER_SECTOR; f++) begin : g_rung_bound
    a_rung_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        step_state_write |-> 32'(step_state.frame[f].hold.rung) <= 32'(step_state.retries) + 2);
  end

  a_t1_passes_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (event_r.kind == EV_DECODED) && !event_r.stopped |-> event_r.passes <= i_t1_iter_cap);

  a_t2_iterations_cap :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (event_r.kind == EV_T2_DECODED) && !event_r.stopped |-> event_r.passes <= i_t2_iter_limit);

  a_one_recovery_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_recovery_free |-> event_r.kind != EV_JOB);

  a_check_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(state_count_r[FS_CHECK]) <= CHECK_GRANTS + OC_FRAMES);

  a_done_transient :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_count_r[FS_DONE] <=
      STATE_COUNT_W'($countones(
      active
  ) * FRAMES_PER_SECTOR));


  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!step_pc_push || pc_in_ready) && (!step_free_push || free_in_ready) &&
      (!step_check_req_push || check_req_in_ready) && (!step_complete || result_in_ready));

  // every report and release ends a read that a port holds, at most one read per frame is held,
  // and a job is reported only once no port holds any of its reads
  a_port_read_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      port_read_end |-> port_reads_r[event_r.slot] != '0);

  a_result_no_port_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_complete |-> port_reads_nxt[event_r.slot] == '0);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_port_reads
    a_port_read_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_taken[c] |-> 32'(port_reads_r[out_req_r[c].slot]) < FRAMES_PER_SECTOR);

    a_port_read_of_job :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        out_taken[c] |-> active[out_req_r[c].slot]);
  end

endmodule
