module cel_enc_ctx
  import cel_pkg::*;
  import cel_enc_pkg::*;
(
    input  logic                                            i_clk,
    input  logic                                            i_rst_n,
    input  logic                                            i_job_valid,
    output logic                                            o_job_ready,
    input  cel_enc_job_t                                    i_job,
    input  cel_code_dims_t  [   NUM_CODES-1:0]              i_dims,
    input  logic            [   NUM_CODES-1:0][SHIFT_W-1:0] i_shift_a,
    input  logic            [   NUM_CODES-1:0][  ROW_W-1:0] i_row_mid,
    input  logic                                            i_drop,
    input  logic            [      SLOT_W-1:0]              i_drop_slot,
    output logic                                            o_accept,
    output logic            [       CTX_W-1:0]              o_accept_ctx,
    input  logic                                            i_start,
    input  logic                                            i_skip,
    input  logic            [       CTX_W-1:0]              i_event_ctx,
    input  logic                                            i_commit_valid,
    input  cel_enc_commit_t                                 i_commit,
    input  logic                                            i_copy_fail,
    input  logic            [       CTX_W-1:0]              i_copy_fail_ctx,
    input  logic            [NUM_CHANNELS-1:0]              i_buf_fail,
    input  logic            [NUM_CHANNELS-1:0]              i_buf_fail_slot,
    input  logic            [NUM_CHANNELS-1:0]              i_grant_req,
    input  logic            [NUM_CHANNELS-1:0]              i_grant_slot,
    output logic            [NUM_CHANNELS-1:0]              o_grant,
    input  logic            [NUM_CHANNELS-1:0]              i_present,
    input  logic            [NUM_CHANNELS-1:0]              i_present_slot,
    input  logic            [NUM_CHANNELS-1:0]              i_finish,
    input  logic            [NUM_CHANNELS-1:0]              i_finish_slot,
    input  logic            [NUM_CHANNELS-1:0]              i_sent,
    output cel_enc_ctx_t    [     NUM_CTX-1:0]              o_ctx,
    output logic            [     NUM_CTX-1:0]              o_dropped,
    output logic            [NUM_CHANNELS-1:0]              o_cand_valid,
    output logic            [NUM_CHANNELS-1:0]              o_cand_slot,
    output logic            [     NUM_CTX-1:0]              o_sendable,
    output logic            [     NUM_CTX-1:0]              o_cancel,
    output logic                                            o_done_valid,
    input  logic                                            i_done_ready,
    output cel_enc_done_t                                   o_done
);

  localparam int unsigned FRAMES_W = $clog2(FRAMES_PER_SECTOR + 1);
  localparam int unsigned META_SHIFT = $clog2(FRAMES_PER_SECTOR);

  cel_enc_ctx_state_e [     NUM_CTX-1:0]               state_r;
  cel_enc_ctx_state_e [     NUM_CTX-1:0]               state_nxt;
  logic               [     NUM_CTX-1:0]               dropped_r;
  logic               [     NUM_CTX-1:0]               dropped_nxt;
  logic               [     NUM_CTX-1:0]               presented_r;
  logic               [     NUM_CTX-1:0]               presented_nxt;
  logic               [     NUM_CTX-1:0]               err_r;
  logic               [     NUM_CTX-1:0]               err_nxt;
  logic               [     NUM_CTX-1:0]               ecc_r;
  logic               [     NUM_CTX-1:0]               ecc_nxt;
  logic               [     NUM_CTX-1:0]               ecc_hit;
  logic               [     NUM_CTX-1:0][FRAMES_W-1:0] frames_r;
  logic               [     NUM_CTX-1:0][FRAMES_W-1:0] frames_nxt;
  cel_enc_ctx_t       [     NUM_CTX-1:0]               info_r;
  cel_enc_ctx_t       [     NUM_CTX-1:0]               info_nxt;
  logic               [NUM_CHANNELS-1:0]               older_r;
  logic               [NUM_CHANNELS-1:0]               older_nxt;
  logic                                                done_valid_r;
  logic                                                done_valid_nxt;
  cel_enc_done_t                                       done_r;
  cel_enc_done_t                                       done_nxt;
  logic               [       CTX_W-1:0]               rr_r;
  logic               [       CTX_W-1:0]               rr_nxt;

  logic               [     NUM_CTX-1:0]               unpresented;
  logic               [     NUM_CTX-1:0]               droppable;
  logic               [     NUM_CTX-1:0]               drop_match;
  logic               [     NUM_CTX-1:0]               granted;
  logic               [     NUM_CTX-1:0]               presented;
  logic               [     NUM_CTX-1:0]               finished;
  logic               [     NUM_CTX-1:0]               accepted;
  logic               [     NUM_CTX-1:0]               is_done;
  logic               [     NUM_CTX-1:0]               reported;
  logic                                                report;
  logic               [       CTX_W-1:0]               report_ctx;

  logic               [      CHAN_W-1:0]               job_chan;
  logic                                                free_lo;
  logic                                                free_hi;
  logic                                                alloc_slot;
  logic               [       CTX_W-1:0]               alloc_ctx;
  cel_enc_ctx_t                                        alloc_info;
  logic               [      META_W-1:0]               meta_bytes;
  logic               [      META_W-1:0]               meta_crc_bytes;
  logic               [ META_COLS_W-1:0]               meta_cols;
  logic               [      META_W-1:0]               tail_bytes;

  for (genvar i = 0; i < NUM_CTX; i++) begin : g_flags
    assign unpresented[i] = (state_r[i] == CTX_QUEUED) || (state_r[i] == CTX_ENCODE) ||
                            (state_r[i] == CTX_READY);
    assign droppable[i] = unpresented[i] ||
        (((state_r[i] == CTX_SEND) || (state_r[i] == CTX_DONE)) && !presented_r[i]);
    assign drop_match[i] = i_drop && droppable[i] && (info_r[i].job.slot == i_drop_slot);
    assign is_done[i] = (state_r[i] == CTX_DONE);
    assign o_sendable[i] = (state_r[i] == CTX_READY) && !dropped_r[i];
    assign o_cancel[i] = drop_match[i] && (state_r[i] == CTX_SEND);
  end

  // allocation: a free slot of the job's channel
  assign job_chan = i_job.channel;
  assign free_lo = (state_r[{job_chan, 1'b0}] == CTX_FREE);
  assign free_hi = (state_r[{job_chan, 1'b1}] == CTX_FREE);
  assign o_job_ready = (free_lo || free_hi);
  assign o_accept = i_job_valid && o_job_ready;
  assign alloc_slot = !free_lo;
  assign alloc_ctx = {job_chan, alloc_slot};
  assign o_accept_ctx = alloc_ctx;

  // frame geometry from the metadata length
  assign meta_bytes = i_job.meta_len >> META_SHIFT;
  assign meta_crc_bytes = meta_bytes + META_W'(CRC_BYTES);
  assign meta_cols = META_COLS_W'((meta_crc_bytes + META_W'(COL_BYTES - 1)) >> COL_BYTES_LOG2);
  assign tail_bytes = meta_crc_bytes - (META_W'(meta_cols - 1'b1) << COL_BYTES_LOG2);

  always_comb begin
    alloc_info            = '0;
    alloc_info.job        = i_job;
    alloc_info.mb         = i_dims[i_job.code].mb;
    alloc_info.shift_a    = i_shift_a[i_job.code];
    alloc_info.row_mid    = i_row_mid[i_job.code];
    alloc_info.meta_bytes = meta_bytes;
    alloc_info.meta_cols  = meta_cols;
    alloc_info.tail_lanes = LANE_W'(tail_bytes >> 2);
  end

  // packer grants, first and last beats taken, and last beats accepted on the channel
  always_comb begin
    granted   = '0;
    presented = '0;
    finished  = '0;
    accepted  = '0;
    o_grant   = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      for (int unsigned s = 0; s < BUF_SLOTS; s++) begin
        if (i_grant_req[c] && (i_grant_slot[c] == 1'(s)) && o_sendable[BUF_SLOTS*c+s] &&
            !drop_match[BUF_SLOTS*c+s]) begin
          granted[BUF_SLOTS*c+s] = 1'b1;
          o_grant[c] = 1'b1;
        end
        if (i_present[c] && (i_present_slot[c] == 1'(s))) begin
          presented[BUF_SLOTS*c+s] = 1'b1;
        end
        if (i_finish[c] && (i_finish_slot[c] == 1'(s))) begin
          finished[BUF_SLOTS*c+s] = 1'b1;
        end
        // the channel port starts a packet only once it is empty, so the draining sector's
        // packet is the only one it still holds
        if (i_sent[c] && (state_r[BUF_SLOTS*c+s] == CTX_DRAIN)) begin
          accepted[BUF_SLOTS*c+s] = 1'b1;
        end
      end
    end
  end

  // next sector to present per channel: the older of two waiting ones
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      o_cand_valid[c] = unpresented[2*c] || unpresented[2*c+1];
      o_cand_slot[c]  = (unpresented[2*c] && unpresented[2*c+1]) ? older_r[c] : unpresented[2*c+1];
    end
  end

  always_comb begin
    older_nxt = older_r;
    if (o_accept) begin
      older_nxt[job_chan] = unpresented[{job_chan, !alloc_slot}] ? !alloc_slot : alloc_slot;
    end
  end

  // completion report, round robin over finished contexts
  always_comb begin
    report     = 1'b0;
    report_ctx = rr_r;
    for (int unsigned k = NUM_CTX; k > 0; k--) begin
      if (is_done[rr_r+CTX_W'(k-1)]) begin
        report     = 1'b1;
        report_ctx = rr_r + CTX_W'(k - 1);
      end
    end
  end

  always_comb begin
    done_valid_nxt = done_valid_r && !i_done_ready;
    done_nxt       = done_r;
    rr_nxt         = rr_r;
    reported       = '0;
    if ((!done_valid_r || i_done_ready) && report) begin
      done_valid_nxt   = 1'b1;
      done_nxt.slot    = info_r[report_ctx].job.slot;
      done_nxt.dropped = dropped_r[report_ctx] || drop_match[report_ctx];
      done_nxt.status  = ST_OK;
      if (done_nxt.dropped) begin
        done_nxt.status = ST_ABORTED;
      end else if (err_r[report_ctx]) begin
        done_nxt.status = ST_BUS_ERROR;
      end else if (ecc_r[report_ctx]) begin
        done_nxt.status = ST_ECC_ERROR;
      end
      reported[report_ctx] = 1'b1;
      rr_nxt               = report_ctx + 1'b1;
    end
  end

  // uncorrectable words of the code copy and of the output buffer
  always_comb begin
    ecc_hit = '0;
    if (i_copy_fail) begin
      ecc_hit[i_copy_fail_ctx] = 1'b1;
    end
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      for (int unsigned s = 0; s < BUF_SLOTS; s++) begin
        if (i_buf_fail[c] && (i_buf_fail_slot[c] == 1'(s))) begin
          ecc_hit[BUF_SLOTS*c+s] = 1'b1;
        end
      end
    end
  end

  // context states
  always_comb begin
    state_nxt     = state_r;
    dropped_nxt   = dropped_r | drop_match;
    presented_nxt = presented_r | presented;
    err_nxt       = err_r;
    ecc_nxt       = ecc_r | ecc_hit;
    frames_nxt    = frames_r;
    info_nxt      = info_r;

    for (int unsigned i = 0; i < NUM_CTX; i++) begin
      case (state_r[i])
        CTX_FREE: begin
          if (o_accept && (alloc_ctx == CTX_W'(i))) begin
            state_nxt[i]     = CTX_QUEUED;
            dropped_nxt[i]   = 1'b0;
            presented_nxt[i] = 1'b0;
            err_nxt[i]       = 1'b0;
            ecc_nxt[i]       = 1'b0;
            frames_nxt[i]    = '0;
            info_nxt[i]      = alloc_info;
          end
        end
        CTX_QUEUED: begin
          if (i_skip && (i_event_ctx == CTX_W'(i))) begin
            state_nxt[i] = CTX_DONE;
          end else if (i_start && (i_event_ctx == CTX_W'(i))) begin
            state_nxt[i] = CTX_ENCODE;
          end
        end
        CTX_ENCODE: begin
          if (i_commit_valid && (i_commit.ctx == CTX_W'(i))) begin
            frames_nxt[i] = frames_r[i] + 1'b1;
            err_nxt[i]    = err_r[i] || i_commit.err;
            if (32'(frames_r[i]) == FRAMES_PER_SECTOR - 1) begin
              state_nxt[i] = (dropped_nxt[i] || err_nxt[i] || ecc_nxt[i]) ? CTX_DONE : CTX_READY;
            end
          end
        end
        CTX_READY: begin
          if (granted[i]) begin
            state_nxt[i] = CTX_SEND;
          end else if (dropped_r[i]) begin
            state_nxt[i] = CTX_DONE;
          end
        end
        CTX_SEND: begin
          if (o_cancel[i]) begin
            state_nxt[i] = CTX_DONE;
          end else if (finished[i]) begin
            state_nxt[i] = CTX_DRAIN;
          end
        end
        CTX_DRAIN: begin
          if (accepted[i]) begin
            state_nxt[i] = CTX_DONE;
          end
        end
        CTX_DONE: begin
          if (reported[i]) begin
            state_nxt[i] = CTX_FREE;
          end
        end
        default: state_nxt[i] = CTX_FREE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned i = 0; i < NUM_CTX; i++) begin
        state_r[i] <= CTX_FREE;
      end
      dropped_r    <= '0;
      presented_r  <= '0;
      err_r        <= '0;
      ecc_r        <= '0;
      frames_r     <= '0;
      older_r      <= '0;
      done_valid_r <= 1'b0;
      rr_r         <= '0;
    end else begin
      state_r      <= state_nxt;
      dropped_r    <= dropped_nxt;
      presented_r  <= presented_nxt;
      err_r        <= err_nxt;
      ecc_r        <= ecc_nxt;
      frames_r     <= frames_nxt;
      older_r      <= older_nxt;
      done_valid_r <= done_valid_nxt;
      rr_r         <= rr_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    info_r <= info_nxt;
    done_r <= done_nxt;
  end

  assign o_ctx = info_r;
  assign o_dropped = dropped_r;
  assign o_done_valid = done_valid_r;
  assign o_done = done_r;

  a_done_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done
  ));

  a_start_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start || i_skip |-> state_r[i_event_ctx] == CTX_QUEUED);

  a_commit_encoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid |-> state_r[i_commit.ctx] == CTX_ENCODE);

  a_commit_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_commit_valid |-> FRAMES_W'(i_commit.frame) == frames_r[i_commit.ctx]);

  a_copy_fail_encoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_copy_fail |-> state_r[i_copy_fail_ctx] == CTX_ENCODE);

  a_cancel_unpresented :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_cancel & (presented_r | presented)) == '0);

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_check
    a_present_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_present[c] |-> state_r[BUF_SLOTS*c+32'(i_present_slot[c])] == CTX_SEND);

    a_finish_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_finish[c] |-> state_r[BUF_SLOTS*c+32'(i_finish_slot[c])] == CTX_SEND &&
        presented_r[BUF_SLOTS*c+32'(i_finish_slot[c])]);

    a_buf_fail_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_buf_fail[c] |-> state_r[BUF_SLOTS*c+32'(i_buf_fail_slot[c])] == CTX_SEND);

    a_one_sending :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(state_r[BUF_SLOTS*c] == CTX_SEND && state_r[BUF_SLOTS*c+1] == CTX_SEND));

    a_one_draining :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !(state_r[BUF_SLOTS*c] == CTX_DRAIN && state_r[BUF_SLOTS*c+1] == CTX_DRAIN));

    // without a draining sector, an accepted packet is a first frame of the sector being sent
    a_sent_packet :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_sent[c] |-> accepted[BUF_SLOTS*c+:BUF_SLOTS] != '0 ||
        (FRAMES_PER_SECTOR > 1 &&
         (state_r[BUF_SLOTS*c] == CTX_SEND || state_r[BUF_SLOTS*c+1] == CTX_SEND)));
  end

endmodule
