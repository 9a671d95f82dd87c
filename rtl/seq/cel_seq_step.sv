module cel_seq_step
  import cel_pkg::*;
  import cel_oc_pkg::*;
  import cel_seq_pkg::*;
(
    input cel_seq_event_t                i_event,
    input cel_seq_state_t                i_state,
    input cel_seq_ctx_t                  i_ctx,
    input logic                          i_active,
    input logic                          i_dropped,
    input cel_code_dims_t                i_dims,
    input logic           [OFFSET_W-1:0] i_rl_offset,
    input logic                          i_out_valid,
    input logic           [  SLOT_W-1:0] i_out_slot,
    input logic                          i_out_frame,
    input logic                          i_out_taken,

    output logic                                    o_state_write,
    output cel_seq_state_t                          o_state,
    output logic                                    o_active_set,
    output logic                                    o_complete,
    output cel_seq_result_t                         o_result,
    output logic                                    o_pending_push,
    output logic                                    o_pending_pop,
    output logic                                    o_req_write,
    output cel_chan_req_t                           o_req,
    output logic                                    o_req_withdraw,
    output logic                                    o_pc_push,
    output cel_pc_job_t                             o_pc_job,
    output logic                                    o_free_push,
    output logic               [FB_HARD_SLOT_W-1:0] o_free_slot,
    output logic                                    o_check_req_push,
    output cel_fb_rd_req_t                          o_check_req,
    output logic                                    o_grant_push,
    output cel_seq_grant_t                          o_grant,
    output logic                                    o_decode_push,
    output logic                                    o_decode_gc,
    output cel_seq_frame_ref_t                      o_decode_entry,
    output logic                                    o_dispatch,
    output logic                                    o_dispatch_cancel,
    output cel_fb_rd_req_t                          o_t1_req,
    output cel_t1_job_t                             o_t1_job,
    output logic                                    o_chan_drop,
    output logic               [        NUM_T1-1:0] o_t1_stop,
    output logic                                    o_oc_drop,
    output logic                                    o_unexpected
);

  localparam int unsigned FRAMES = FRAMES_PER_SECTOR;

  cel_seq_state_t                state;
  cel_seq_frame_t                entry;
  cel_seq_frame_t                current;
  logic                          index;
  logic                          found;
  logic                          fail;
  logic                          fail_ecc;
  logic                          other_queued;
  logic                          other_read;
  logic             [FRAMES-1:0] read_mask;
  logic             [FRAMES-1:0] unbound_mask;
  logic             [FRAMES-1:0] queued_mask;
  logic             [FRAMES-1:0] precheck_mask;
  logic             [FRAMES-1:0] done_mask;
  logic             [FRAMES-1:0] ok_frame;
  logic             [      15:0] payload_bits;
  logic             [ COL_W-1:0] kb;
  cel_page_t                     page;
  cel_fb_rd_req_t                plane_req;
  cel_seq_outcome_e              worst;
  logic                          any_miscorrection;
  logic             [RUNG_W-1:0] last_rung;
  logic                          unused_ctx;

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

  assign payload_bits = seq_payload_bits(i_ctx.meta_len);
  assign kb = i_dims.nb - COL_W'(i_dims.mb);
  assign unused_ctx = ^{i_ctx.soft_addr, i_ctx.page.frame, i_ctx.channel, i_event.channel, i_dims.count};

  assign entry = frame_of(i_state.frame, index);

  always_comb begin
    page = i_ctx.page;
    page.frame = (FRAMES > 1) ? index : 1'b0;
    plane_req.buffer.recovery = 1'b0;
    plane_req.buffer.index = FB_SLOT_W'(entry.hard_slot);
    plane_req.plane = '0;
    plane_req.payload_bits = payload_bits;
    plane_req.kb = kb;
    plane_req.mb = i_dims.mb;
    plane_req.free_at_end = 1'b1;
  end

  // frame of the event
  always_comb begin
    for (int unsigned i = 0; i < FRAMES; i++) begin
      read_mask[i] = (i_state.frame[i].state == FS_READ);
      unbound_mask[i] = read_mask[i] && !i_state.frame[i].bound;
      queued_mask[i] = (i_state.frame[i].state == FS_QUEUED);
      precheck_mask[i] = (i_state.frame[i].state == FS_PRECHECK) &&
          (i_state.frame[i].hard_slot == i_event.buffer);
    end

    index = 1'b0;
    found = 1'b0;
    case (i_event.kind)
      EV_BIND: begin
        index = pick(unbound_mask, i_state.first_out);
        found = |unbound_mask;
      end
      EV_PLANE, EV_RELEASE: begin
        index = pick(read_mask, i_state.first_out);
        found = |read_mask;
      end
      EV_VERDICT: begin
        index = pick(precheck_mask, 1'b0);
        found = |precheck_mask;
      end
      EV_ISSUE: begin
        index = !queued_mask[0];
        found = |queued_mask;
      end
      EV_DISPATCH: begin
        index = i_event.frame;
        found = (frame_of(i_state.frame, index).state == FS_DECODE_WAIT);
      end
      EV_DECODED: begin
        index = i_event.frame;
        found = (frame_of(i_state.frame, index).state == FS_DECODE);
      end
      EV_CHECKED: begin
        index = i_event.frame;
        found = (frame_of(i_state.frame, index).state == FS_CHECK);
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

  always_comb begin
    state = i_state;
    current = entry;
    other_queued = (FRAMES > 1) && (frame_of(i_state.frame, !index).state == FS_QUEUED);
    other_read = (FRAMES > 1) && (frame_of(i_state.frame, !index).state == FS_READ);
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
    o_dispatch = 1'b0;
    o_dispatch_cancel = 1'b0;
    o_chan_drop = 1'b0;
    o_t1_stop = '0;
    o_oc_drop = 1'b0;
    o_unexpected = 1'b0;

    o_req.slot = i_event.slot;
    o_req.die = i_ctx.die;
    o_req.page = page;
    o_req.offset = i_state.base_valid ? i_state.base : i_rl_offset;
    o_req.soft_count = '0;
    o_req.payload_bits = payload_bits;
    o_req.kb = kb;
    o_req.mb = i_dims.mb;

    o_pc_job.slot = i_event.slot;
    o_pc_job.code = i_ctx.code;
    o_pc_job.buffer.recovery = 1'b0;
    o_pc_job.buffer.index = FB_SLOT_W'(i_event.buffer);
    o_pc_job.plane = '0;
    o_pc_job.payload_bits = payload_bits;

    o_check_req = plane_req;
    o_t1_req = plane_req;

    o_t1_job.slot = i_event.slot;
    o_t1_job.code = i_ctx.code;
    o_t1_job.die = i_ctx.die;
    o_t1_job.page = page;
    o_t1_job.attempt = 8'(entry.rung);
    o_t1_job.payload_bits = payload_bits;

    o_grant.bypass = 1'b1;
    o_grant.engine = i_event.engine;
    o_grant.forward = 1'b1;
    o_grant.job.slot = i_event.slot;
    o_grant.job.attempt = 8'(entry.rung);
    o_grant.job.converged = 1'b1;
    o_grant.job.code = i_ctx.code;
    o_grant.job.die = i_ctx.die;
    o_grant.job.page = page;
    o_grant.job.meta_len = i_ctx.meta_len;
    o_grant.job.data_addr = i_ctx.data_addr;
    o_grant.job.meta_addr = i_ctx.meta_addr;

    o_decode_gc = i_ctx.gc;
    o_decode_entry.slot = i_event.slot;
    o_decode_entry.frame = index;

    case (i_event.kind)

      // new job: every frame waits for its rung-0 read
      EV_JOB: begin
        o_state_write = 1'b1;
        o_active_set = 1'b1;
        o_pending_push = 1'b1;
        o_unexpected = i_active;
        state.base = '0;
        state.base_valid = 1'b0;
        state.first_out = 1'b0;
        for (int unsigned i = 0; i < FRAMES; i++) begin
          state.frame[i] = '0;
          state.frame[i].state = FS_QUEUED;
          state.frame[i].outcome = OUT_OK;
        end
        current = state.frame[0];
      end

      // read request to the channel port; the first one latches the die's offset
      EV_ISSUE: begin
        o_pending_pop = 1'b1;
        if (!i_active || (!found && !i_dropped)) begin
          o_unexpected = 1'b1;
        end else if (i_dropped) begin
          for (int unsigned i = 0; i < FRAMES; i++) begin
            if (queued_mask[i]) begin
              state.frame[i].state = FS_DONE;
            end
          end
          current = state.frame[(FRAMES>1)?index : 1'b0];
        end else begin
          o_req_write = 1'b1;
          o_pending_pop = !other_queued;
          state.base = o_req.offset;
          state.base_valid = 1'b1;
          state.first_out = other_read ? !index : index;
          current.state = FS_READ;
          current.bound = 1'b0;
        end
      end

      EV_BIND: begin
        if (i_active && found && !i_dropped) begin
          current.bound = 1'b1;
          current.hard_slot = i_event.buffer;
        end
      end

      EV_PLANE: begin
        if (!i_active || !found) begin
          o_free_push = i_event.plane_held;
        end else if (i_dropped) begin
          o_free_push   = i_event.plane_held;
          current.state = FS_DONE;
        end else if ((i_event.plane_status == PLANE_OK) && i_event.plane_held) begin
          o_unexpected = !current.bound || (current.hard_slot != i_event.buffer);
          o_pc_push = 1'b1;
          current.hard_slot = i_event.buffer;
          current.state = FS_PRECHECK;
        end else begin
          // a failed plane has already given its slot back
          o_unexpected = i_event.plane_held;
          o_free_push = i_event.plane_held;
          fail = 1'b1;
        end
      end

      // drop entry of the channel port retired, always the oldest read of a dropped job
      EV_RELEASE: begin
        if (i_active && found && i_dropped) begin
          current.state = FS_DONE;
        end else begin
          o_unexpected = 1'b1;
        end
      end

      // precheck verdict
      EV_VERDICT: begin
        if (!i_active || !found) begin
          o_unexpected = 1'b1;
          o_free_push  = 1'b1;
        end else begin
          if ((current.rung == current.best_rung) || (i_event.weight < current.best_weight)) begin
            current.best_weight = i_event.weight;
            current.best_rung   = current.rung;
          end
          if (i_dropped) begin
            o_free_push   = 1'b1;
            current.state = FS_DONE;
          end else if (i_event.pc_ecc) begin
            o_free_push = 1'b1;
            fail = 1'b1;
            fail_ecc = 1'b1;
          end else if (i_event.verdict == PC_ERASED) begin
            o_free_push = 1'b1;
            current.outcome = OUT_ERASED;
            current.state = FS_DONE;
          end else if (i_event.verdict == PC_BYPASS) begin
            o_check_req_push = 1'b1;
            o_grant_push = 1'b1;
            current.state = FS_CHECK;
          end else begin
            // tier 2 is not in cel_top, so a skip is decoded by tier 1
            o_decode_push = 1'b1;
            current.state = FS_DECODE_WAIT;
          end
        end
      end

      EV_DISPATCH: begin
        o_dispatch_cancel = i_event.reserved;
        if (!i_active || !found) begin
          o_unexpected = 1'b1;
        end else if (i_dropped) begin
          o_free_push   = 1'b1;
          o_free_slot   = entry.hard_slot;
          current.state = FS_DONE;
        end else if (!i_event.reserved) begin
          o_unexpected = 1'b1;
        end else begin
          o_dispatch_cancel = 1'b0;
          o_dispatch = 1'b1;
          current.engine = i_event.engine;
          current.state = FS_DECODE;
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
          o_unexpected   = (current.engine != i_event.engine);
          current.passes = i_event.passes;
          if (i_dropped) begin
            current.state = FS_DONE;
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
            current.state = FS_CHECK;
          end else begin
            fail = 1'b1;
          end
        end
      end

      // output checker result
      EV_CHECKED: begin
        if (!i_active || !found) begin
          o_unexpected = 1'b1;
        end else if (i_dropped || i_event.oc_dropped) begin
          o_unexpected  = !i_dropped;
          current.state = FS_DONE;
        end else begin
          current.miscorrection = current.miscorrection || i_event.oc_miscorrection;
          if (i_event.oc_bus_error) begin
            current.outcome = OUT_BUS_ERROR;
            current.state   = FS_DONE;
          end else if (i_event.oc_success) begin
            current.outcome = OUT_OK;
            current.state   = FS_DONE;
          end else begin
            fail = 1'b1;
            fail_ecc = i_event.oc_ecc;
          end
        end
      end

      // abort or timeout: stop every unit that holds a frame
      EV_DROP: begin
        if (i_active) begin
          for (int unsigned i = 0; i < FRAMES; i++) begin
            case (i_state.frame[i].state)
              FS_READ: begin
                if (i_out_valid && (i_out_slot == i_event.slot) &&
                    ((FRAMES == 1) || (i_out_frame == 1'(i))) && !i_out_taken) begin
                  o_req_withdraw = 1'b1;
                  state.frame[i].state = FS_DONE;
                end else begin
                  o_chan_drop = 1'b1;
                end
              end
              FS_DECODE: o_t1_stop[i_state.frame[i].engine] = 1'b1;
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

    // a failed attempt; the later rungs of the ladder branch off here
    if (fail) begin
      current.passes = fail_ecc ? 8'd0 : current.passes;
      current.corrected_0to1 = '0;
      current.corrected_1to0 = '0;
      if (fail_ecc && (current.ecc_count == '0)) begin
        current.ecc_count = current.ecc_count + 1'b1;
        current.bound = 1'b0;
        current.state = FS_QUEUED;
        o_pending_push = !other_queued;
      end else if (fail_ecc) begin
        current.outcome = OUT_ECC_ERROR;
        current.state   = FS_DONE;
      end else begin
        current.outcome = OUT_UNCORRECTABLE;
        current.state   = FS_DONE;
      end
    end

    if (i_event.kind != EV_DROP) begin
      state.frame[(FRAMES>1)?index : 1'b0] = current;
    end
    o_state = state;
  end

  // job completion once every frame is done
  always_comb begin
    worst = OUT_OK;
    any_miscorrection = 1'b0;
    last_rung = '0;
    for (int unsigned i = 0; i < FRAMES; i++) begin
      done_mask[i] = (o_state.frame[i].state == FS_DONE);
      if (o_state.frame[i].outcome > worst) begin
        worst = o_state.frame[i].outcome;
      end
      if (o_state.frame[i].rung > last_rung) begin
        last_rung = o_state.frame[i].rung;
      end
      any_miscorrection = any_miscorrection || o_state.frame[i].miscorrection;
      o_result.passes[i] = i_dropped ? 8'd0 : o_state.frame[i].passes;
      // corrected bits count only for a frame that ends OK
      ok_frame[i] = !i_dropped && (o_state.frame[i].outcome == OUT_OK);
      o_result.corrected_0to1[i] = ok_frame[i] ? o_state.frame[i].corrected_0to1 : 16'd0;
      o_result.corrected_1to0[i] = ok_frame[i] ? o_state.frame[i].corrected_1to0 : 16'd0;
    end
    o_complete = i_active && (i_event.kind != EV_JOB) && (i_event.kind != EV_NONE) && (&done_mask);
    o_result.slot = i_event.slot;
    o_result.status = i_dropped ? ST_ABORTED : seq_status(worst);
    o_result.poison = !i_dropped && (worst == OUT_UNCORRECTABLE);
    o_result.miscorrection = !i_dropped && any_miscorrection;
    o_result.rung = last_rung;
  end

endmodule
