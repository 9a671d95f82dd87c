module cel_seq_events
  import cel_pkg::*;
  import cel_oc_pkg::*;
  import cel_t2_pkg::*;
  import cel_seq_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [7:0] i_gc_guard,

    input  logic [JOB_SLOTS-1:0] i_active,
    input  logic [JOB_SLOTS-1:0] i_dropped,
    input  logic                 i_drop_valid,
    input  logic [   SLOT_W-1:0] i_drop_slot,
    output logic                 o_take_drop,

    input logic i_pc_space,
    input logic i_free_space,
    input logic i_check_req_space,
    input logic i_result_space,
    input logic i_grant_space,

    input  logic              i_rd_job_valid,
    output logic              o_rd_job_ready,
    input  logic [SLOT_W-1:0] i_rd_job_slot,
    input  logic [CHAN_W-1:0] i_rd_job_channel,

    input logic [NUM_CHANNELS-1:0]             i_drop_release,
    input logic [NUM_CHANNELS-1:0][SLOT_W-1:0] i_drop_release_slot,
    input logic [NUM_CHANNELS-1:0]             i_port_done_valid,
    input logic [NUM_CHANNELS-1:0]             i_port_done_ready,

    input  logic         i_bind_valid,
    output logic         o_bind_ready,
    input  cel_fb_bind_t i_bind,
    input  logic         i_plane_valid,
    output logic         o_plane_ready,
    input  cel_fb_done_t i_plane,

    input  logic           i_pc_result_valid,
    output logic           o_pc_result_ready,
    input  cel_pc_result_t i_pc_result,

    input  logic           [NUM_T1-1:0] i_t1_result_valid,
    output logic           [NUM_T1-1:0] o_t1_result_ready,
    input  cel_t1_result_t [NUM_T1-1:0] i_t1_result,

    input  logic           i_oc_result_valid,
    output logic           o_oc_result_ready,
    input  cel_oc_result_t i_oc_result,

    input  logic           i_t2_result_valid,
    output logic           o_t2_result_ready,
    input  cel_t2_result_t i_t2_result,
    input  logic           i_t2_held_frame,
    input  logic           i_t2_available,
    output logic           o_t2_reserve,

    input  logic                                        i_grant_valid,
    input  cel_seq_slot_wait_t                          i_grant_entry,
    input  logic                                        i_grant_reserve,
    input  logic               [FB_RECOVERY_SLOT_W-1:0] i_grant_slot,
    output logic                                        o_grant_take,

    input  logic [NUM_T1-1:0] i_engine_available,
    input  logic [NUM_T1-1:0] i_engine_idle,
    input  logic [NUM_T1-1:0] i_loaded_valid,
    input  logic [NUM_T1-1:0] i_loaded_frame,
    input  logic [NUM_T1-1:0] i_loaded_ecc,
    output logic [NUM_T1-1:0] o_engine_reserve,

    input logic [NUM_CHANNELS-1:0] i_out_valid,

    input logic                            i_pending_push,
    input logic                            i_pending_pop,
    input logic                            i_decode_push,
    input logic                            i_decode_gc,
    input logic                            i_decode_retry,
    input cel_seq_frame_ref_t              i_decode_entry,
    input logic                            i_t2_wait_push,
    input logic                            i_recovery_issue_push,
    input logic               [CHAN_W-1:0] i_ctx_channel,

    output logic                        o_read,
    output logic           [SLOT_W-1:0] o_read_slot,
    output cel_seq_event_t              o_event,

    output logic              o_pending_corrected,
    output logic              o_pending_failed,
    output logic [CHAN_W-1:0] o_pending_channel
);

  localparam int unsigned RELEASE_COUNT_W = $clog2(RELEASE_DEPTH + 1);
  localparam int unsigned DECODE_COUNT_W = $clog2(DECODE_DEPTH + 1);
  localparam int unsigned RETRY_COUNT_W = $clog2(RETRY_DECODE_DEPTH + 1);
  localparam int unsigned T2_WAIT_COUNT_W = $clog2(T2_WAIT_DEPTH + 1);
  localparam int unsigned ISSUE_COUNT_W = $clog2(RECOVERY_ISSUE_DEPTH + 1);

  // first stage, table read, step
  cel_seq_event_t                                        event_nxt;
  cel_seq_event_t                                        read_data_r;
  cel_seq_event_e                                        read_kind_r;
  cel_seq_event_t                                        event_r;
  cel_seq_event_t                                        event_data_r;
  cel_seq_event_e                                        event_kind_r;
  logic               [         CHAN_W-1:0]              step_channel;

  // releases and the reports ahead of them
  logic               [   NUM_CHANNELS-1:0][STAMP_W-1:0] sent_count_r;
  logic               [   NUM_CHANNELS-1:0][STAMP_W-1:0] sent_count_nxt;
  logic               [   NUM_CHANNELS-1:0][STAMP_W-1:0] taken_count_r;
  logic               [   NUM_CHANNELS-1:0][STAMP_W-1:0] taken_count_nxt;
  logic               [   NUM_CHANNELS-1:0][STAMP_W-1:0] report_backlog;
  logic               [   NUM_CHANNELS-1:0]              report_waiting;
  logic               [         CHAN_W-1:0]              plane_channel;
  logic               [   NUM_CHANNELS-1:0]              release_valid;
  logic               [   NUM_CHANNELS-1:0]              release_in_ready;
  logic               [   NUM_CHANNELS-1:0]              release_ok;
  logic               [   NUM_CHANNELS-1:0]              release_take;
  cel_seq_release_t                                      release_in          [NUM_CHANNELS];
  cel_seq_release_t                                      release_head        [NUM_CHANNELS];
  logic               [RELEASE_COUNT_W-1:0]              release_count       [NUM_CHANNELS];

  // reads to issue
  logic               [   NUM_CHANNELS-1:0]              pending_valid;
  logic               [   NUM_CHANNELS-1:0]              pending_in_ready;
  logic               [   NUM_CHANNELS-1:0]              pending_push;
  logic               [   NUM_CHANNELS-1:0]              pending_pop;
  logic               [         SLOT_W-1:0]              pending_head        [NUM_CHANNELS];
  logic               [   NUM_CHANNELS-1:0]              pending_lost;
  logic               [   NUM_CHANNELS-1:0]              pending_head_failed;
  logic               [   NUM_CHANNELS-1:0]              pending_discard_ok;
  logic               [   NUM_CHANNELS-1:0]              pending_corrected;
  logic               [   NUM_CHANNELS-1:0]              pending_failed;
  logic               [   NUM_CHANNELS-1:0]              issue_ok;
  logic               [   NUM_CHANNELS-1:0]              issue_recovery;
  logic               [   NUM_CHANNELS-1:0]              retry_read_valid;
  logic               [   NUM_CHANNELS-1:0]              retry_read_in_ready;
  logic               [   NUM_CHANNELS-1:0]              retry_read_push;
  logic               [   NUM_CHANNELS-1:0]              retry_read_pop;
  cel_seq_frame_ref_t                                    retry_read_head     [NUM_CHANNELS];
  logic               [  ISSUE_COUNT_W-1:0]              retry_read_count    [NUM_CHANNELS];

  // frames waiting for an engine
  logic                                                  retry_valid;
  logic                                                  retry_pop;
  logic                                                  retry_push;
  logic                                                  retry_in_ready;
  cel_seq_frame_ref_t                                    retry_head;
  logic               [  RETRY_COUNT_W-1:0]              retry_count;
  logic                                                  t2_wait_valid;
  logic                                                  t2_wait_pop;
  logic                                                  t2_wait_in_ready;
  cel_seq_frame_ref_t                                    t2_wait_head;
  logic               [T2_WAIT_COUNT_W-1:0]              t2_wait_count;
  logic                                                  t2_dispatch_ok;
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
  logic               [                7:0]              guard;
  logic                                                  decoded_host_r;
  logic                                                  decoded_gc_r;
  logic               [                7:0]              decoded_passes_r;
  logic               [               15:0]              host_passes_r;
  logic               [               15:0]              host_passes_nxt;
  logic               [               16:0]              host_passes_sum;
  logic               [                7:0]              gc_passes_r;
  logic               [                7:0]              gc_passes_nxt;
  logic               [               15:0]              gc_quota_r;
  logic                                                  gc_turn;
  cel_seq_frame_ref_t                                    dispatch_head;
  logic                                                  dispatch_ok;
  logic                                                  engine_any;
  logic               [       ENGINE_W-1:0]              engine_pick;
  logic                                                  unused_fields;
  logic                                                  unused_head_failed;

  assign step_channel = (event_r.kind == EV_JOB) ? event_r.channel : i_ctx_channel;

  // Reports of one channel reach the table in port order, but the frame buffer interleaves the
  // channels, so reports are counted per channel: as they leave each port and as the table takes
  // them. A release waits until every report that left its port before it has been taken.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      sent_count_nxt[c] = sent_count_r[c] + STAMP_W'(i_port_done_valid[c] && i_port_done_ready[c]);
      report_waiting[c] = (sent_count_r[c] != taken_count_r[c]);
      report_backlog[c] = sent_count_r[c] - taken_count_r[c];
    end

    // a report of an idle slot can only be charged to a channel that has one waiting
    plane_channel = i_ctx_channel;
    if (!i_active[event_r.slot]) begin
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

  // The pending reads take the step's push and pop a cycle late, because the state word decides
  // both too late for the queue. Each job has at most one entry, so the queue never fills, and a
  // channel does not issue while its pop is in the register, which still shows the popped head.
  logic [NUM_CHANNELS-1:0] pending_push_r;
  logic [NUM_CHANNELS-1:0] pending_pop_r;
  logic [      SLOT_W-1:0] pending_push_slot_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_push_r <= '0;
      pending_pop_r  <= '0;
    end else begin
      pending_push_r <= pending_push;
      pending_pop_r  <= pending_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    pending_push_slot_r <= event_r.slot;
  end

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    logic [STAMP_W-1:0] waited;
    logic               unused_counts;

    assign unused_counts = ^{release_count[c], retry_read_count[c]};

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

    // jobs waiting to issue their read on this channel; one ECC event a cycle, lowest channel first
    if (c == 0) begin : g_first
      assign pending_discard_ok[c] = !(|pending_corrected);
    end else begin : g_later
      assign pending_discard_ok[c] = !(|pending_corrected) && !(|pending_head_failed[c-1:0]);
    end

    cel_seq_pending u_pending (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_push       (pending_push_r[c]),
        .o_push_ready (pending_in_ready[c]),
        .i_push_slot  (pending_push_slot_r),
        .o_valid      (pending_valid[c]),
        .i_pop        (pending_pop_r[c]),
        .o_slot       (pending_head[c]),
        .o_lost       (pending_lost[c]),
        .o_head_failed(pending_head_failed[c]),
        .i_discard_ok (pending_discard_ok[c]),
        .o_corrected  (pending_corrected[c]),
        .o_failed     (pending_failed[c])
    );

    assign pending_push[c] = i_pending_push && (step_channel == CHAN_W'(c));
    assign pending_pop[c]  = i_pending_pop && (event_r.channel == CHAN_W'(c));

    // frames holding a recovery slot with a read to issue, ahead of first reads
    cel_fifo #(
        .WIDTH($bits(cel_seq_frame_ref_t)),
        .DEPTH(RECOVERY_ISSUE_DEPTH)
    ) u_retry_read (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(retry_read_push[c]),
        .o_ready(retry_read_in_ready[c]),
        .i_data (i_decode_entry),
        .o_valid(retry_read_valid[c]),
        .i_ready(retry_read_pop[c]),
        .o_data (retry_read_head[c]),
        .o_count(retry_read_count[c])
    );

    assign retry_read_push[c] = i_recovery_issue_push && (step_channel == CHAN_W'(c));

    // one issue at a time per channel; a dropped job does not need the request register
    assign issue_recovery[c] = retry_read_valid[c];
    assign issue_ok[c] = ((pending_valid[c] && !pending_pop_r[c]) || retry_read_valid[c]) &&
        !((read_kind_r == EV_ISSUE) && (read_data_r.channel == CHAN_W'(c))) &&
        !((event_r.kind == EV_ISSUE) && (event_r.channel == CHAN_W'(c))) &&
        (!i_out_valid[c] ||
         (retry_read_valid[c] ? i_dropped[retry_read_head[c].slot] :
          (i_dropped[pending_head[c]] || pending_lost[c])));
  end

  // pending-read ECC events, one a cycle: a correction at an issue, a bad entry at its discard
  assign unused_head_failed = pending_head_failed[NUM_CHANNELS-1];

  always_comb begin
    o_pending_corrected = |pending_corrected;
    o_pending_failed = |pending_failed;
    o_pending_channel = '0;
    for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
      if (pending_corrected[c] || pending_failed[c]) begin
        o_pending_channel = CHAN_W'(c);
      end
    end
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
      .i_data (i_decode_entry),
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
      .i_data (i_decode_entry),
      .o_valid(gc_valid),
      .i_ready(gc_pop),
      .o_data (gc_head),
      .o_count(gc_count)
  );

  // retry frames, dispatched ahead of host and gc
  cel_fifo #(
      .WIDTH($bits(cel_seq_frame_ref_t)),
      .DEPTH(RETRY_DECODE_DEPTH)
  ) u_retry (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(retry_push),
      .o_ready(retry_in_ready),
      .i_data (i_decode_entry),
      .o_valid(retry_valid),
      .i_ready(retry_pop),
      .o_data (retry_head),
      .o_count(retry_count)
  );

  // frames waiting for tier 2, in order
  cel_fifo #(
      .WIDTH($bits(cel_seq_frame_ref_t)),
      .DEPTH(T2_WAIT_DEPTH)
  ) u_t2_wait (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_t2_wait_push),
      .o_ready(t2_wait_in_ready),
      .i_data (i_decode_entry),
      .o_valid(t2_wait_valid),
      .i_ready(t2_wait_pop),
      .o_data (t2_wait_head),
      .o_count(t2_wait_count)
  );

  assign t2_dispatch_ok = t2_wait_valid && (i_t2_available || i_dropped[t2_wait_head.slot]);

  assign retry_push = i_decode_push && i_decode_retry;
  assign host_push = i_decode_push && !i_decode_retry && !i_decode_gc;
  assign gc_push = i_decode_push && !i_decode_retry && i_decode_gc;

  // Host first. While gc waits, host first reads are dispatched until their results since the
  // last gc dispatch add up to max(GC_GUARD, 1) times the passes of the last gc first read, so
  // the engines' passes are shared by the guard and not by frame counts.
  assign guard = (i_gc_guard == '0) ? 8'd1 : i_gc_guard;
  assign gc_turn = gc_valid && (!host_valid || (host_passes_r >= gc_quota_r));
  assign dispatch_head = retry_valid ? retry_head : (gc_turn ? gc_head : host_head);

  // an idle engine first, then one that can load while it decodes
  always_comb begin
    engine_pick = '0;
    engine_any  = 1'b0;
    for (int e = NUM_T1 - 1; e >= 0; e--) begin
      if (i_engine_available[e]) begin
        engine_pick = ENGINE_W'(e);
        engine_any  = 1'b1;
      end
    end
    for (int e = NUM_T1 - 1; e >= 0; e--) begin
      if (i_engine_idle[e]) begin
        engine_pick = ENGINE_W'(e);
      end
    end
  end

  assign dispatch_ok = (retry_valid || host_valid || gc_valid) &&
      (engine_any || i_dropped[dispatch_head.slot]);

  // passes of first reads, registered behind the step
  always_comb begin
    host_passes_sum = 17'((gc_pop || !gc_valid) ? 16'd0 : host_passes_r) +
        17'(decoded_host_r ? decoded_passes_r : 8'd0);
    host_passes_nxt = host_passes_sum[16] ? 16'hffff : host_passes_sum[15:0];
    gc_passes_nxt = decoded_gc_r ? decoded_passes_r : gc_passes_r;
  end

  // one event a cycle, by fixed priority; a binding report goes before any plane report
  always_comb begin
    event_nxt = '0;
    event_nxt.kind = EV_NONE;
    o_take_drop = 1'b0;
    release_take = '0;
    o_bind_ready = 1'b0;
    o_plane_ready = 1'b0;
    o_oc_result_ready = 1'b0;
    o_t1_result_ready = '0;
    o_pc_result_ready = 1'b0;
    host_pop = 1'b0;
    gc_pop = 1'b0;
    retry_pop = 1'b0;
    o_engine_reserve = '0;
    o_rd_job_ready = 1'b0;
    o_t2_result_ready = 1'b0;
    o_t2_reserve = 1'b0;
    o_grant_take = 1'b0;
    t2_wait_pop = 1'b0;
    retry_read_pop = '0;

    if (i_drop_valid && i_result_space) begin
      o_take_drop = 1'b1;
      event_nxt.kind = EV_DROP;
      event_nxt.slot = i_drop_slot;
    end else if ((|release_ok) && i_result_space) begin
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
    end else if (i_plane_valid && i_pc_space && i_free_space && i_result_space) begin
      o_plane_ready = 1'b1;
      event_nxt.kind = EV_PLANE;
      event_nxt.slot = i_plane.slot;
      event_nxt.recovery = i_plane.buffer.recovery;
      event_nxt.buffer = FB_HARD_SLOT_W'(i_plane.buffer.index);
      event_nxt.recovery_slot = FB_RECOVERY_SLOT_W'(i_plane.buffer.index);
      event_nxt.plane = i_plane.plane;
      event_nxt.plane_status = i_plane.status;
      event_nxt.plane_held = i_plane.held;
    end else if (i_oc_result_valid && i_result_space) begin
      o_oc_result_ready = 1'b1;
      event_nxt.kind = EV_CHECKED;
      event_nxt.slot = i_oc_result.slot;
      event_nxt.frame = i_oc_result.frame;
      event_nxt.oc_success = i_oc_result.success;
      event_nxt.oc_dropped = i_oc_result.dropped;
      event_nxt.oc_miscorrection = i_oc_result.miscorrection;
      event_nxt.oc_ecc = i_oc_result.ecc_fail;
      event_nxt.oc_bus_error = i_oc_result.bus_error;
      event_nxt.oc_decerr = i_oc_result.bus_decerr;
    end else if ((|(i_t1_result_valid & i_loaded_valid)) && i_grant_space && i_result_space) begin
      event_nxt.kind = EV_DECODED;
      for (int e = NUM_T1 - 1; e >= 0; e--) begin
        if (i_t1_result_valid[e] && i_loaded_valid[e]) begin
          event_nxt.engine = ENGINE_W'(e);
        end
      end
      o_t1_result_ready[event_nxt.engine] = 1'b1;
      event_nxt.slot = i_t1_result[event_nxt.engine].slot;
      event_nxt.frame = i_loaded_frame[event_nxt.engine];
      event_nxt.load_ecc = i_loaded_ecc[event_nxt.engine];
      event_nxt.converged = i_t1_result[event_nxt.engine].converged;
      event_nxt.stopped = i_t1_result[event_nxt.engine].stopped;
      event_nxt.passes = i_t1_result[event_nxt.engine].passes;
      event_nxt.corrected_0to1 = i_t1_result[event_nxt.engine].corrected_0to1;
      event_nxt.corrected_1to0 = i_t1_result[event_nxt.engine].corrected_1to0;
    end else if (i_t2_result_valid && i_grant_space && i_result_space) begin
      o_t2_result_ready = 1'b1;
      event_nxt.kind = EV_T2_DECODED;
      event_nxt.slot = i_t2_result.slot;
      event_nxt.frame = i_t2_held_frame;
      event_nxt.load_ecc = i_t2_result.load_ecc_fail;
      event_nxt.t2_ecc = i_t2_result.ecc_fail;
      event_nxt.converged = i_t2_result.converged;
      event_nxt.stopped = i_t2_result.stopped;
      event_nxt.passes = i_t2_result.iterations;
      event_nxt.corrected_0to1 = i_t2_result.corrected_0to1;
      event_nxt.corrected_1to0 = i_t2_result.corrected_1to0;
    end else if (i_pc_result_valid && i_free_space && i_check_req_space && i_grant_space &&
                 i_result_space) begin
      o_pc_result_ready = 1'b1;
      event_nxt.kind = EV_VERDICT;
      event_nxt.slot = i_pc_result.slot;
      event_nxt.recovery = i_pc_result.buffer.recovery;
      event_nxt.buffer = FB_HARD_SLOT_W'(i_pc_result.buffer.index);
      event_nxt.recovery_slot = FB_RECOVERY_SLOT_W'(i_pc_result.buffer.index);
      event_nxt.verdict = i_pc_result.verdict;
      event_nxt.pc_ecc = i_pc_result.ecc_fail;
      event_nxt.weight = i_pc_result.weight;
      event_nxt.ones = i_pc_result.ones;
    end else if (i_grant_valid && i_result_space) begin
      o_grant_take = 1'b1;
      event_nxt.kind = EV_GRANT;
      event_nxt.slot = i_grant_entry.slot;
      event_nxt.frame = i_grant_entry.frame;
      event_nxt.channel = i_grant_entry.channel;
      event_nxt.reserved = i_grant_reserve;
      event_nxt.recovery_slot = i_grant_slot;
    end else if (t2_dispatch_ok && i_free_space && i_grant_space && i_result_space) begin
      t2_wait_pop = 1'b1;
      event_nxt.kind = EV_T2_DISPATCH;
      event_nxt.slot = t2_wait_head.slot;
      event_nxt.frame = t2_wait_head.frame;
      event_nxt.reserved = i_t2_available && !i_dropped[t2_wait_head.slot];
      o_t2_reserve = event_nxt.reserved;
    end else if (dispatch_ok && i_free_space && i_result_space) begin
      retry_pop = retry_valid;
      host_pop = !retry_valid && !gc_turn;
      gc_pop = !retry_valid && gc_turn;
      event_nxt.kind = EV_DISPATCH;
      event_nxt.slot = dispatch_head.slot;
      event_nxt.frame = dispatch_head.frame;
      event_nxt.engine = engine_pick;
      event_nxt.reserved = engine_any && !i_dropped[dispatch_head.slot];
      o_engine_reserve[engine_pick] = event_nxt.reserved;
    end else if ((|issue_ok) && i_result_space) begin
      event_nxt.kind = EV_ISSUE;
      for (int c = NUM_CHANNELS - 1; c >= 0; c--) begin
        if (issue_ok[c]) begin
          event_nxt.channel = CHAN_W'(c);
        end
      end
      event_nxt.recovery = issue_recovery[event_nxt.channel];
      if (event_nxt.recovery) begin
        retry_read_pop[event_nxt.channel] = 1'b1;
        event_nxt.slot = retry_read_head[event_nxt.channel].slot;
        event_nxt.frame = retry_read_head[event_nxt.channel].frame;
      end else begin
        event_nxt.slot = pending_head[event_nxt.channel];
        event_nxt.lost = pending_lost[event_nxt.channel];
      end
    end else if (i_rd_job_valid) begin
      o_rd_job_ready = 1'b1;
      event_nxt.kind = EV_JOB;
      event_nxt.slot = i_rd_job_slot;
      event_nxt.channel = i_rd_job_channel;
    end
  end

  // the table is read in the first stage, its words corrected in the second, the step in the third
  assign o_read = (event_nxt.kind != EV_NONE);
  assign o_read_slot = event_nxt.slot;

  always_comb begin
    event_r = event_data_r;
    event_r.kind = event_kind_r;
  end

  assign o_event = event_r;

  assign unused_fields = ^{i_oc_result.attempt, i_oc_result.syndrome_fail,
                           i_oc_result.crc_fail, host_count, gc_count, retry_count,
                           t2_wait_count};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_count_r  <= '0;
      taken_count_r <= '0;
      read_kind_r   <= EV_NONE;
      event_kind_r  <= EV_NONE;
    end else begin
      sent_count_r  <= sent_count_nxt;
      taken_count_r <= taken_count_nxt;
      read_kind_r   <= event_nxt.kind;
      event_kind_r  <= read_kind_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      decoded_host_r   <= 1'b0;
      decoded_gc_r     <= 1'b0;
      decoded_passes_r <= '0;
      host_passes_r    <= '0;
      gc_passes_r      <= 8'd1;
      gc_quota_r       <= '0;
    end else begin
      decoded_host_r <= (event_r.kind == EV_DECODED) && i_active[event_r.slot] &&
          !event_r.stopped && !i_decode_retry && !i_decode_gc;
      decoded_gc_r <= (event_r.kind == EV_DECODED) && i_active[event_r.slot] &&
          !event_r.stopped && !i_decode_retry && i_decode_gc;
      decoded_passes_r <= event_r.passes;
      host_passes_r <= host_passes_nxt;
      gc_passes_r <= gc_passes_nxt;
      gc_quota_r <= 16'(guard) * 16'(gc_passes_nxt);
    end
  end

  always_ff @(posedge i_clk) begin
    read_data_r  <= event_nxt;
    event_data_r <= read_data_r;
  end

  // one event a cycle, with the handshake of its source only
  a_one_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        o_take_drop,
        |release_take,
        o_bind_ready,
        o_plane_ready,
        o_oc_result_ready,
        |o_t1_result_ready,
        o_pc_result_ready,
        host_pop || gc_pop || retry_pop,
        o_t2_result_ready,
        o_grant_take,
        t2_wait_pop,
        |retry_read_pop,
        o_rd_job_ready
      }
  ) && $onehot0(
      release_take
  ) && $onehot0(
      o_t1_result_ready
  ) && $onehot0(
      {host_pop, gc_pop, retry_pop}
  ));

  a_job_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_rd_job_ready |-> i_rd_job_valid);

  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!host_push || host_in_ready) && (!gc_push || gc_in_ready) &&
      (!retry_push || retry_in_ready) && (!i_t2_wait_push || t2_wait_in_ready) &&
      ((retry_read_push & ~retry_read_in_ready) == '0) &&
      ((pending_push_r & ~pending_in_ready) == '0) &&
      ((i_drop_release & ~release_in_ready) == '0));

  a_pending_push_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $onehot0(pending_push_r) && ((pending_push_r != '0) -> i_active[pending_push_slot_r]));

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_pop_check
    a_pop_of_issue :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        pending_pop_r[c] |-> (pending_head[c] == $past(event_r.slot)));
  end

  a_hard_plane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_plane_valid && !i_plane.buffer.recovery |-> i_plane.plane == '0);

  a_report_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_r.kind == EV_PLANE |-> report_waiting[plane_channel]);

  a_report_backlog :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !report_backlog[plane_channel][STAMP_W-1]);

  a_pending_event_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      pending_corrected | pending_failed
  ));

  a_plane_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      event_r.kind == EV_PLANE |-> i_active[event_r.slot]);

endmodule
