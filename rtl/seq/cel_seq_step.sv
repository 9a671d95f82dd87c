module cel_seq_step
  import cel_pkg::*;
  import cel_oc_pkg::*;
  import cel_t2_pkg::*;
  import cel_trk_pkg::*;
  import cel_log_pkg::*;
  import cel_seq_pkg::*;
(
    input cel_seq_event_t                    i_event,
    input cel_seq_state_t                    i_state,
    input cel_seq_ctx_t                      i_ctx,
    input logic                              i_active,
    input logic                              i_dropped,
    input logic                              i_ecc_failed,
    input cel_code_dims_t                    i_dims,
    input logic           [    OFFSET_W-1:0] i_rl_offset,
    input logic           [ TRK_EPOCH_W-1:0] i_rl_epoch,
    input logic                              i_out_valid,
    input logic           [      SLOT_W-1:0] i_out_slot,
    input logic                              i_out_frame,
    input logic                              i_out_taken,
    input logic           [             5:0] i_ladder,
    input logic           [    OFFSET_W-1:0] i_retry_table[16],
    input logic           [WAIT_LIMIT_W-1:0] i_wait_limit,
    input logic           [WAIT_LIMIT_W-1:0] i_skip_held,

    output logic                                        o_state_write,
    output cel_seq_state_t                              o_state,
    output logic                                        o_active_set,
    output logic                                        o_complete,
    output cel_seq_result_t                             o_result,
    output logic                                        o_pending_push,
    output logic                                        o_pending_pop,
    output logic                                        o_req_write,
    output cel_chan_req_t                               o_req,
    output cel_fb_target_t                              o_req_target,
    output logic                                        o_req_withdraw,
    output logic                                        o_pc_push,
    output cel_pc_job_t                                 o_pc_job,
    output logic                                        o_free_push,
    output logic               [    FB_HARD_SLOT_W-1:0] o_free_slot,
    output logic                                        o_check_req_push,
    output cel_fb_rd_req_t                              o_check_req,
    output logic                                        o_grant_push,
    output cel_seq_grant_t                              o_grant,
    output logic                                        o_decode_push,
    output logic                                        o_decode_gc,
    output logic                                        o_decode_retry,
    output cel_seq_frame_ref_t                          o_decode_entry,
    output logic                                        o_t2_wait_push,
    output logic                                        o_recovery_issue_push,
    output logic                                        o_slot_wait_push,
    output logic                                        o_recovery_free,
    output logic               [FB_RECOVERY_SLOT_W-1:0] o_recovery_free_slot,
    output logic                                        o_skip_hold,
    output logic                                        o_skip_unhold,
    output logic                                        o_t2_dispatch,
    output logic                                        o_t2_dump,
    output logic                                        o_t2_cancel,
    output cel_fb_soft_req_t                            o_t2_req,
    output cel_t2_job_t                                 o_t2_job,
    output logic                                        o_t2_stop,
    output logic                                        o_read_end,
    output logic                                        o_dispatch,
    output logic                                        o_dispatch_cancel,
    output cel_fb_rd_req_t                              o_t1_req,
    output cel_t1_job_t                                 o_t1_job,
    output logic                                        o_chan_drop,
    output logic               [            NUM_T1-1:0] o_t1_stop,
    output logic                                        o_oc_drop,
    output logic                                        o_unexpected,

    output logic             o_trk_read_valid,
    output cel_trk_read_t    o_trk_read,
    output logic             o_trk_success_valid,
    output cel_trk_success_t o_trk_success,
    output logic             o_log_valid,
    output cel_log_event_t   o_log_event
);

  localparam int unsigned FRAMES = FRAMES_PER_SECTOR;

  cel_seq_state_t                    state;
  cel_seq_frame_t                    entry;
  cel_seq_frame_t                    current;
  logic                              index;
  logic                              found;
  logic                              fail;
  logic                              fail_ecc;
  logic                              other_queued;
  logic                              other_read;
  logic           [      FRAMES-1:0] read_mask;
  logic           [      FRAMES-1:0] hard_read_mask;
  logic           [      FRAMES-1:0] unbound_mask;
  logic           [      FRAMES-1:0] recovery_read_mask;
  logic           [      FRAMES-1:0] queued_mask;
  logic           [      FRAMES-1:0] precheck_mask;
  logic           [      FRAMES-1:0] slot_end;
  logic           [      RUNG_W-1:0] soft_rung;
  logic           [      RUNG_W-1:0] relaxed_rung;
  logic           [      SOFT_W-1:0] ladder_soft;
  logic           [WAIT_LIMIT_W-1:0] wait_limit;
  logic                              last_plane;
  logic                              plane_failed;
  logic                              unused_ctx;
  cel_fb_rd_req_t                    plane_req;
  cel_oc_job_t                       grant_job;

  // the oldest of the frames in the mask, or the only one
  function automatic logic pick(logic [FRAMES-1:0] mask, logic first);
    if (FRAMES == 1) begin
      return 1'b0;
    end else if (&mask) begin
      return first;
    end else begin
      return mask[FRAMES-1];
    end
  endfunction

  function automatic cel_seq_frame_t frame_of(cel_seq_frames_t frames, logic which);
    return frames[(FRAMES>1)?which : 1'b0];
  endfunction

  assign unused_ctx = ^{i_event.channel, i_event.plane, i_event.lost};

  // soft count 1 or 2, whatever the register holds
  assign ladder_soft = (i_ladder[5:4] == 2'd0) ? 2'd1 : ((i_ladder[5:4] == 2'd3) ? 2'd2 :
      i_ladder[5:4]);

  // hard-read slots that may wait for tier 2, 1 to HARD_SLOTS
  assign wait_limit = (i_wait_limit == '0) ? WAIT_LIMIT_W'(1) :
      ((32'(i_wait_limit) > HARD_SLOTS) ? WAIT_LIMIT_W'(HARD_SLOTS) : i_wait_limit);

  assign soft_rung = RUNG_W'(i_state.retries) + RUNG_W'(1);
  assign relaxed_rung = RUNG_W'(i_state.retries) + RUNG_W'(2);

  assign entry = frame_of(i_state.frame, index);


  cel_seq_fields u_fields (
      .i_slot         (i_event.slot),
      .i_recovery     (i_event.recovery),
      .i_recovery_slot(i_event.recovery_slot),
      .i_buffer       (i_event.buffer),
      .i_state        (i_state),
      .i_entry        (entry),
      .i_index        (index),
      .i_ctx          (i_ctx),
      .i_dims         (i_dims),
      .i_rl_offset    (i_rl_offset),
      .i_retry_table  (i_retry_table),
      .o_req          (o_req),
      .o_pc_job       (o_pc_job),
      .o_plane_req    (plane_req),
      .o_t1_job       (o_t1_job),
      .o_t2_req       (o_t2_req),
      .o_t2_job       (o_t2_job),
      .o_grant_job    (grant_job)
  );

  // frame of the event
  always_comb begin
    for (int unsigned i = 0; i < FRAMES; i++) begin
      read_mask[i] = (i_state.frame[i].hold.state == FS_READ);
      hard_read_mask[i] = read_mask[i] && !i_state.frame[i].hold.recovery_valid;
      unbound_mask[i] = hard_read_mask[i] && !i_state.frame[i].hold.bound;
      recovery_read_mask[i] = read_mask[i] && i_state.frame[i].hold.recovery_valid &&
          (i_state.frame[i].hold.recovery_slot == i_event.recovery_slot);
      queued_mask[i] = (i_state.frame[i].hold.state == FS_QUEUED) &&
          !i_state.frame[i].hold.recovery_valid;
      precheck_mask[i] = (i_state.frame[i].hold.state == FS_PRECHECK) &&
          (i_state.frame[i].hold.recovery_valid == i_event.recovery) &&
          (i_event.recovery ? (i_state.frame[i].hold.recovery_slot == i_event.recovery_slot) :
           (i_state.frame[i].hold.hard_slot == i_event.buffer));
    end

    index = 1'b0;
    found = 1'b0;
    case (i_event.kind)
      EV_BIND: begin
        index = pick(unbound_mask, i_state.first_out);
        found = |unbound_mask;
      end
      EV_PLANE: begin
        if (i_event.recovery) begin
          index = pick(recovery_read_mask, 1'b0);
          found = |recovery_read_mask;
        end else begin
          index = pick(hard_read_mask, i_state.first_out);
          found = |hard_read_mask;
        end
      end
      // A release can overtake the report of an older read whose plane is in transfer, so it
      // ends the newest read. When neither read is in transfer, neither writes a buffer again.
      EV_RELEASE: begin
        index = pick(read_mask, !i_state.first_out);
        found = |read_mask;
      end
      EV_VERDICT: begin
        index = pick(precheck_mask, 1'b0);
        found = |precheck_mask;
      end
      EV_ISSUE: begin
        if (i_event.recovery) begin
          index = i_event.frame;
          found = (frame_of(i_state.frame, index).hold.state == FS_QUEUED) &&
              frame_of(i_state.frame, index).hold.recovery_valid;
        end else begin
          index = !queued_mask[0];
          found = |queued_mask;
        end
      end
      EV_DISPATCH: begin
        index = i_event.frame;
        found = (frame_of(i_state.frame, index).hold.state == FS_DECODE_WAIT);
      end
      EV_DECODED: begin
        index = i_event.frame;
        found = (frame_of(i_state.frame, index).hold.state == FS_DECODE);
      end
      EV_CHECKED: begin
        index = i_event.frame;
        found = (frame_of(i_state.frame, index).hold.state == FS_CHECK);
      end
      EV_GRANT: begin
        index = i_event.frame;
        found = (frame_of(i_state.frame, index).hold.state == FS_SLOT_WAIT);
      end
      EV_T2_DISPATCH: begin
        index = i_event.frame;
        found = (frame_of(i_state.frame, index).hold.state == FS_T2_WAIT);
      end
      EV_T2_DECODED: begin
        index = i_event.frame;
        found = (frame_of(i_state.frame, index).hold.state == FS_T2);
      end
      default: begin
        index = 1'b0;
        found = 1'b0;
      end
    endcase
    if (FRAMES == 1) begin
      index = 1'b0;
    end
  end

  assign last_plane   = (entry.hold.planes_left <= PLANE_W'(1));
  assign plane_failed = entry.read_failed || (i_event.plane_status != PLANE_OK);

  always_comb begin
    state = i_state;
    current = entry;
    other_queued = (FRAMES > 1) && (frame_of(i_state.frame, !index).hold.state == FS_QUEUED) &&
        !frame_of(i_state.frame, !index).hold.recovery_valid;
    other_read = (FRAMES > 1) && (frame_of(i_state.frame, !index).hold.state == FS_READ);
    fail = 1'b0;
    fail_ecc = 1'b0;

    o_state_write = i_active;
    o_active_set = 1'b0;
    o_pending_push = 1'b0;
    o_pending_pop = 1'b0;
    o_req_write = 1'b0;
    o_req_withdraw = 1'b0;
    o_pc_push = 1'b0;
    o_free_push = 1'b0;
    o_free_slot = i_event.buffer;
    o_check_req_push = 1'b0;
    o_grant_push = 1'b0;
    o_decode_push = 1'b0;
    o_decode_retry = entry.hold.recovery_valid;
    o_t2_wait_push = 1'b0;
    o_recovery_issue_push = 1'b0;
    o_slot_wait_push = 1'b0;
    o_skip_hold = 1'b0;
    o_skip_unhold = 1'b0;
    o_dispatch = 1'b0;
    o_dispatch_cancel = 1'b0;
    o_t2_dispatch = 1'b0;
    o_t2_dump = 1'b0;
    o_t2_cancel = 1'b0;
    o_chan_drop = 1'b0;
    o_t1_stop = '0;
    o_t2_stop = 1'b0;
    o_oc_drop = 1'b0;
    o_unexpected = 1'b0;
    o_read_end = (i_event.kind == EV_RELEASE) ||
        ((i_event.kind == EV_PLANE) && (!i_event.recovery || !found || last_plane));

    o_grant.bypass = 1'b1;
    o_grant.tier2 = 1'b0;
    o_grant.dump = 1'b0;
    o_grant.soft_addr = i_ctx.soft_addr;
    o_grant.engine = i_event.engine;
    o_grant.forward = 1'b1;
    o_grant.job = grant_job;
    o_req_target = '0;
    o_check_req = plane_req;
    o_t1_req = plane_req;

    o_decode_gc = i_ctx.gc;
    o_decode_entry.slot = i_event.slot;
    o_decode_entry.frame = index;

    case (i_event.kind)

      // new job: every frame waits for its rung-0 read, with the ladder settings of the moment
      EV_JOB: begin
        o_state_write = 1'b1;
        o_active_set = 1'b1;
        o_pending_push = 1'b1;
        o_unexpected = i_active;
        state.base = '0;
        state.base_valid = 1'b0;
        state.first_out = 1'b0;
        state.retries = i_ladder[RETRY_W-1:0];
        state.soft_count = ladder_soft;
        for (int unsigned i = 0; i < FRAMES; i++) begin
          state.frame[i] = '0;
          state.frame[i].hold.state = FS_QUEUED;
          state.frame[i].outcome = OUT_OK;
        end
        current = state.frame[0];
      end

      // read request to the channel port; the first one latches the die's offset
      EV_ISSUE: begin
        o_pending_pop = !i_event.recovery;
        if (!i_active || (!found && !i_dropped)) begin
          o_unexpected = 1'b1;
        end else if (i_dropped && !i_event.recovery) begin
          for (int unsigned i = 0; i < FRAMES; i++) begin
            if (queued_mask[i]) begin
              state.frame[i].hold.state = FS_DONE;
            end
          end
          current = state.frame[(FRAMES>1)?index : 1'b0];
        end else if (i_dropped) begin
          o_unexpected = !found;
          current.hold.state = FS_DONE;
        end else begin
          o_req_write = 1'b1;
          o_pending_pop = !i_event.recovery && !other_queued;
          o_req_target.recovery = entry.hold.recovery_valid;
          o_req_target.slot = entry.hold.recovery_slot;
          state.base = i_state.base_valid ? i_state.base : i_rl_offset;
          state.epoch = i_state.base_valid ? i_state.epoch : i_rl_epoch;
          state.base_valid = 1'b1;
          state.first_out = other_read ? !index : index;
          current.hold.state = FS_READ;
          current.hold.bound = 1'b0;
          current.offset = o_req.offset;
          current.hold.planes_left = PLANE_W'(o_req.soft_count) + PLANE_W'(1);
          current.read_failed = 1'b0;
          current.soft_valid = 1'b0;
          current.tier2 = 1'b0;
          current.tier = LOG_TIER_NONE;
          current.dump = 1'b0;
          current.passes = '0;
        end
      end

      EV_BIND: begin
        if (i_active && found && !i_dropped) begin
          current.hold.bound = 1'b1;
          current.hold.hard_slot = i_event.buffer;
        end
      end

      EV_PLANE: begin
        if (i_event.recovery) begin
          // a recovery plane is held only when it is good, and the slot is the sequencer's
          if (!i_active || !found) begin
            o_unexpected = 1'b1;
          end else if (!last_plane) begin
            current.hold.planes_left = entry.hold.planes_left - PLANE_W'(1);
            current.read_failed = plane_failed;
          end else if (i_dropped) begin
            current.hold.state = FS_DONE;
          end else if (plane_failed) begin
            fail = 1'b1;
          end else if (entry.hold.rung == soft_rung) begin
            current.soft_valid = 1'b1;
            current.hold.state = FS_T2_WAIT;
            o_t2_wait_push = 1'b1;
          end else begin
            o_pc_push = 1'b1;
            current.hold.state = FS_PRECHECK;
          end
        end else if (!i_active || !found) begin
          o_free_push = i_event.plane_held;
        end else if (i_dropped) begin
          o_free_push = i_event.plane_held;
          current.hold.state = FS_DONE;
        end else if ((i_event.plane_status == PLANE_OK) && i_event.plane_held) begin
          o_unexpected = !current.hold.bound || (current.hold.hard_slot != i_event.buffer);
          o_pc_push = 1'b1;
          current.hold.hard_slot = i_event.buffer;
          current.hold.state = FS_PRECHECK;
        end else begin
          // a failed plane has already given its slot back
          o_unexpected = i_event.plane_held;
          o_free_push = i_event.plane_held;
          fail = 1'b1;
        end
      end

      // drop entry of the channel port retired
      EV_RELEASE: begin
        if (i_active && found && i_dropped) begin
          current.hold.state = FS_DONE;
        end else begin
          o_unexpected = 1'b1;
        end
      end

      // precheck verdict; a failed read never reaches here, so it takes no part in the best rung
      EV_VERDICT: begin
        if (!i_active || !found) begin
          o_unexpected = 1'b1;
          o_free_push  = !i_event.recovery;
        end else begin
          if (!i_event.pc_ecc && (!current.best_valid || (i_event.weight < current.best_weight))) begin
            current.best_valid  = 1'b1;
            current.best_weight = i_event.weight;
            current.best_offset = current.offset;
          end
          if (i_dropped) begin
            o_free_push = !i_event.recovery;
            current.hold.state = FS_DONE;
          end else if (i_event.pc_ecc) begin
            o_free_push = !i_event.recovery;
            fail = 1'b1;
            fail_ecc = 1'b1;
          end else if (i_event.verdict == PC_ERASED) begin
            o_free_push = !i_event.recovery;
            current.outcome = OUT_ERASED;
            current.hold.state = FS_DONE;
          end else if (i_event.verdict == PC_BYPASS) begin
            o_check_req_push = 1'b1;
            o_grant_push = 1'b1;
            current.hold.state = FS_CHECK;
          end else if (i_event.verdict == PC_DECODE) begin
            o_decode_push = 1'b1;
            current.hold.state = FS_DECODE_WAIT;
          end else if (i_event.recovery || (i_skip_held < wait_limit)) begin
            o_t2_wait_push = 1'b1;
            o_skip_hold = !i_event.recovery;
            current.hold.skip_held = !i_event.recovery;
            current.hold.state = FS_T2_WAIT;
          end else begin
            // past the wait limit the hard-read slot is given back and the rung is read again
            // in a recovery slot
            o_free_push = 1'b1;
            o_slot_wait_push = 1'b1;
            current.hold.state = FS_SLOT_WAIT;
          end
        end
      end

      EV_DISPATCH: begin
        o_dispatch_cancel = i_event.reserved;
        if (!i_active || !found) begin
          o_unexpected = 1'b1;
        end else if (i_dropped) begin
          o_free_push = !entry.hold.recovery_valid;
          o_free_slot = entry.hold.hard_slot;
          current.hold.state = FS_DONE;
        end else if (!i_event.reserved) begin
          o_unexpected = 1'b1;
        end else begin
          o_dispatch_cancel = 1'b0;
          o_dispatch = 1'b1;
          current.tier = LOG_TIER_1;
          current.hold.engine = i_event.engine;
          current.hold.state = FS_DECODE;
        end
      end

      // engine result; its decisions are unloaded in every case
      EV_DECODED: begin
        o_grant_push = 1'b1;
        o_grant.bypass = 1'b0;
        o_grant.forward = 1'b0;
        if (!i_active || !found) begin
          o_unexpected = 1'b1;
        end else begin
          o_unexpected   = (current.hold.engine != i_event.engine);
          current.passes = i_event.passes;
          if (i_dropped) begin
            current.hold.state = FS_DONE;
          end else if (i_event.load_ecc) begin
            fail = 1'b1;
            fail_ecc = 1'b1;
          end else if (i_event.stopped) begin
            o_unexpected = 1'b1;
            fail = 1'b1;
          end else if (i_event.converged) begin
            o_grant.forward = 1'b1;
            current.corrected_0to1 = i_event.corrected_0to1;
            current.corrected_1to0 = i_event.corrected_1to0;
            current.hold.state = FS_CHECK;
          end else begin
            fail = 1'b1;
          end
        end
      end

      // a frame leaves the recovery queue with a slot, or without one when it was dropped
      EV_GRANT: begin
        if (!i_active || !found) begin
          o_unexpected = 1'b1;
        end else begin
          current.hold.recovery_valid = i_event.reserved;
          current.hold.recovery_slot  = i_event.recovery_slot;
          if (i_dropped) begin
            current.hold.state = FS_DONE;
          end else if (!i_event.reserved) begin
            o_unexpected = 1'b1;
          end else begin
            o_recovery_issue_push = 1'b1;
            current.hold.state = FS_QUEUED;
          end
        end
      end

      // tier 2 loads the frame from the soft stream
      EV_T2_DISPATCH: begin
        o_t2_cancel   = i_event.reserved;
        o_skip_unhold = entry.hold.skip_held;
        if (!i_active || !found) begin
          o_unexpected  = 1'b1;
          o_skip_unhold = 1'b0;
        end else if (i_dropped) begin
          o_free_push = entry.hold.skip_held;
          o_free_slot = entry.hold.hard_slot;
          current.hold.skip_held = 1'b0;
          current.hold.state = FS_DONE;
        end else if (!i_event.reserved) begin
          o_unexpected = 1'b1;
        end else if (entry.dump) begin
          // the soft stream goes to the checker as the frame's soft data
          o_t2_cancel = 1'b0;
          o_t2_dispatch = 1'b1;
          o_t2_dump = 1'b1;
          o_grant_push = 1'b1;
          o_grant.dump = 1'b1;
          current.hold.state = FS_CHECK;
        end else begin
          o_t2_cancel = 1'b0;
          o_t2_dispatch = 1'b1;
          current.hold.skip_held = 1'b0;
          current.tier2 = 1'b1;
          current.tier = LOG_TIER_2;
          current.hold.state = FS_T2;
        end
      end

      // tier-2 result; its decisions are unloaded in every case
      EV_T2_DECODED: begin
        o_grant_push = 1'b1;
        o_grant.bypass = 1'b0;
        o_grant.tier2 = 1'b1;
        o_grant.forward = 1'b0;
        if (!i_active || !found) begin
          o_unexpected = 1'b1;
        end else begin
          current.passes = i_event.passes;
          if (i_dropped) begin
            current.hold.state = FS_DONE;
          end else if (i_event.load_ecc) begin
            fail = 1'b1;
            fail_ecc = 1'b1;
          end else if (i_event.stopped) begin
            o_unexpected = 1'b1;
            fail = 1'b1;
          end else if (i_event.converged && !i_event.t2_ecc) begin
            o_grant.forward = 1'b1;
            current.corrected_0to1 = i_event.corrected_0to1;
            current.corrected_1to0 = i_event.corrected_1to0;
            current.hold.state = FS_CHECK;
          end else begin
            fail = 1'b1;
          end
        end
      end

      // output checker result; an uncorrectable word from tier 2 is not a frame-buffer error
      EV_CHECKED: begin
        if (!i_active || !found) begin
          o_unexpected = 1'b1;
        end else if (i_dropped || i_event.oc_dropped) begin
          o_unexpected = !i_dropped;
          current.hold.state = FS_DONE;
        end else if (entry.dump) begin
          // an uncorrectable word of the soft data is written as read and changes nothing here
          current.outcome = i_event.oc_bus_error ? OUT_BUS_ERROR : OUT_UNCORRECTABLE;
          current.hold.state = FS_DONE;
        end else begin
          current.miscorrection = current.miscorrection || i_event.oc_miscorrection;
          if (i_event.oc_bus_error) begin
            current.outcome = OUT_BUS_ERROR;
            current.hold.state = FS_DONE;
          end else if (i_event.oc_success) begin
            current.outcome = OUT_OK;
            current.hold.state = FS_DONE;
          end else begin
            fail = 1'b1;
            fail_ecc = i_event.oc_ecc && !current.tier2;
          end
        end
      end

      // abort or timeout: stop every unit that holds a frame
      EV_DROP: begin
        if (i_active) begin
          for (int unsigned i = 0; i < FRAMES; i++) begin
            case (i_state.frame[i].hold.state)
              FS_READ: begin
                if (i_out_valid && (i_out_slot == i_event.slot) &&
                    ((FRAMES == 1) || (i_out_frame == 1'(i))) && !i_out_taken) begin
                  o_req_withdraw = 1'b1;
                  state.frame[i].hold.state = FS_DONE;
                end else begin
                  o_chan_drop = 1'b1;
                end
              end
              FS_DECODE: o_t1_stop[i_state.frame[i].hold.engine] = 1'b1;
              FS_T2:     o_t2_stop = 1'b1;
              FS_CHECK:  o_oc_drop = 1'b1;
              default: begin
              end
            endcase
          end
        end
      end

      default: begin
        o_state_write = 1'b0;
      end
    endcase

    // A failed attempt. An uncorrectable buffer word reads the rung again once; otherwise the
    // frame climbs to its next rung, and every rung past 0 is read into a recovery slot.
    if (fail) begin
      current.passes = fail_ecc ? 8'd0 : current.passes;
      current.corrected_0to1 = '0;
      current.corrected_1to0 = '0;
      if (fail_ecc && (current.hold.rung != relaxed_rung) && (current.ecc_count == '0)) begin
        current.ecc_count = current.ecc_count + 1'b1;
        current.hold.bound = 1'b0;
        current.hold.state = FS_QUEUED;
        o_pending_push = !current.hold.recovery_valid && !other_queued;
        o_recovery_issue_push = current.hold.recovery_valid;
      end else if (fail_ecc && (current.hold.rung != relaxed_rung)) begin
        current.outcome = OUT_ECC_ERROR;
        current.hold.state = FS_DONE;
      end else if (current.hold.rung < soft_rung) begin
        current.hold.rung = current.hold.rung + RUNG_W'(1);
        current.ecc_count = '0;
        current.hold.bound = 1'b0;
        current.hold.state = current.hold.recovery_valid ? FS_QUEUED : FS_SLOT_WAIT;
        o_recovery_issue_push = current.hold.recovery_valid;
        o_slot_wait_push = !current.hold.recovery_valid;
      end else if ((current.hold.rung == soft_rung) && current.soft_valid) begin
        current.hold.rung = relaxed_rung;
        current.ecc_count = '0;
        current.hold.state = FS_T2_WAIT;
        o_t2_wait_push = 1'b1;
      end else if (current.soft_valid) begin
        current.hold.rung = relaxed_rung;
        current.outcome = OUT_UNCORRECTABLE;
        current.dump = 1'b1;
        current.hold.state = FS_T2_WAIT;
        o_t2_wait_push = 1'b1;
      end else begin
        current.hold.rung = relaxed_rung;
        current.outcome = OUT_UNCORRECTABLE;
        current.hold.state = FS_DONE;
      end
    end

    if (i_event.kind != EV_DROP) begin
      state.frame[(FRAMES>1)?index : 1'b0] = current;
    end
    o_state = state;
  end

  // tracker events: each hard read with its verdict or failure, and each success of a hard rung
  always_comb begin
    o_trk_read_valid = i_active && found && !i_dropped && (entry.hold.rung != soft_rung) &&
        ((i_event.kind == EV_VERDICT) || ((i_event.kind == EV_PLANE) && fail));
    o_trk_read.channel = i_ctx.channel;
    o_trk_read.die = i_ctx.die;
    o_trk_read.page_type = i_ctx.page.page_type;
    o_trk_read.offset = entry.offset;
    o_trk_read.ones = (i_event.kind == EV_VERDICT) ? TRK_COUNT_W'(i_event.ones) : '0;
    o_trk_read.bits = seq_payload_bits(i_ctx.meta_len) + 16'(i_dims.mb) * 16'(Z);
    o_trk_read.erased = (i_event.kind == EV_VERDICT) && !i_event.pc_ecc &&
        (i_event.verdict == PC_ERASED);
    o_trk_read.failed = (i_event.kind == EV_PLANE) || i_event.pc_ecc;

    o_trk_success_valid = i_active && found && !i_dropped && (i_event.kind == EV_CHECKED) &&
        !entry.dump && (entry.hold.rung < soft_rung) && !i_event.oc_dropped &&
        !i_event.oc_bus_error && i_event.oc_success;
    o_trk_success.channel = i_ctx.channel;
    o_trk_success.die = i_ctx.die;
    o_trk_success.page_type = i_ctx.page.page_type;
    o_trk_success.offset = entry.offset;
    o_trk_success.retry = (entry.hold.rung != '0) && (entry.hold.rung < soft_rung);
    o_trk_success.epoch = i_state.epoch;
    o_trk_success.corrected_0to1 = entry.corrected_0to1;
    o_trk_success.corrected_1to0 = entry.corrected_1to0;
  end

  // log events: a failed plane, a miscorrection and a refused soft-data write
  always_comb begin
    o_log_event = '0;
    o_log_event.slot_valid = 1'b1;
    o_log_event.slot = i_event.slot;
    o_log_event.entry.page = i_ctx.page;
    o_log_event.entry.page.frame = (FRAMES > 1) ? index : 1'b0;
    o_log_event.entry.rung = 8'(entry.hold.rung);
    o_log_event.entry.tier = entry.tier;
    o_log_valid = 1'b0;
    if ((i_event.kind == EV_PLANE) &&
        (i_event.plane_status inside {PLANE_READ_ERR, PLANE_LEN_ERR})) begin
      o_log_valid = 1'b1;
      o_log_event.entry.kind = LOG_READ_ERROR;
      o_log_event.entry.detail = 4'(i_event.plane_status);
      o_log_event.entry.tier = LOG_TIER_NONE;
    end
    if ((i_event.kind == EV_CHECKED) && i_active && found && entry.dump &&
        i_event.oc_bus_error) begin
      o_log_valid = 1'b1;
      o_log_event.entry.kind = LOG_BUS_ERROR;
      o_log_event.entry.detail = i_event.oc_decerr ? LOG_SOFT_DECERR : LOG_SOFT_SLVERR;
    end
    if ((i_event.kind == EV_CHECKED) && i_active && found && !entry.dump &&
        i_event.oc_miscorrection) begin
      o_log_valid = 1'b1;
      o_log_event.entry.kind = LOG_MISCORRECTION;
    end
    if ((i_event.kind == EV_VERDICT) && i_active && found && !i_dropped && !i_event.pc_ecc &&
        (i_event.verdict == PC_SKIP)) begin
      o_log_valid = 1'b1;
      o_log_event.entry.kind = LOG_SKIP;
      o_log_event.entry.detail = (i_event.recovery || (i_skip_held < wait_limit)) ?
          LOG_SKIP_TIER2 : LOG_SKIP_REREAD;
      o_log_event.entry.tier = LOG_TIER_NONE;
    end
  end

  // a frame that ends gives its recovery slot back; no event ends two frames holding one
  always_comb begin
    o_recovery_free = 1'b0;
    o_recovery_free_slot = '0;
    for (int unsigned i = 0; i < FRAMES; i++) begin
      slot_end[i] = i_active && (i_event.kind != EV_JOB) &&
          (o_state.frame[i].hold.state == FS_DONE) && (i_state.frame[i].hold.state != FS_DONE) &&
          o_state.frame[i].hold.recovery_valid;
      if (slot_end[i]) begin
        o_recovery_free = 1'b1;
        o_recovery_free_slot = o_state.frame[i].hold.recovery_slot;
      end
    end
  end

  cel_seq_result u_result (
      .i_kind      (i_event.kind),
      .i_slot      (i_event.slot),
      .i_active    (i_active),
      .i_dropped   (i_dropped),
      .i_ecc_failed(i_ecc_failed),
      .i_state     (o_state),
      .o_complete  (o_complete),
      .o_result    (o_result)
  );

endmodule
