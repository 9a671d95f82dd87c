module cel_oc_frames
  import cel_pkg::*;
  import cel_oc_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_alloc,
    input  cel_oc_job_t                            i_job,
    input  cel_oc_dump_job_t                       i_dump_job,
    input  logic             [OC_SOFT_BYTES_W-1:0] i_soft_bytes,
    output logic                                   o_alloc_ready,
    output logic             [     OC_FRAME_W-1:0] o_alloc_frame,
    input  logic                                   i_col_valid,
    input  cel_oc_tag_t                            i_col_tag,
    input  logic                                   i_crc_valid,
    input  logic             [     OC_FRAME_W-1:0] i_crc_frame,
    input  logic                                   i_crc_ok,
    input  logic                                   i_syndrome_valid,
    input  logic             [     OC_FRAME_W-1:0] i_syndrome_frame,
    input  logic                                   i_syndrome_zero,
    input  logic                                   i_syndrome_ecc,
    output logic             [      OC_FRAMES-1:0] o_req_open,
    output logic             [      OC_FRAMES-1:0] o_dropped,
    output cel_oc_wr_ctx_t   [      OC_FRAMES-1:0] o_wr_ctx,
    input  logic                                   i_issue,
    input  logic             [     OC_FRAME_W-1:0] i_issue_frame,
    input  logic                                   i_req_done,
    input  logic             [     OC_FRAME_W-1:0] i_req_done_frame,
    input  logic                                   i_resp,
    input  logic             [     OC_FRAME_W-1:0] i_resp_frame,
    input  logic                                   i_resp_err,
    input  logic                                   i_resp_decerr,
    input  logic                                   i_drop,
    input  logic             [         SLOT_W-1:0] i_drop_slot,
    output logic                                   o_result_valid,
    input  logic                                   i_result_ready,
    output cel_oc_result_t                         o_result,
    input  logic             [     OC_FRAME_W-1:0] i_lookup_frame,
    output logic             [         SLOT_W-1:0] o_lookup_slot,
    output logic                                   o_lookup_page_frame,
    output logic             [                7:0] o_lookup_rung
);

  // status of each frame in flight
  logic           [ OC_FRAMES-1:0]                   valid_r;
  logic           [ OC_FRAMES-1:0]                   valid_nxt;
  logic           [ OC_FRAMES-1:0]                   dropped_r;
  logic           [ OC_FRAMES-1:0]                   dropped_nxt;
  logic           [ OC_FRAMES-1:0]                   req_done_r;
  logic           [ OC_FRAMES-1:0]                   req_done_nxt;
  logic           [ OC_FRAMES-1:0]                   crc_done_r;
  logic           [ OC_FRAMES-1:0]                   crc_done_nxt;
  logic           [ OC_FRAMES-1:0]                   crc_ok_r;
  logic           [ OC_FRAMES-1:0]                   crc_ok_nxt;
  logic           [ OC_FRAMES-1:0]                   syndrome_done_r;
  logic           [ OC_FRAMES-1:0]                   syndrome_done_nxt;
  logic           [ OC_FRAMES-1:0]                   syndrome_zero_r;
  logic           [ OC_FRAMES-1:0]                   syndrome_zero_nxt;
  logic           [ OC_FRAMES-1:0]                   ecc_r;
  logic           [ OC_FRAMES-1:0]                   ecc_nxt;
  logic           [ OC_FRAMES-1:0]                   bad_last_r;
  logic           [ OC_FRAMES-1:0]                   bad_last_nxt;
  logic           [ OC_FRAMES-1:0]                   bus_err_r;
  logic           [ OC_FRAMES-1:0]                   bus_err_nxt;
  logic           [ OC_FRAMES-1:0]                   bus_decerr_r;
  logic           [ OC_FRAMES-1:0]                   bus_decerr_nxt;
  logic           [ OC_FRAMES-1:0][OC_PENDING_W-1:0] pending_r;
  logic           [ OC_FRAMES-1:0][OC_PENDING_W-1:0] pending_nxt;
  logic           [ OC_FRAMES-1:0]                   drop_hit;
  logic                                              unused_fields;

  // context of each frame in flight
  logic           [ OC_FRAMES-1:0][      SLOT_W-1:0] slot_r;
  logic           [ OC_FRAMES-1:0][             7:0] attempt_r;
  logic           [ OC_FRAMES-1:0]                   converged_r;
  cel_oc_wr_ctx_t [ OC_FRAMES-1:0]                   wr_ctx_r;

  logic           [OC_FRAME_W-1:0]                   head_r;
  logic           [OC_FRAME_W-1:0]                   head_nxt;
  logic           [OC_FRAME_W-1:0]                   tail_r;
  logic           [OC_FRAME_W-1:0]                   tail_nxt;

  // result register
  logic                                              head_done;
  logic                                              report;
  logic                                              result_valid_r;
  logic                                              result_valid_nxt;
  cel_oc_result_t                                    result_r;
  cel_oc_result_t                                    result_nxt;

  assign unused_fields = ^{i_job.code, i_job.die, i_col_tag};

  always_comb begin
    for (int unsigned f = 0; f < OC_FRAMES; f++) begin
      drop_hit[f] = i_drop && valid_r[f] && (slot_r[f] == i_drop_slot);
    end
  end

  assign head_done = valid_r[head_r] && req_done_r[head_r] && crc_done_r[head_r] &&
      syndrome_done_r[head_r] && (pending_r[head_r] == '0);
  assign report = head_done && (!result_valid_r || i_result_ready);

  always_comb begin
    valid_nxt         = valid_r;
    dropped_nxt       = dropped_r | drop_hit;
    req_done_nxt      = req_done_r;
    crc_done_nxt      = crc_done_r;
    crc_ok_nxt        = crc_ok_r;
    syndrome_done_nxt = syndrome_done_r;
    syndrome_zero_nxt = syndrome_zero_r;
    ecc_nxt           = ecc_r;
    bad_last_nxt      = bad_last_r;
    bus_err_nxt       = bus_err_r;
    bus_decerr_nxt    = bus_decerr_r;
    pending_nxt       = pending_r;
    head_nxt          = head_r;
    tail_nxt          = tail_r;

    // events of the frames in flight
    if (i_col_valid) begin
      ecc_nxt[i_col_tag.frame]      = ecc_r[i_col_tag.frame] || i_col_tag.ecc_fail;
      bad_last_nxt[i_col_tag.frame] = bad_last_r[i_col_tag.frame] || i_col_tag.bad_last;
    end
    if (i_crc_valid) begin
      crc_done_nxt[i_crc_frame] = 1'b1;
      crc_ok_nxt[i_crc_frame]   = i_crc_ok;
    end
    if (i_syndrome_valid) begin
      syndrome_done_nxt[i_syndrome_frame] = 1'b1;
      syndrome_zero_nxt[i_syndrome_frame] = i_syndrome_zero;
      ecc_nxt[i_syndrome_frame]           = ecc_nxt[i_syndrome_frame] || i_syndrome_ecc;
    end
    if (i_req_done) begin
      req_done_nxt[i_req_done_frame] = 1'b1;
    end
    // the first refused write of a frame gives its response
    if (i_resp) begin
      bus_err_nxt[i_resp_frame] = bus_err_r[i_resp_frame] || i_resp_err;
      if (!bus_err_r[i_resp_frame]) begin
        bus_decerr_nxt[i_resp_frame] = i_resp_err && i_resp_decerr;
      end
    end
    for (int unsigned f = 0; f < OC_FRAMES; f++) begin
      logic up;
      logic down;
      up   = i_issue && (i_issue_frame == OC_FRAME_W'(f));
      down = i_resp && (i_resp_frame == OC_FRAME_W'(f));
      if (up && !down) begin
        pending_nxt[f] = pending_r[f] + 1'b1;
      end else if (!up && down) begin
        pending_nxt[f] = pending_r[f] - 1'b1;
      end
    end

    // retire the oldest frame
    if (report) begin
      valid_nxt[head_r] = 1'b0;
      head_nxt = head_r + 1'b1;
    end

    // A new frame takes the entry at the tail, possibly dropped in its first cycle. A dump has
    // no syndrome or crc to wait for.
    if (i_alloc) begin
      valid_nxt[tail_r]         = 1'b1;
      dropped_nxt[tail_r]       = i_drop && (i_job.slot == i_drop_slot);
      req_done_nxt[tail_r]      = 1'b0;
      crc_done_nxt[tail_r]      = i_dump_job.dump;
      crc_ok_nxt[tail_r]        = i_dump_job.dump;
      syndrome_done_nxt[tail_r] = i_dump_job.dump;
      syndrome_zero_nxt[tail_r] = i_dump_job.dump;
      ecc_nxt[tail_r]           = 1'b0;
      bad_last_nxt[tail_r]      = 1'b0;
      bus_err_nxt[tail_r]       = 1'b0;
      bus_decerr_nxt[tail_r]    = 1'b0;
      pending_nxt[tail_r]       = '0;
      tail_nxt                  = tail_r + 1'b1;
    end
  end

  // verdict of the oldest frame; a drop in the cycle it is taken still counts
  always_comb begin
    logic dropped;
    logic syndrome_fail;
    logic crc_fail;
    dropped            = dropped_r[head_r] || drop_hit[head_r];
    syndrome_fail      = !syndrome_zero_r[head_r] || bad_last_r[head_r];
    crc_fail           = !crc_ok_r[head_r];
    result_nxt         = '0;
    result_nxt.slot    = slot_r[head_r];
    result_nxt.frame   = wr_ctx_r[head_r].frame;
    result_nxt.attempt = attempt_r[head_r];
    result_nxt.dropped = dropped;
    if (!dropped) begin
      result_nxt.syndrome_fail = syndrome_fail;
      result_nxt.crc_fail = crc_fail;
      result_nxt.ecc_fail = ecc_r[head_r];
      result_nxt.bus_error = bus_err_r[head_r];
      result_nxt.bus_decerr = bus_decerr_r[head_r];
      result_nxt.miscorrection = converged_r[head_r] && !ecc_r[head_r] &&
          (syndrome_fail || crc_fail);
      result_nxt.success = !syndrome_fail && !crc_fail && !ecc_r[head_r] && !bus_err_r[head_r];
    end
  end

  always_comb begin
    result_valid_nxt = result_valid_r && !i_result_ready;
    if (report) begin
      result_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r         <= '0;
      dropped_r       <= '0;
      req_done_r      <= '0;
      crc_done_r      <= '0;
      crc_ok_r        <= '0;
      syndrome_done_r <= '0;
      syndrome_zero_r <= '0;
      ecc_r           <= '0;
      bad_last_r      <= '0;
      bus_err_r       <= '0;
      bus_decerr_r    <= '0;
      pending_r       <= '0;
      head_r          <= '0;
      tail_r          <= '0;
      result_valid_r  <= 1'b0;
    end else begin
      valid_r         <= valid_nxt;
      dropped_r       <= dropped_nxt;
      req_done_r      <= req_done_nxt;
      crc_done_r      <= crc_done_nxt;
      crc_ok_r        <= crc_ok_nxt;
      syndrome_done_r <= syndrome_done_nxt;
      syndrome_zero_r <= syndrome_zero_nxt;
      ecc_r           <= ecc_nxt;
      bad_last_r      <= bad_last_nxt;
      bus_err_r       <= bus_err_nxt;
      bus_decerr_r    <= bus_decerr_nxt;
      pending_r       <= pending_nxt;
      head_r          <= head_nxt;
      tail_r          <= tail_nxt;
      result_valid_r  <= result_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_alloc) begin
      slot_r[tail_r]              <= i_job.slot;
      attempt_r[tail_r]           <= i_job.attempt;
      converged_r[tail_r]         <= i_job.converged && !i_dump_job.dump;
      wr_ctx_r[tail_r].data_addr  <= i_job.data_addr;
      wr_ctx_r[tail_r].meta_addr  <= i_job.meta_addr;
      wr_ctx_r[tail_r].meta_len   <= i_job.meta_len;
      wr_ctx_r[tail_r].frame      <= i_job.page.frame;
      wr_ctx_r[tail_r].dump       <= i_dump_job.dump;
      wr_ctx_r[tail_r].soft_addr  <= i_dump_job.soft_addr;
      wr_ctx_r[tail_r].soft_bytes <= i_soft_bytes;
    end
    if (report) begin
      result_r <= result_nxt;
    end
  end

  assign o_alloc_ready  = !valid_r[tail_r];
  assign o_alloc_frame  = tail_r;
  assign o_req_open     = valid_r & ~req_done_r;
  assign o_dropped      = dropped_r;
  assign o_wr_ctx       = wr_ctx_r;

  // job of one frame in flight, for the code-copy events
  assign o_lookup_slot       = slot_r[i_lookup_frame];
  assign o_lookup_page_frame = wr_ctx_r[i_lookup_frame].frame;
  assign o_lookup_rung       = attempt_r[i_lookup_frame];
  assign o_result_valid = result_valid_r;
  assign o_result       = result_r;

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_alloc |-> !valid_r[tail_r]);

  a_issue_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue |-> valid_r[i_issue_frame] && !req_done_r[i_issue_frame]
      && !dropped_r[i_issue_frame]);

  a_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_resp |-> valid_r[i_resp_frame] && pending_r[i_resp_frame] != '0);

  a_crc_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_crc_valid |-> valid_r[i_crc_frame]);

  a_syndrome_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_syndrome_valid |-> valid_r[i_syndrome_frame]);

  a_pending_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_issue |-> pending_r[i_issue_frame] != '1);

  a_result_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && !i_result_ready |=> o_result_valid && $stable(
      o_result
  ));

  a_no_silent_success :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      report && result_nxt.success |-> syndrome_zero_r[head_r] && crc_ok_r[head_r]
      && !bus_err_r[head_r] && !ecc_r[head_r] && !result_nxt.dropped);

endmodule
