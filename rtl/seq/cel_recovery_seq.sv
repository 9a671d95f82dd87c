module cel_recovery_seq
  import cel_pkg::*;
  import cel_oc_pkg::*;
  import cel_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic           [OFFSET_W-1:0] i_rl_offset[NUM_CHANNELS][DIES_PER_CHANNEL],
    input logic           [         7:0] i_gc_guard,
    input cel_code_dims_t                i_code_dims[   NUM_CODES],

    input  logic                       i_rd_job_valid,
    output logic                       o_rd_job_ready,
    input  cel_read_job_t              i_rd_job,
    input  logic                       i_rd_drop,
    input  logic          [SLOT_W-1:0] i_rd_drop_slot,
    output logic                       o_rd_result_valid,
    input  logic                       i_rd_result_ready,
    output cel_result_t                o_rd_result,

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

    output logic                        o_oc_word_valid,
    input  logic                        i_oc_word_ready,
    output cel_oc_word_t                o_oc_word,
    output cel_oc_job_t                 o_oc_job,
    output logic                        o_oc_drop,
    output logic           [SLOT_W-1:0] o_oc_drop_slot,
    input  logic                        i_oc_result_valid,
    output logic                        o_oc_result_ready,
    input  cel_oc_result_t              i_oc_result
);

  localparam int unsigned PENDING_COUNT_W = $clog2(PENDING_DEPTH + 1);
  localparam int unsigned RELEASE_COUNT_W = $clog2(RELEASE_DEPTH + 1);
  localparam int unsigned DECODE_COUNT_W = $clog2(DECODE_DEPTH + 1);
  localparam int unsigned STATE_COUNT_W = $clog2(JOB_SLOTS * FRAMES_PER_SECTOR + 1);
  localparam int unsigned DROP_GROUP_W = $clog2(DROP_GROUP);
  localparam int unsigned DROP_GROUPS_W = (DROP_GROUPS > 1) ? $clog2(DROP_GROUPS) : 1;

  // slot flags
  logic               [      JOB_SLOTS-1:0]              active_r;
  logic               [      JOB_SLOTS-1:0]              active_nxt;
  logic               [      JOB_SLOTS-1:0]              dropped_r;
  logic               [      JOB_SLOTS-1:0]              dropped_nxt;
  logic               [      JOB_SLOTS-1:0]              drop_pend_r;
  logic               [      JOB_SLOTS-1:0]              drop_pend_nxt;
  logic                                                  drop_meets_job;

  // event sources
  logic                                                  drop_valid;
  logic               [         SLOT_W-1:0]              drop_slot;
  logic               [    DROP_GROUPS-1:0]              drop_group_any;
  logic               [  DROP_GROUPS_W-1:0]              drop_group;
  logic               [     DROP_GROUP-1:0]              drop_group_bits;
  logic               [   DROP_GROUP_W-1:0]              drop_bit;
  logic                                                  take_drop;

  logic               [   NUM_CHANNELS-1:0][STAMP_W-1:0] sent_count_r;
  logic               [   NUM_CHANNELS-1:0][STAMP_W-1:0] sent_count_nxt;
  logic               [   NUM_CHANNELS-1:0][STAMP_W-1:0] taken_count_r;
  logic               [   NUM_CHANNELS-1:0][STAMP_W-1:0] taken_count_nxt;
  logic               [   NUM_CHANNELS-1:0]              report_waiting;
  logic               [         CHAN_W-1:0]              plane_channel;
  logic               [   NUM_CHANNELS-1:0]              release_valid;
  logic               [   NUM_CHANNELS-1:0]              release_in_ready;
  logic               [   NUM_CHANNELS-1:0]              release_ok;
  logic               [   NUM_CHANNELS-1:0]              release_take;
  cel_seq_release_t                                      release_in           [NUM_CHANNELS];
  cel_seq_release_t                                      release_head         [NUM_CHANNELS];
  logic               [RELEASE_COUNT_W-1:0]              release_count        [NUM_CHANNELS];

  logic               [   NUM_CHANNELS-1:0]              pending_valid;
  logic               [   NUM_CHANNELS-1:0]              pending_in_ready;
  logic               [   NUM_CHANNELS-1:0]              pending_push;
  logic               [   NUM_CHANNELS-1:0]              pending_pop;
  logic               [         SLOT_W-1:0]              pending_head         [NUM_CHANNELS];
  logic               [PENDING_COUNT_W-1:0]              pending_count        [NUM_CHANNELS];
  logic               [   NUM_CHANNELS-1:0]              issue_ok;

  logic                                                  host_valid;
  logic                                                  gc_valid;
  logic                                                  host_pop;
  logic                                                  gc_pop;
  logic                                                  host_push;
  logic                                                  gc_push;
  logic                                                  host_in_ready;
  logic                                                  gc_in_ready;
  cel_seq_frame_ref_t                                    host_head;
  cel_seq_frame_ref_t                                    gc_head;
  logic               [ DECODE_COUNT_W-1:0]              host_count;
  logic               [ DECODE_COUNT_W-1:0]              gc_count;
  logic               [                7:0]              host_run_r;
  logic               [                7:0]              host_run_nxt;
  logic               [                7:0]              host_run_max;
  logic                                                  gc_turn;
  cel_seq_frame_ref_t                                    dispatch_head;
  logic                                                  dispatch_ok;
  logic                                                  engine_any;
  logic               [       ENGINE_W-1:0]              engine_pick;

  logic               [         NUM_T1-1:0]              engine_available;
  logic               [         NUM_T1-1:0]              engine_idle;
  logic               [         NUM_T1-1:0]              engine_reserve;
  logic               [         NUM_T1-1:0]              engine_cancel;
  logic               [         NUM_T1-1:0]              engine_dispatch;
  logic               [         NUM_T1-1:0]              loaded_valid;
  logic               [         NUM_T1-1:0]              loaded_frame;
  logic               [         NUM_T1-1:0]              loaded_ecc;

  // output queues
  logic                                                  pc_in_ready;
  logic                                                  free_in_ready;
  logic                                                  check_req_in_ready;
  logic                                                  result_in_ready;
  logic               [    OUT_COUNT_W-1:0]              pc_count;
  logic               [    OUT_COUNT_W-1:0]              free_count;
  logic               [    OUT_COUNT_W-1:0]              check_req_count;
  logic               [    OUT_COUNT_W-1:0]              result_count;
  logic               [  CHECK_GRANT_W-1:0]              grant_count;
  logic                                                  pc_space;
  logic                                                  free_space;
  logic                                                  check_req_space;
  logic                                                  result_space;
  logic                                                  grant_space;
  cel_seq_result_t                                       result_head;

  // channel request registers
  logic               [   NUM_CHANNELS-1:0]              out_valid_r;
  logic               [   NUM_CHANNELS-1:0]              out_valid_nxt;
  cel_chan_req_t      [   NUM_CHANNELS-1:0]              out_req_r;
  cel_chan_req_t      [   NUM_CHANNELS-1:0]              out_req_nxt;
  logic               [   NUM_CHANNELS-1:0]              out_taken;

  // pipeline
  cel_seq_event_t                                        event_nxt;
  cel_seq_event_t                                        event_r;
  cel_seq_event_t                                        event_data_r;
  cel_seq_event_e                                        event_kind_r;
  logic                                                  read_slot;
  logic               [         SLOT_W-1:0]              read_addr;
  cel_seq_ctx_t                                          job_ctx;
  cel_seq_ctx_t                                          ctx;
  cel_seq_state_t                                        state_rdata;
  cel_seq_state_t                                        state_in;
  logic                                                  bypass_valid_r;
  logic               [         SLOT_W-1:0]              bypass_slot_r;
  cel_seq_state_t                                        bypass_state_r;
  logic               [         CHAN_W-1:0]              step_channel;

  // step outputs
  logic                                                  step_state_write;
  cel_seq_state_t                                        step_state;
  logic                                                  step_active_set;
  logic                                                  step_complete;
  cel_seq_result_t                                       step_result;
  logic                                                  step_pending_push;
  logic                                                  step_pending_pop;
  logic                                                  step_req_write;
  cel_chan_req_t                                         step_req;
  logic                                                  step_req_withdraw;
  logic                                                  step_pc_push;
  cel_pc_job_t                                           step_pc_job;
  logic                                                  step_free_push;
  logic               [ FB_HARD_SLOT_W-1:0]              step_free_slot;
  logic                                                  step_check_req_push;
  cel_fb_rd_req_t                                        step_check_req;
  logic                                                  step_grant_push;
  cel_seq_grant_t                                        step_grant;
  logic                                                  step_decode_push;
  logic                                                  step_decode_gc;
  cel_seq_frame_ref_t                                    step_decode_entry;
  logic                                                  step_dispatch;
  logic                                                  step_dispatch_cancel;
  cel_fb_rd_req_t                                        step_t1_req;
  cel_t1_job_t                                           step_t1_job;
  logic                                                  step_chan_drop;
  logic               [         NUM_T1-1:0]              step_t1_stop;
  logic                                                  step_oc_drop;
  logic                                                  step_unexpected;

  // drop pulses
  logic                                                  unused_fields;
  logic               [   NUM_CHANNELS-1:0]              chan_drop_r;
  logic               [         SLOT_W-1:0]              drop_out_slot_r;
  logic               [         NUM_T1-1:0]              t1_stop_r;
  logic                                                  oc_drop_r;

  // slot flags
  assign drop_meets_job = active_r[i_rd_drop_slot] ||
      ((event_r.kind == EV_JOB) && (event_r.slot == i_rd_drop_slot)) ||
      (o_rd_job_ready && (i_rd_job.slot == i_rd_drop_slot));

  always_comb begin
    active_nxt = active_r;
    dropped_nxt = dropped_r;
    drop_pend_nxt = drop_pend_r;
    if (i_rd_drop && drop_meets_job) begin
      dropped_nxt[i_rd_drop_slot]   = 1'b1;
      drop_pend_nxt[i_rd_drop_slot] = 1'b1;
    end
    if (take_drop) begin
      drop_pend_nxt[drop_slot] = 1'b0;
    end
    if (step_active_set) begin
      active_nxt[event_r.slot] = 1'b1;
    end
    if (step_complete) begin
      active_nxt[event_r.slot] = 1'b0;
      dropped_nxt[event_r.slot] = 1'b0;
      drop_pend_nxt[event_r.slot] = 1'b0;
    end
  end

  // lowest slot with a drop to act on
  always_comb begin
    for (int unsigned g = 0; g < DROP_GROUPS; g++) begin
      drop_group_any[g] = |drop_pend_r[g*DROP_GROUP+:DROP_GROUP];
    end
    drop_group = '0;
    for (int g = DROP_GROUPS - 1; g >= 0; g--) begin
      if (drop_group_any[g]) begin
        drop_group = DROP_GROUPS_W'(g);
      end
    end
    drop_group_bits = drop_pend_r[drop_group*DROP_GROUP+:DROP_GROUP];
    drop_bit = '0;
    for (int b = DROP_GROUP - 1; b >= 0; b--) begin
      if (drop_group_bits[b]) begin
        drop_bit = DROP_GROUP_W'(b);
      end
    end
    drop_valid = |drop_group_any;
    drop_slot  = SLOT_W'({drop_group, drop_bit});
  end

  // Reports of one channel reach the table in port order, but the frame buffer interleaves the
  // channels, so reports are counted per channel: as they leave each port and as the table takes
  // them. A release waits until every report that left its port before it has been taken.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      sent_count_nxt[c] = sent_count_r[c] + STAMP_W'(i_port_done_valid[c] && i_port_done_ready[c]);
      report_waiting[c] = (sent_count_r[c] != taken_count_r[c]);
    end

    // a report of an idle slot can only be charged to a channel that has one waiting
    plane_channel = ctx.channel;
    if (!active_r[event_r.slot]) begin
      plane_channel = '0;
      for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
        if (report_waiting[c]) begin
          plane_channel = CHAN_W'(c);
        end
      end
    end

    taken_count_nxt = taken_count_r;
    if (event_r.kind == EV_PLANE) begin
      taken_count_nxt[plane_channel] = taken_count_r[plane_channel] + 1'b1;
    end
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    logic [STAMP_W-1:0] waited;
    logic               unused_counts;

    assign unused_counts = ^{release_count[c], pending_count[c]};

    assign release_in[c].slot = i_drop_release_slot[c];
    assign release_in[c].stamp = sent_count_nxt[c];

    cel_fifo #(
        .WIDTH($bits(cel_seq_release_t)),
        .DEPTH(RELEASE_DEPTH)
    ) u_release (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_drop_release[c]),
        .o_ready(release_in_ready[c]),
        .i_data (release_in[c]),
        .o_valid(release_valid[c]),
        .i_ready(release_take[c]),
        .o_data (release_head[c]),
        .o_count(release_count[c])
    );

    assign waited = taken_count_r[c] - release_head[c].stamp;
    assign release_ok[c] = release_valid[c] && !waited[STAMP_W-1];

    // jobs waiting to issue their read on this channel
    cel_fifo #(
        .WIDTH        (SLOT_W),
        .DEPTH        (PENDING_DEPTH),
        .FLOP_MAX_BITS(PENDING_FLOP_MAX_BITS)
    ) u_pending (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(pending_push[c]),
        .o_ready(pending_in_ready[c]),
        .i_data (event_r.slot),
        .o_valid(pending_valid[c]),
        .i_ready(pending_pop[c]),
        .o_data (pending_head[c]),
        .o_count(pending_count[c])
    );

    assign pending_push[c] = step_pending_push && (step_channel == CHAN_W'(c));
    assign pending_pop[c] = step_pending_pop && (event_r.channel == CHAN_W'(c));

    // one issue at a time per channel; a dropped job does not need the request register
    assign issue_ok[c] = pending_valid[c] &&
        !((event_r.kind == EV_ISSUE) && (event_r.channel == CHAN_W'(c))) &&
        (!out_valid_r[c] || dropped_r[pending_head[c]]);

    assign out_taken[c] = o_req_valid[c] && i_req_ready[c];
    assign o_req_valid[c] = i_rst_n && out_valid_r[c];
    assign o_req[c] = out_req_r[c];
    assign o_req_target[c] = '0;
    assign o_chan_drop[c] = i_rst_n && chan_drop_r[c];
    assign o_chan_drop_slot[c] = drop_out_slot_r;

    // a request leaves only on its handshake, or when its job is dropped
    a_request_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_req_valid[c] && !i_req_ready[c] && !(step_req_withdraw && (ctx.channel == CHAN_W'(c)))
        |=> o_req_valid[c] && $stable(
        o_req[c]
    ));
  end

  // frames waiting for an engine, host and gc
  cel_fifo #(
      .WIDTH($bits(cel_seq_frame_ref_t)),
      .DEPTH(DECODE_DEPTH)
  ) u_host (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(host_push),
      .o_ready(host_in_ready),
      .i_data (step_decode_entry),
      .o_valid(host_valid),
      .i_ready(host_pop),
      .o_data (host_head),
      .o_count(host_count)
  );

  cel_fifo #(
      .WIDTH($bits(cel_seq_frame_ref_t)),
      .DEPTH(DECODE_DEPTH)
  ) u_gc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(gc_push),
      .o_ready(gc_in_ready),
      .i_data (step_decode_entry),
      .o_valid(gc_valid),
      .i_ready(gc_pop),
      .o_data (gc_head),
      .o_count(gc_count)
  );

  assign host_push = step_decode_push && !step_decode_gc;
  assign gc_push = step_decode_push && step_decode_gc;

  // host first, at most max(GC_GUARD, 1) host decodes in a row while gc waits
  assign host_run_max = (i_gc_guard == '0) ? 8'd1 : i_gc_guard;
  assign gc_turn = gc_valid && (!host_valid || (host_run_r >= host_run_max));
  assign dispatch_head = gc_turn ? gc_head : host_head;

  // an idle engine first, then one that can load while it decodes
  always_comb begin
    engine_pick = '0;
    engine_any  = 1'b0;
    for (int e = NUM_T1 - 1; e >= 0; e--) begin
      if (engine_available[e]) begin
        engine_pick = ENGINE_W'(e);
        engine_any  = 1'b1;
      end
    end
    for (int e = NUM_T1 - 1; e >= 0; e--) begin
      if (engine_idle[e]) begin
        engine_pick = ENGINE_W'(e);
      end
    end
  end

  assign dispatch_ok = (host_valid || gc_valid) && (engine_any || dropped_r[dispatch_head.slot]);

  always_comb begin
    host_run_nxt = host_run_r;
    if (host_pop) begin
      host_run_nxt = !gc_valid ? 8'd0 : ((host_run_r == 8'hff) ? host_run_r : host_run_r + 1'b1);
    end else if (gc_pop || !gc_valid) begin
      host_run_nxt = '0;
    end
  end

  // room for what one event may push, behind the event in the second stage
  assign pc_space = (pc_count <= OUT_COUNT_W'(OUT_DEPTH - 2));
  assign free_space = (free_count <= OUT_COUNT_W'(OUT_DEPTH - 2));
  assign check_req_space = (check_req_count <= OUT_COUNT_W'(OUT_DEPTH - 2));
  assign result_space = (result_count <= OUT_COUNT_W'(OUT_DEPTH - 2));
  assign grant_space = (grant_count <= CHECK_GRANT_W'(CHECK_GRANTS - 2));

  // one event a cycle, by fixed priority; a binding report goes before any plane report
  always_comb begin
    event_nxt = '0;
    event_nxt.kind = EV_NONE;
    take_drop = 1'b0;
    release_take = '0;
    o_bind_ready = 1'b0;
    o_plane_ready = 1'b0;
    o_oc_result_ready = 1'b0;
    o_t1_result_ready = '0;
    o_pc_result_ready = 1'b0;
    host_pop = 1'b0;
    gc_pop = 1'b0;
    engine_reserve = '0;
    o_rd_job_ready = 1'b0;

    if (!i_rst_n) begin
      event_nxt.kind = EV_NONE;
    end else if (drop_valid && result_space) begin
      take_drop = 1'b1;
      event_nxt.kind = EV_DROP;
      event_nxt.slot = drop_slot;
    end else if ((|release_ok) && result_space) begin
      event_nxt.kind = EV_RELEASE;
      for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
        if (release_ok[c]) begin
          event_nxt.slot = release_head[c].slot;
          event_nxt.channel = CHAN_W'(c);
        end
      end
      release_take[event_nxt.channel] = 1'b1;
    end else if (i_bind_valid) begin
      o_bind_ready = 1'b1;
      event_nxt.kind = EV_BIND;
      event_nxt.slot = i_bind.slot;
      event_nxt.buffer = i_bind.hard_slot;
    end else if (i_plane_valid && pc_space && free_space && result_space) begin
      o_plane_ready = 1'b1;
      event_nxt.kind = EV_PLANE;
      event_nxt.slot = i_plane.slot;
      event_nxt.buffer = FB_HARD_SLOT_W'(i_plane.buffer.index);
      event_nxt.plane_status = i_plane.status;
      event_nxt.plane_held = i_plane.held;
    end else if (i_oc_result_valid && result_space) begin
      o_oc_result_ready = 1'b1;
      event_nxt.kind = EV_CHECKED;
      event_nxt.slot = i_oc_result.slot;
      event_nxt.frame = i_oc_result.frame;
      event_nxt.oc_success = i_oc_result.success;
      event_nxt.oc_dropped = i_oc_result.dropped;
      event_nxt.oc_miscorrection = i_oc_result.miscorrection;
      event_nxt.oc_ecc = i_oc_result.ecc_fail;
      event_nxt.oc_bus_error = i_oc_result.bus_error;
    end else if ((|(i_t1_result_valid & loaded_valid)) && grant_space && result_space) begin
      event_nxt.kind = EV_DECODED;
      for (int e = NUM_T1 - 1; e >= 0; e--) begin
        if (i_t1_result_valid[e] && loaded_valid[e]) begin
          event_nxt.engine = ENGINE_W'(e);
        end
      end
      o_t1_result_ready[event_nxt.engine] = 1'b1;
      event_nxt.slot = i_t1_result[event_nxt.engine].slot;
      event_nxt.frame = loaded_frame[event_nxt.engine];
      event_nxt.load_ecc = loaded_ecc[event_nxt.engine];
      event_nxt.converged = i_t1_result[event_nxt.engine].converged;
      event_nxt.stopped = i_t1_result[event_nxt.engine].stopped;
      event_nxt.passes = i_t1_result[event_nxt.engine].passes;
      event_nxt.corrected_0to1 = i_t1_result[event_nxt.engine].corrected_0to1;
      event_nxt.corrected_1to0 = i_t1_result[event_nxt.engine].corrected_1to0;
    end else if (i_pc_result_valid && free_space && check_req_space && grant_space &&
                 result_space) begin
      o_pc_result_ready = 1'b1;
      event_nxt.kind = EV_VERDICT;
      event_nxt.slot = i_pc_result.slot;
      event_nxt.buffer = FB_HARD_SLOT_W'(i_pc_result.buffer.index);
      event_nxt.verdict = i_pc_result.verdict;
      event_nxt.pc_ecc = i_pc_result.ecc_fail;
      event_nxt.weight = i_pc_result.weight;
    end else if (dispatch_ok && free_space && result_space) begin
      host_pop = !gc_turn;
      gc_pop = gc_turn;
      event_nxt.kind = EV_DISPATCH;
      event_nxt.slot = dispatch_head.slot;
      event_nxt.frame = dispatch_head.frame;
      event_nxt.engine = engine_pick;
      event_nxt.reserved = engine_any && !dropped_r[dispatch_head.slot];
      engine_reserve[engine_pick] = event_nxt.reserved;
    end else if ((|issue_ok) && result_space) begin
      event_nxt.kind = EV_ISSUE;
      for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
        if (issue_ok[c]) begin
          event_nxt.channel = CHAN_W'(c);
        end
      end
      event_nxt.slot = pending_head[event_nxt.channel];
    end else if (i_rd_job_valid) begin
      o_rd_job_ready = 1'b1;
      event_nxt.kind = EV_JOB;
      event_nxt.slot = i_rd_job.slot;
      event_nxt.channel = i_rd_job.channel;
    end
  end

  always_comb begin
    event_r = event_data_r;
    event_r.kind = event_kind_r;
  end

  // table
  assign read_slot = (event_nxt.kind != EV_NONE);
  assign read_addr = event_nxt.slot;

  assign job_ctx.gc = i_rd_job.gc;
  assign job_ctx.code = i_rd_job.code;
  assign job_ctx.channel = i_rd_job.channel;
  assign job_ctx.die = i_rd_job.die;
  assign job_ctx.page = i_rd_job.page;
  assign job_ctx.meta_len = i_rd_job.meta_len;
  assign job_ctx.data_addr = i_rd_job.data_addr;
  assign job_ctx.meta_addr = i_rd_job.meta_addr;
  assign job_ctx.soft_addr = i_rd_job.soft_addr;

  // the context is written when the job is taken, so the next event reads it back
  cel_sram_1r1w #(
      .WIDTH($bits(cel_seq_ctx_t)),
      .DEPTH(JOB_SLOTS)
  ) u_ctx_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (o_rd_job_ready),
      .i_waddr(i_rd_job.slot),
      .i_wdata(job_ctx),
      .i_re   (read_slot),
      .i_raddr(read_addr),
      .o_rdata(ctx)
  );

  cel_sram_1r1w #(
      .WIDTH($bits(cel_seq_state_t)),
      .DEPTH(JOB_SLOTS)
  ) u_state_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (step_state_write),
      .i_waddr(event_r.slot),
      .i_wdata(step_state),
      .i_re   (read_slot),
      .i_raddr(read_addr),
      .o_rdata(state_rdata)
  );

  // the ram misses the write of the event just before
  assign state_in = (bypass_valid_r && (bypass_slot_r == event_r.slot)) ? bypass_state_r :
      state_rdata;
  assign step_channel = (event_r.kind == EV_JOB) ? event_r.channel : ctx.channel;

  cel_seq_step u_step (
      .i_event          (event_r),
      .i_state          (state_in),
      .i_ctx            (ctx),
      .i_active         (active_r[event_r.slot]),
      .i_dropped        (dropped_r[event_r.slot]),
      .i_dims           (i_code_dims[ctx.code]),
      .i_rl_offset      (i_rl_offset[ctx.channel][ctx.die]),
      .i_out_valid      (out_valid_r[ctx.channel]),
      .i_out_slot       (out_req_r[ctx.channel].slot),
      .i_out_frame      (out_req_r[ctx.channel].page.frame),
      .i_out_taken      (out_taken[ctx.channel]),
      .o_state_write    (step_state_write),
      .o_state          (step_state),
      .o_active_set     (step_active_set),
      .o_complete       (step_complete),
      .o_result         (step_result),
      .o_pending_push   (step_pending_push),
      .o_pending_pop    (step_pending_pop),
      .o_req_write      (step_req_write),
      .o_req            (step_req),
      .o_req_withdraw   (step_req_withdraw),
      .o_pc_push        (step_pc_push),
      .o_pc_job         (step_pc_job),
      .o_free_push      (step_free_push),
      .o_free_slot      (step_free_slot),
      .o_check_req_push (step_check_req_push),
      .o_check_req      (step_check_req),
      .o_grant_push     (step_grant_push),
      .o_grant          (step_grant),
      .o_decode_push    (step_decode_push),
      .o_decode_gc      (step_decode_gc),
      .o_decode_entry   (step_decode_entry),
      .o_dispatch       (step_dispatch),
      .o_dispatch_cancel(step_dispatch_cancel),
      .o_t1_req         (step_t1_req),
      .o_t1_job         (step_t1_job),
      .o_chan_drop      (step_chan_drop),
      .o_t1_stop        (step_t1_stop),
      .o_oc_drop        (step_oc_drop),
      .o_unexpected     (step_unexpected)
  );

  // channel request registers
  always_comb begin
    out_valid_nxt = out_valid_r & ~out_taken;
    out_req_nxt   = out_req_r;
    if (step_req_write) begin
      out_valid_nxt[event_r.channel] = 1'b1;
      out_req_nxt[event_r.channel]   = step_req;
    end
    if (step_req_withdraw) begin
      out_valid_nxt[ctx.channel] = 1'b0;
    end
  end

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

    assign o_t1_stop[e] = i_rst_n && t1_stop_r[e];
    assign o_t1_stop_slot[e] = drop_out_slot_r;
  end

  cel_seq_check_mux u_check_mux (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_grant_valid (step_grant_push),
      .i_grant       (step_grant),
      .o_grant_count (grant_count),
      .i_fb_valid    (i_fb_check_valid),
      .o_fb_ready    (o_fb_check_ready),
      .i_fb          (i_fb_check),
      .i_unload_valid(i_t1_unload_valid),
      .o_unload_ready(o_t1_unload_ready),
      .i_unload_data (i_t1_unload_data),
      .i_unload_last (i_t1_unload_last),
      .i_unload_slot (i_t1_unload_slot),
      .o_word_valid  (o_oc_word_valid),
      .i_word_ready  (i_oc_word_ready),
      .o_word        (o_oc_word),
      .o_job         (o_oc_job)
  );

  assign unused_fields = ^{i_pc_result.ones, i_oc_result.attempt, i_oc_result.syndrome_fail,
                           i_oc_result.crc_fail, host_count, gc_count};

  assign o_oc_drop = i_rst_n && oc_drop_r;
  assign o_oc_drop_slot = drop_out_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r       <= '0;
      dropped_r      <= '0;
      drop_pend_r    <= '0;
      sent_count_r   <= '0;
      taken_count_r  <= '0;
      host_run_r     <= '0;
      out_valid_r    <= '0;
      event_kind_r   <= EV_NONE;
      bypass_valid_r <= 1'b0;
      chan_drop_r    <= '0;
      t1_stop_r      <= '0;
      oc_drop_r      <= 1'b0;
    end else begin
      active_r       <= active_nxt;
      dropped_r      <= dropped_nxt;
      drop_pend_r    <= drop_pend_nxt;
      sent_count_r   <= sent_count_nxt;
      taken_count_r  <= taken_count_nxt;
      host_run_r     <= host_run_nxt;
      out_valid_r    <= out_valid_nxt;
      event_kind_r   <= event_nxt.kind;
      bypass_valid_r <= step_state_write;
      chan_drop_r    <= step_chan_drop ? (NUM_CHANNELS'(1) << ctx.channel) : '0;
      t1_stop_r      <= step_t1_stop;
      oc_drop_r      <= step_oc_drop;
    end
  end

  // datapath registers
  always_ff @(posedge i_clk) begin
    out_req_r       <= out_req_nxt;
    bypass_slot_r   <= event_r.slot;
    bypass_state_r  <= step_state;
    drop_out_slot_r <= event_r.slot;
    event_data_r    <= event_nxt;
  end

  // frames in each ladder state, for the bounds below
  logic [STATE_COUNT_W-1:0]              state_count_r  [NUM_FSTATES];
  logic [STATE_COUNT_W-1:0]              state_count_nxt[NUM_FSTATES];
  logic                                  counted;
  logic [ NUM_CHANNELS-1:0][STAMP_W-1:0] report_backlog;
  logic [   HARD_SLOTS-1:0]              hard_owned_r;
  logic [   HARD_SLOTS-1:0]              hard_take;
  logic [   HARD_SLOTS-1:0]              hard_give;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      report_backlog[c] = sent_count_r[c] - taken_count_r[c];
    end
  end

  assign counted = step_state_write && (active_r[event_r.slot] || (event_r.kind == EV_JOB));

  always_comb begin
    state_count_nxt = state_count_r;
    if (counted) begin
      for (int unsigned f = 0; f < FRAMES_PER_SECTOR; f++) begin
        if (event_r.kind != EV_JOB) begin
          state_count_nxt[state_in.frame[f].state] = state_count_nxt[state_in.frame[f].state] - 1'b1;
        end
        if (!step_complete) begin
          state_count_nxt[step_state.frame[f].state] =
              state_count_nxt[step_state.frame[f].state] + 1'b1;
        end
      end
    end
  end

  // hard-read slots the sequencer owns: taken from a plane report, given back once
  always_comb begin
    hard_take = '0;
    hard_give = '0;
    if ((event_r.kind == EV_PLANE) && event_r.plane_held) begin
      hard_take[event_r.buffer] = 1'b1;
    end
    if (step_free_push) begin
      hard_give[step_free_slot] = 1'b1;
    end
    if (step_check_req_push) begin
      hard_give[step_check_req.buffer.index[FB_HARD_SLOT_W-1:0]] = 1'b1;
    end
    if (step_dispatch) begin
      hard_give[step_t1_req.buffer.index[FB_HARD_SLOT_W-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_count_r <= '{default: '0};
      hard_owned_r  <= '0;
    end else begin
      state_count_r <= state_count_nxt;
      hard_owned_r  <= (hard_owned_r | hard_take) & ~hard_give;
    end
  end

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
      32'(state_count_r[FS_PRECHECK]) + 32'(state_count_r[FS_DECODE_WAIT]) <= HARD_SLOTS);

  a_decode_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(state_count_r[FS_DECODE]) <= ENGINE_FRAMES * NUM_T1);

  a_check_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(state_count_r[FS_CHECK]) <= CHECK_GRANTS + OC_FRAMES);

  a_done_transient :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_count_r[FS_DONE] <=
      STATE_COUNT_W'($countones(
      active_r
  ) * FRAMES_PER_SECTOR));

  a_complete_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_complete |-> active_r[event_r.slot] && event_r.kind != EV_JOB);

  a_job_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_job_ready |-> !active_r[i_rd_job.slot] && i_rd_job_valid);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!step_pc_push || pc_in_ready) && (!step_free_push || free_in_ready) &&
      (!step_check_req_push || check_req_in_ready) && (!step_complete || result_in_ready) &&
      (!host_push || host_in_ready) && (!gc_push || gc_in_ready) &&
      ((pending_push & ~pending_in_ready) == '0) && ((i_drop_release & ~release_in_ready) == '0));

  a_request_write_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step_req_write |-> !out_valid_r[event_r.channel]);

  a_hard_plane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_plane_valid |-> !i_plane.buffer.recovery && i_plane.plane == '0);

  a_report_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_r.kind == EV_PLANE |-> report_waiting[plane_channel]);

  a_report_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !report_backlog[plane_channel][STAMP_W-1]);

  a_plane_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_r.kind == EV_PLANE |-> active_r[event_r.slot]);

endmodule
