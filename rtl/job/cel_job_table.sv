module cel_job_table
  import cel_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic           [         15:0] i_timeout_prescale,
    input  logic           [         15:0] i_timeout_host,
    input  logic           [         15:0] i_timeout_gc,
    input  cel_abort_cmd_t                 i_abort,
    input  logic                           i_acc_valid,
    output logic                           o_acc_ready,
    input  cel_desc_t                      i_acc_desc,
    input  logic                           i_acc_gc,
    input  cel_status_e                    i_acc_status,
    input  logic           [NUM_CODES-1:0] i_code_enabled,
    output logic                           o_inuse_inc,
    output logic           [   CODE_W-1:0] o_inuse_inc_code,
    output logic                           o_inuse_dec,
    output logic           [   CODE_W-1:0] o_inuse_dec_code,
    input  logic           [JOB_SLOTS-1:0] i_slot_draining,
    output logic                           o_alloc_valid,
    output logic           [   SLOT_W-1:0] o_alloc_slot,
    output logic                           o_push_valid,
    output logic                           o_push_read,
    output cel_read_job_t                  o_push_job,
    output logic           [JOB_SLOTS-1:0] o_killed,
    output logic           [JOB_SLOTS-1:0] o_queued_write,
    output logic           [JOB_SLOTS-1:0] o_queued_read,
    input  logic           [JOB_SLOTS-1:0] i_linked,
    input  logic                           i_enc_handed,
    input  logic           [   SLOT_W-1:0] i_enc_slot,
    input  logic                           i_rd_handed,
    input  logic           [   SLOT_W-1:0] i_rd_slot,
    output logic                           o_enc_drop,
    output logic           [   SLOT_W-1:0] o_enc_drop_slot,
    input  logic                           i_enc_done_valid,
    output logic                           o_enc_done_ready,
    input  cel_enc_done_t                  i_enc_done,
    output logic                           o_rd_drop,
    output logic           [   SLOT_W-1:0] o_rd_drop_slot,
    input  logic                           i_rd_result_valid,
    output logic                           o_rd_result_ready,
    input  cel_result_t                    i_rd_result,
    output logic                           o_cq_valid,
    input  logic                           i_cq_ready,
    output cel_result_t                    o_cq,
    input  logic                           i_post_valid,
    input  logic           [   SLOT_W-1:0] i_post_slot,
    input  logic           [   SLOT_W-1:0] i_lookup_slot,
    output logic           [         15:0] o_lookup_tag,
    output logic                           o_lookup_gc,
    input  logic           [   SLOT_W-1:0] i_log_slot,
    output logic           [         15:0] o_log_tag,
    output logic           [     SLOT_W:0] o_jobs_active,
    input  logic                           i_entry_ecc_fail,
    input  logic           [   SLOT_W-1:0] i_entry_ecc_slot,
    output logic                           o_ecc_corrected,
    output logic                           o_ecc_fail,
    output logic                           o_stamp_ecc_fail,
    output logic                           o_end_valid,
    output logic           [   SLOT_W-1:0] o_end_slot,
    output cel_status_e                    o_end_status,
    output logic           [          7:0] o_end_rung,
    output logic                           o_end_write
);

  localparam int unsigned TICK_W = 17;
  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = JOB_SLOTS / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUP);
  localparam int unsigned GROUPS_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  // per-slot state, in flops for the parallel abort compare
  logic           [JOB_SLOTS-1:0]             busy_r;
  logic           [JOB_SLOTS-1:0]             busy_nxt;
  logic           [JOB_SLOTS-1:0]             held_r;
  logic           [JOB_SLOTS-1:0]             held_nxt;
  logic           [JOB_SLOTS-1:0]             issued_r;
  logic           [JOB_SLOTS-1:0]             issued_nxt;
  logic           [JOB_SLOTS-1:0]             done_r;
  logic           [JOB_SLOTS-1:0]             done_nxt;
  logic           [JOB_SLOTS-1:0]             killed_r;
  logic           [JOB_SLOTS-1:0]             killed_nxt;
  logic           [JOB_SLOTS-1:0]             timed_out_r;
  logic           [JOB_SLOTS-1:0]             timed_out_nxt;
  logic           [JOB_SLOTS-1:0]             ecc_r;
  logic           [JOB_SLOTS-1:0]             ecc_nxt;
  logic           [JOB_SLOTS-1:0]             drop_sent_r;
  logic           [JOB_SLOTS-1:0]             drop_sent_nxt;
  logic           [JOB_SLOTS-1:0]             read_r;
  logic           [JOB_SLOTS-1:0]             gc_r;
  logic           [JOB_SLOTS-1:0]             counted_r;
  logic           [JOB_SLOTS-1:0][      15:0] tag_r;
  logic           [JOB_SLOTS-1:0][CODE_W-1:0] code_r;
  logic           [JOB_SLOTS-1:0][CHAN_W-1:0] channel_r;

  // allocation
  logic           [JOB_SLOTS-1:0]             free_map;
  logic           [   GROUPS-1:0]             group_any;
  logic           [ GROUPS_W-1:0]             group_sel;
  logic           [    GROUP-1:0]             group_bits;
  logic           [  GROUP_W-1:0]             bit_sel;
  logic                                       free_any;
  logic           [   SLOT_W-1:0]             free_slot;
  logic                                       alloc_ok_r;
  logic           [   SLOT_W-1:0]             alloc_slot_r;
  logic                                       alloc_d1_r;
  logic           [   SLOT_W-1:0]             alloc_d1_slot_r;
  logic                                       alloc_d2_r;
  logic           [   SLOT_W-1:0]             alloc_d2_slot_r;

  // acceptance
  logic           [   CODE_W-1:0]             acc_code;
  cel_status_e                                acc_status;
  logic                                       acc_good;
  logic                                       acc_room;
  logic                                       accept;
  logic                                       acc_bad_req;

  // completion sources
  logic                                       grant_enc;
  logic                                       grant_rd;
  logic                                       grant_acc;
  logic                                       scan_req;
  cel_status_e                                scan_status;
  cel_status_e                                enc_status;
  cel_status_e                                rd_status;
  logic                                       push;
  logic           [   SLOT_W-1:0]             push_slot;

  // abort commands
  cel_abort_cmd_t                             abort_r;
  logic           [JOB_SLOTS-1:0]             abort_hit;

  // timeouts
  logic           [         15:0]             prescale_r;
  logic           [   TICK_W-1:0]             tick_r;
  logic           [   SLOT_W-1:0]             scan_ptr_r;
  logic           [   SLOT_W-1:0]             s1_slot_r;
  logic                                       s1_valid_r;
  logic           [   TICK_W-1:0]             s1_stamp;
  logic                                       s1_corrected;
  logic                                       s1_uncorrectable;
  logic           [   TICK_W-1:0]             s2_stamp_r;
  logic                                       s2_corrected_r;
  logic                                       s2_uncorrectable_r;
  logic                                       s2_ecc_fail;
  logic                                       scrub;
  logic                                       stamp_we;
  logic           [   SLOT_W-1:0]             stamp_waddr;
  logic           [   TICK_W-1:0]             stamp_wdata;
  logic           [   SLOT_W-1:0]             s2_slot_r;
  logic                                       s2_valid_r;
  logic           [   TICK_W-1:0]             s2_elapsed_r;
  logic           [         15:0]             s2_limit;
  logic                                       s2_stale;
  logic                                       s2_live;
  logic                                       s2_expire;
  logic                                       s2_act;
  logic                                       s2_handing;

  // drops to the units
  logic           [JOB_SLOTS-1:0]             drop_map;
  logic           [JOB_SLOTS-1:0]             drop_search;
  logic           [   GROUPS-1:0]             drop_group_any;
  logic           [ GROUPS_W-1:0]             drop_group_sel;
  logic           [    GROUP-1:0]             drop_group_bits;
  logic           [  GROUP_W-1:0]             drop_bit_sel;
  logic                                       pick_valid_r;
  logic           [   SLOT_W-1:0]             pick_slot_r;
  logic                                       drop_now;
  logic                                       enc_drop_r;
  logic                                       rd_drop_r;
  logic           [   SLOT_W-1:0]             drop_slot_r;

  logic                                       inuse_dec_r;
  logic           [   CODE_W-1:0]             inuse_dec_code_r;
  logic           [     SLOT_W:0]             active_r;
  logic           [     SLOT_W:0]             active_nxt;
  logic                                       unused_desc;

  // Free slot search in groups of sixteen, registered. A slot stays out of the search while the
  // error log drains its events, and the log raises that bit in the cycle its busy bit falls.
  // The held bit of a killed job falls at once, and its slot stays out until the dispatch has
  // unlinked the job's queue entry.
  assign free_map = ~busy_r & ~held_r & ~i_slot_draining & ~i_linked;

  always_comb begin
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_any[g] = |free_map[g*GROUP+:GROUP];
    end
    group_sel = '0;
    for (int unsigned g = GROUPS; g > 0; g--) begin
      if (group_any[g-1]) begin
        group_sel = GROUPS_W'(g - 1);
      end
    end
    group_bits = free_map[{group_sel, GROUP_W'(0)}+:GROUP];
    bit_sel = '0;
    for (int unsigned b = GROUP; b > 0; b--) begin
      if (group_bits[b-1]) begin
        bit_sel = GROUP_W'(b - 1);
      end
    end
    free_any  = |group_any;
    free_slot = {group_sel, bit_sel};
  end

  // The search result is a cycle old, so it may name the slot taken in the previous cycle.
  // Acceptance therefore skips the cycle after each allocation.
  assign acc_room = alloc_ok_r && !alloc_d1_r;

  // acceptance, with the code enable sampled again in the cycle of o_inuse_inc
  assign acc_code = i_acc_desc.code_id[CODE_W-1:0];

  always_comb begin
    acc_status = i_acc_status;
    if ((i_acc_status == ST_OK) && !i_code_enabled[acc_code]) begin
      acc_status = ST_BAD_CODE;
    end
  end

  assign acc_good = (acc_status == ST_OK);
  assign acc_bad_req = i_acc_valid && acc_room && !acc_good;
  assign o_acc_ready = acc_room && (acc_good || grant_acc);
  assign accept = i_acc_valid && o_acc_ready;

  assign o_inuse_inc = accept && acc_good;
  assign o_inuse_inc_code = acc_code;

  assign o_push_valid = accept && acc_good;
  assign o_push_read = (i_acc_desc.opcode == OP_READ);
  assign o_push_job.slot = alloc_slot_r;
  assign o_push_job.gc = i_acc_gc;
  assign o_push_job.code = acc_code;
  assign o_push_job.channel = CHAN_W'(i_acc_desc.channel);
  assign o_push_job.die = DIE_W'(i_acc_desc.die);
  assign o_push_job.page = i_acc_desc.page;
  assign o_push_job.meta_len = i_acc_desc.meta_len[6:0];
  assign o_push_job.data_addr = i_acc_desc.data_addr;
  assign o_push_job.meta_addr = i_acc_desc.meta_addr;
  assign o_push_job.soft_addr = i_acc_desc.soft_addr;

  // One result enters the queue per cycle. Unit results go first, then refused descriptors,
  // then the scanner, which comes back on its next round when it loses.
  assign grant_enc = i_cq_ready;
  assign grant_rd = i_cq_ready && !i_enc_done_valid;
  assign grant_acc = i_cq_ready && !i_enc_done_valid && !i_rd_result_valid;
  assign o_enc_done_ready = grant_enc;
  assign o_rd_result_ready = grant_rd;

  assign enc_status = i_enc_done.dropped ?
      (timed_out_r[i_enc_done.slot] ? ST_TIMEOUT :
       ecc_r[i_enc_done.slot] ? ST_ECC_ERROR : ST_ABORTED) : i_enc_done.status;
  assign rd_status = (i_rd_result.status == ST_ABORTED) ?
      (timed_out_r[i_rd_result.slot] ? ST_TIMEOUT :
       ecc_r[i_rd_result.slot] ? ST_ECC_ERROR : ST_ABORTED) : i_rd_result.status;

  always_comb begin
    o_cq = '0;
    o_cq_valid = 1'b1;
    if (i_enc_done_valid) begin
      o_cq.slot   = i_enc_done.slot;
      o_cq.status = enc_status;
    end else if (i_rd_result_valid) begin
      o_cq = i_rd_result;
      o_cq.status = rd_status;
    end else if (acc_bad_req) begin
      o_cq.slot   = alloc_slot_r;
      o_cq.status = acc_status;
    end else if (scan_req) begin
      o_cq.slot   = s2_slot_r;
      o_cq.status = scan_status;
    end else begin
      o_cq_valid = 1'b0;
    end
  end

  assign push = o_cq_valid && i_cq_ready;
  assign push_slot = o_cq.slot;

  // Failed ends that the table decides: write jobs, jobs the scanner completes and read jobs that
  // the sequencer dropped. A read result with the sequencer's own status reaches the error log
  // through the sequencer.
  assign o_end_valid = push &&
      (i_enc_done_valid || (i_rd_result_valid ? (i_rd_result.status == ST_ABORTED) : !acc_bad_req))
      && (o_cq.status inside {ST_BUS_ERROR, ST_TIMEOUT, ST_ABORTED, ST_ECC_ERROR});
  assign o_end_slot = o_cq.slot;
  assign o_end_status = o_cq.status;
  assign o_end_rung = o_cq.rung;
  assign o_end_write = i_enc_done_valid || (!i_rd_result_valid && !read_r[s2_slot_r]);

  // abort, channel abort and flush compare against every slot
  always_comb begin
    for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
      abort_hit[s] = busy_r[s] && !done_r[s] && !killed_r[s] &&
          ((abort_r.abort_tag && (tag_r[s] == abort_r.tag)) ||
           (abort_r.abort_chan && abort_r.chan_mask[channel_r[s]]) || abort_r.flush);
    end
  end

  // timeout ticks
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prescale_r <= '0;
      tick_r <= '0;
    end else if (prescale_r >= i_timeout_prescale) begin
      prescale_r <= '0;
      tick_r <= tick_r + 1'b1;
    end else begin
      prescale_r <= prescale_r + 1'b1;
    end
  end

  // a corrected stamp of a live job is written back when no job is being accepted
  assign scrub = s2_live && s2_corrected_r && !s2_stale && !accept;
  assign stamp_we = accept || scrub;
  assign stamp_waddr = accept ? alloc_slot_r : s2_slot_r;
  assign stamp_wdata = accept ? tick_r : s2_stamp_r;

  cel_sram_secded_1r1w #(
      .WIDTH(TICK_W),
      .DEPTH(JOB_SLOTS)
  ) u_stamps (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_we           (stamp_we),
      .i_waddr        (stamp_waddr),
      .i_wdata        (stamp_wdata),
      .i_re           (1'b1),
      .i_raddr        (scan_ptr_r),
      .o_rdata        (s1_stamp),
      .o_corrected    (s1_corrected),
      .o_uncorrectable(s1_uncorrectable)
  );

  // The scanner visits one slot a cycle, so a timeout is seen at most JOB_SLOTS + 3 cycles
  // after the tick that ends it. A stamp read while its slot was being allocated is stale,
  // so that visit only acts on an abort.
  assign s2_limit = gc_r[s2_slot_r] ? i_timeout_gc : i_timeout_host;
  assign s2_stale = (alloc_d1_r && (alloc_d1_slot_r == s2_slot_r)) ||
      (alloc_d2_r && (alloc_d2_slot_r == s2_slot_r));
  assign s2_live = s2_valid_r && busy_r[s2_slot_r] && !done_r[s2_slot_r];
  assign s2_expire = s2_live && !killed_r[s2_slot_r] && !s2_stale && (s2_limit != '0) &&
      (s2_elapsed_r >= TICK_W'(s2_limit));
  assign s2_ecc_fail = s2_live && !killed_r[s2_slot_r] && !s2_stale && s2_uncorrectable_r;
  assign s2_act = s2_live && (killed_r[s2_slot_r] || s2_expire || s2_ecc_fail);
  assign s2_handing = (i_enc_handed && (i_enc_slot == s2_slot_r)) ||
      (i_rd_handed && (i_rd_slot == s2_slot_r));
  assign scan_req = s2_act && !issued_r[s2_slot_r] && !s2_handing;
  assign scan_status = (s2_expire || timed_out_r[s2_slot_r]) ? ST_TIMEOUT :
      (s2_ecc_fail || ecc_r[s2_slot_r]) ? ST_ECC_ERROR : ST_ABORTED;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_ptr_r <= '0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
    end else begin
      scan_ptr_r <= scan_ptr_r + 1'b1;
      s1_valid_r <= 1'b1;
      s2_valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    s1_slot_r <= scan_ptr_r;
    s2_slot_r <= s1_slot_r;
    s2_elapsed_r <= tick_r - s1_stamp;
    s2_stamp_r <= s1_stamp;
  end

  // stamp errors count only on a live slot, since free slots hold whatever the RAM powered up with
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s2_corrected_r     <= 1'b0;
      s2_uncorrectable_r <= 1'b0;
    end else begin
      s2_corrected_r     <= s1_corrected;
      s2_uncorrectable_r <= s1_uncorrectable;
    end
  end

  assign o_ecc_corrected = s2_live && !s2_stale && s2_corrected_r;
  assign o_ecc_fail = s2_ecc_fail || i_entry_ecc_fail;
  assign o_stamp_ecc_fail = s2_ecc_fail;

  // Killed jobs held by a unit are found by a search over all slots rather than by the scanner,
  // so that a drop follows its command within a few cycles instead of a whole scan round. The
  // search result is a cycle old, so the slot being dropped is masked out of the next search.
  assign drop_map = busy_r & ~done_r & killed_r & issued_r & ~drop_sent_r;

  always_comb begin
    drop_search = drop_map;
    if (pick_valid_r) begin
      drop_search[pick_slot_r] = 1'b0;
    end
    for (int unsigned g = 0; g < GROUPS; g++) begin
      drop_group_any[g] = |drop_search[g*GROUP+:GROUP];
    end
    drop_group_sel = '0;
    for (int unsigned g = GROUPS; g > 0; g--) begin
      if (drop_group_any[g-1]) begin
        drop_group_sel = GROUPS_W'(g - 1);
      end
    end
    drop_group_bits = drop_search[{drop_group_sel, GROUP_W'(0)}+:GROUP];
    drop_bit_sel = '0;
    for (int unsigned b = GROUP; b > 0; b--) begin
      if (drop_group_bits[b-1]) begin
        drop_bit_sel = GROUP_W'(b - 1);
      end
    end
  end

  // a pick whose job completed meanwhile is skipped
  assign drop_now = pick_valid_r && drop_map[pick_slot_r];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      enc_drop_r   <= 1'b0;
      rd_drop_r    <= 1'b0;
    end else begin
      pick_valid_r <= |drop_group_any;
      enc_drop_r   <= drop_now && !read_r[pick_slot_r];
      rd_drop_r    <= drop_now && read_r[pick_slot_r];
    end
  end

  always_ff @(posedge i_clk) begin
    pick_slot_r <= {drop_group_sel, drop_bit_sel};
    drop_slot_r <= pick_slot_r;
  end

  assign o_enc_drop = enc_drop_r;
  assign o_rd_drop = rd_drop_r;
  assign o_enc_drop_slot = drop_slot_r;
  assign o_rd_drop_slot = drop_slot_r;

  // slot state
  always_comb begin
    busy_nxt = busy_r;
    held_nxt = held_r & ~killed_r;
    issued_nxt = issued_r;
    done_nxt = done_r;
    killed_nxt = killed_r;
    timed_out_nxt = timed_out_r;
    ecc_nxt = ecc_r;
    drop_sent_nxt = drop_sent_r;

    if (accept) begin
      busy_nxt[alloc_slot_r] = 1'b1;
      held_nxt[alloc_slot_r] = acc_good;
      issued_nxt[alloc_slot_r] = 1'b0;
      done_nxt[alloc_slot_r] = 1'b0;
      killed_nxt[alloc_slot_r] = 1'b0;
      timed_out_nxt[alloc_slot_r] = 1'b0;
      ecc_nxt[alloc_slot_r] = 1'b0;
      drop_sent_nxt[alloc_slot_r] = 1'b0;
    end

    // handed on
    if (i_enc_handed) begin
      held_nxt[i_enc_slot]   = 1'b0;
      issued_nxt[i_enc_slot] = 1'b1;
    end
    if (i_rd_handed) begin
      held_nxt[i_rd_slot]   = 1'b0;
      issued_nxt[i_rd_slot] = 1'b1;
    end

    // scanner
    if (s2_expire) begin
      killed_nxt[s2_slot_r] = 1'b1;
      timed_out_nxt[s2_slot_r] = 1'b1;
    end
    if (drop_now) begin
      drop_sent_nxt[pick_slot_r] = 1'b1;
    end

    // table errors: the job is killed and completes ECC_ERROR
    if (s2_ecc_fail) begin
      killed_nxt[s2_slot_r] = 1'b1;
      ecc_nxt[s2_slot_r] = 1'b1;
    end
    if (i_entry_ecc_fail) begin
      killed_nxt[i_entry_ecc_slot] = 1'b1;
      ecc_nxt[i_entry_ecc_slot] = 1'b1;
    end

    // commands
    killed_nxt = killed_nxt | abort_hit;

    // later aborts and timeouts leave a queued completion alone
    if (push) begin
      done_nxt[push_slot] = 1'b1;
    end

    if (i_post_valid) begin
      busy_nxt[i_post_slot] = 1'b0;
    end
  end

  always_comb begin
    active_nxt = active_r;
    if (accept && !i_post_valid) begin
      active_nxt = active_r + 1'b1;
    end else if (!accept && i_post_valid) begin
      active_nxt = active_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= '0;
      held_r      <= '0;
      issued_r    <= '0;
      done_r      <= '0;
      killed_r    <= '0;
      timed_out_r <= '0;
      ecc_r       <= '0;
      drop_sent_r <= '0;
      alloc_ok_r  <= 1'b0;
      alloc_d1_r  <= 1'b0;
      alloc_d2_r  <= 1'b0;
      abort_r     <= '0;
      inuse_dec_r <= 1'b0;
      active_r    <= '0;
    end else begin
      busy_r      <= busy_nxt;
      held_r      <= held_nxt;
      issued_r    <= issued_nxt;
      done_r      <= done_nxt;
      killed_r    <= killed_nxt;
      timed_out_r <= timed_out_nxt;
      ecc_r       <= ecc_nxt;
      drop_sent_r <= drop_sent_nxt;
      alloc_ok_r  <= free_any;
      alloc_d1_r  <= accept;
      alloc_d2_r  <= alloc_d1_r;
      abort_r     <= i_abort;
      inuse_dec_r <= i_post_valid && counted_r[i_post_slot];
      active_r    <= active_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    alloc_slot_r <= free_slot;
    alloc_d1_slot_r <= alloc_slot_r;
    alloc_d2_slot_r <= alloc_d1_slot_r;
    inuse_dec_code_r <= code_r[i_post_slot];
    if (accept) begin
      read_r[alloc_slot_r] <= (i_acc_desc.opcode == OP_READ);
      gc_r[alloc_slot_r] <= i_acc_gc;
      counted_r[alloc_slot_r] <= acc_good;
      tag_r[alloc_slot_r] <= i_acc_desc.tag;
      code_r[alloc_slot_r] <= acc_code;
      channel_r[alloc_slot_r] <= CHAN_W'(i_acc_desc.channel);
    end
  end

  // allocations, a cycle late, for the error log's record of posted slots
  assign o_alloc_valid = alloc_d1_r;
  assign o_alloc_slot = alloc_d1_slot_r;

  assign o_inuse_dec = inuse_dec_r;
  assign o_inuse_dec_code = inuse_dec_code_r;
  assign o_killed = killed_r;
  assign o_queued_write = held_r & ~killed_r & ~read_r;
  assign o_queued_read = held_r & ~killed_r & read_r;
  assign o_lookup_tag = tag_r[i_lookup_slot];
  assign o_lookup_gc = gc_r[i_lookup_slot];
  assign o_log_tag = tag_r[i_log_slot];
  assign o_jobs_active = active_r;

  assign unused_desc = ^{i_acc_desc.reserved, i_acc_desc.reserved_w3, i_acc_desc.flags,
                         i_acc_desc.channel[7:CHAN_W], i_acc_desc.die[7:DIE_W],
                         i_acc_desc.meta_len[7], i_acc_desc.code_id[7:CODE_W]};

  a_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> !busy_r[alloc_slot_r] && !held_r[alloc_slot_r]);

  a_alloc_unlinked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> !i_linked[alloc_slot_r]);

  a_alloc_drained :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept |-> !i_slot_draining[alloc_slot_r]);

  a_push_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push |-> (accept && (push_slot == alloc_slot_r)) ||
      (busy_r[push_slot] && !done_r[push_slot]));

  a_enc_done_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enc_done_valid |-> busy_r[i_enc_done.slot] && issued_r[i_enc_done.slot] &&
      !done_r[i_enc_done.slot] && !read_r[i_enc_done.slot]);

  a_enc_dropped_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enc_done_valid && i_enc_done.dropped |-> killed_r[i_enc_done.slot]);

  a_rd_result_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_result_valid |-> busy_r[i_rd_result.slot] && issued_r[i_rd_result.slot] &&
      !done_r[i_rd_result.slot] && read_r[i_rd_result.slot]);

  a_rd_aborted_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_result_valid && (i_rd_result.status == ST_ABORTED) |-> killed_r[i_rd_result.slot]);

  a_post_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_post_valid |-> busy_r[i_post_slot] && done_r[i_post_slot]);

  a_handed_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_enc_handed |-> held_r[i_enc_slot] && !issued_r[i_enc_slot] && !done_r[i_enc_slot]);

  a_rd_handed_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_handed |-> held_r[i_rd_slot] && !issued_r[i_rd_slot] && !done_r[i_rd_slot]);

  // a killed job keeps its held bit for one cycle at most, wherever its entry stands
  a_killed_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (held_r & $past(held_r & killed_r)) == '0);

  a_end_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_end_valid |-> o_end_write == !read_r[o_end_slot]);

  a_direct_not_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      push && scan_req && (push_slot == s2_slot_r) |-> !issued_nxt[s2_slot_r]);

  a_drop_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      drop_now |-> killed_r[pick_slot_r] && issued_r[pick_slot_r] && !done_r[pick_slot_r] &&
      !drop_sent_r[pick_slot_r]);

  a_drop_pick_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r |-> killed_r[pick_slot_r] && issued_r[pick_slot_r]);

  a_entry_ecc_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_entry_ecc_fail |-> busy_r[i_entry_ecc_slot] && !issued_r[i_entry_ecc_slot] &&
      !done_r[i_entry_ecc_slot]);

  a_ecc_killed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ecc_r & ~killed_r) == '0);

  a_active_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(active_r) <= JOB_SLOTS);

endmodule
