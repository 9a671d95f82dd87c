module cel_chan_req
  import cel_pkg::*;
  import cel_chan_pkg::*;
(
    input logic       i_clk,
    input logic       i_rst_n,
    input logic [5:0] i_credits,
    input logic       i_hold,

    input  logic           i_req_valid,
    output logic           o_req_ready,
    input  cel_chan_req_t  i_req,
    input  cel_fb_target_t i_req_target,

    output logic                o_rreq_valid,
    input  logic                i_rreq_ready,
    output logic [REQ_ID_W-1:0] o_rreq_id,
    output logic [   DIE_W-1:0] o_rreq_die,
    output logic [        31:0] o_rreq_page,
    output logic [OFFSET_W-1:0] o_rreq_offset,
    output logic [  SOFT_W-1:0] o_rreq_soft,

    input logic              i_drop,
    input logic [SLOT_W-1:0] i_drop_slot,

    input  logic                                   i_pop,
    input  logic                                   i_head_free,
    output logic                                   o_head_owed,
    output logic                                   o_release_valid,
    output logic            [          SLOT_W-1:0] o_release_slot,
    input  logic                                   i_release_take,
    input  logic                                   i_report_owed,
    input  logic            [          SLOT_W-1:0] i_report_slot,
    output cel_chan_entry_t                        o_head,
    output logic            [        REQ_ID_W-1:0] o_head_id,
    output logic            [CHAN_OUT_COUNT_W-1:0] o_count,
    output logic            [CHAN_OUT_COUNT_W-1:0] o_count_nxt
);

  // request register
  logic                                   rreq_valid_r;
  logic                                   rreq_valid_nxt;
  cel_read_req_t                          rreq_r;
  cel_read_req_t                          rreq_nxt;
  cel_chan_entry_t                        rreq_entry_r;
  cel_chan_entry_t                        rreq_entry_nxt;
  logic            [        REQ_ID_W-1:0] next_id_r;
  logic            [        REQ_ID_W-1:0] next_id_nxt;
  logic                                   req_take;
  logic                                   rreq_issue;
  logic                                   drop_pending;
  logic                                   rreq_owed_r;
  logic                                   rreq_owed_nxt;
  logic                                   push_owed;
  logic                                   rreq_released_r;

  // outstanding fifo
  cel_chan_entry_t                        entry_r        [CHAN_OUT_DEPTH];
  cel_chan_entry_t                        push_entry;
  logic            [  CHAN_OUT_PTR_W-1:0] head_r;
  logic            [  CHAN_OUT_PTR_W-1:0] head_nxt;
  logic            [  CHAN_OUT_PTR_W-1:0] tail_r;
  logic            [  CHAN_OUT_PTR_W-1:0] tail_nxt;
  logic            [CHAN_OUT_COUNT_W-1:0] count_r;
  logic            [CHAN_OUT_COUNT_W-1:0] count_nxt;
  logic            [        REQ_ID_W-1:0] head_id_r;
  logic            [        REQ_ID_W-1:0] head_id_nxt;

  // early releases of drop entries
  logic            [  CHAN_OUT_DEPTH-1:0] valid_r;
  logic            [  CHAN_OUT_DEPTH-1:0] valid_nxt;
  logic            [  CHAN_OUT_DEPTH-1:0] owed_r;
  logic            [  CHAN_OUT_DEPTH-1:0] owed_nxt;
  logic            [  CHAN_OUT_DEPTH-1:0] owed_behind;
  logic            [  CHAN_OUT_DEPTH-1:0] report_wait;
  logic                                   rreq_report_wait;
  logic                                   rreq_free;
  logic                                   behind_entry;
  logic                                   behind_any;
  logic            [  CHAN_OUT_PTR_W-1:0] behind_index;
  logic            [          SLOT_W-1:0] behind_slot;
  logic                                   head_owed;
  logic                                   release_head;
  logic            [  CHAN_OUT_PTR_W-1:0] release_index;
  logic                                   release_request;

  // A new request is taken only while the output register is empty, to keep the sequencer's ready
  // off the request path. Requests are far apart compared to a plane, so nothing is lost.
  assign req_take = i_req_valid && o_req_ready;
  assign rreq_issue = rreq_valid_r && i_rreq_ready;
  assign o_req_ready = !rreq_valid_r && !i_hold && (32'(count_r) < 32'(i_credits));
  assign drop_pending = i_drop && (i_drop_slot == rreq_entry_r.slot);

  always_comb begin
    rreq_valid_nxt = rreq_valid_r;
    rreq_nxt       = rreq_r;
    rreq_entry_nxt = rreq_entry_r;
    next_id_nxt    = next_id_r;

    if (rreq_issue) begin
      rreq_valid_nxt = 1'b0;
      next_id_nxt    = next_id_r + 1'b1;
    end

    if (drop_pending) begin
      rreq_entry_nxt.drop = 1'b1;
    end

    if (req_take) begin
      rreq_valid_nxt = 1'b1;
      rreq_nxt.id = '0;
      rreq_nxt.die = i_req.die;
      rreq_nxt.page = i_req.page;
      rreq_nxt.offset = i_req.offset;
      rreq_nxt.soft_count = i_req.soft_count;
      rreq_entry_nxt.slot = i_req.slot;
      rreq_entry_nxt.target = i_req_target;
      rreq_entry_nxt.planes = i_req.soft_count + 2'd1;
      rreq_entry_nxt.kb = i_req.kb;
      rreq_entry_nxt.payload_dwords = CHAN_DW_COUNT_W'(i_req.payload_bits >> $clog2(CHAN_DWORD_W));
      rreq_entry_nxt.total_dwords = CHAN_DW_COUNT_W'(i_req.payload_bits >> $clog2(CHAN_DWORD_W)) +
          (CHAN_DW_COUNT_W'(i_req.mb) << $clog2(CHAN_COL_DWORDS));
      rreq_entry_nxt.drop = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rreq_valid_r <= 1'b0;
      next_id_r    <= '0;
    end else begin
      rreq_valid_r <= rreq_valid_nxt;
      next_id_r    <= next_id_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rreq_r       <= rreq_nxt;
    rreq_entry_r <= rreq_entry_nxt;
  end

  // A dropped request in the output register owes its release at once, because the channel need
  // never take it. Taken later, it becomes a drop entry that owes only what is still owed.
  always_comb begin
    rreq_owed_nxt = rreq_owed_r;
    if (drop_pending && rreq_valid_r && !rreq_entry_r.drop) begin
      rreq_owed_nxt = 1'b1;
    end
    if (i_release_take && release_request) begin
      rreq_owed_nxt = 1'b0;
    end
    if (rreq_issue) begin
      rreq_owed_nxt = 1'b0;
    end
  end

  assign push_owed = (rreq_owed_r && !(i_release_take && release_request)) ||
      (drop_pending && !rreq_entry_r.drop);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rreq_owed_r <= 1'b0;
    end else begin
      rreq_owed_r <= rreq_owed_nxt;
    end
  end

  assign o_rreq_valid = rreq_valid_r;
  assign o_rreq_id = next_id_r;
  assign o_rreq_die = rreq_r.die;
  assign o_rreq_page = rreq_r.page;
  assign o_rreq_offset = rreq_r.offset;
  assign o_rreq_soft = rreq_r.soft_count;

  // outstanding fifo
  assign push_entry = '{
          slot: rreq_entry_r.slot,
          target: rreq_entry_r.target,
          planes: rreq_entry_r.planes,
          kb: rreq_entry_r.kb,
          payload_dwords: rreq_entry_r.payload_dwords,
          total_dwords: rreq_entry_r.total_dwords,
          drop: rreq_entry_r.drop || drop_pending
      };

  // drop marking reaches every entry, stale ones included, because a push rewrites the flag
  always_ff @(posedge i_clk) begin
    for (int unsigned e = 0; e < CHAN_OUT_DEPTH; e++) begin
      if (i_drop && (entry_r[e].slot == i_drop_slot)) begin
        entry_r[e].drop <= 1'b1;
      end
    end
    if (rreq_issue) begin
      entry_r[tail_r] <= push_entry;
    end
  end

  always_comb begin
    tail_nxt    = tail_r;
    head_nxt    = head_r;
    count_nxt   = count_r;
    head_id_nxt = head_id_r;
    if (rreq_issue) begin
      tail_nxt = tail_r + 1'b1;
    end
    if (i_pop) begin
      head_nxt    = head_r + 1'b1;
      head_id_nxt = head_id_r + 1'b1;
    end
    if (rreq_issue && !i_pop) begin
      count_nxt = count_r + 1'b1;
    end else if (!rreq_issue && i_pop) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_r    <= '0;
      tail_r    <= '0;
      count_r   <= '0;
      head_id_r <= '0;
    end else begin
      head_r    <= head_nxt;
      tail_r    <= tail_nxt;
      count_r   <= count_nxt;
      head_id_r <= head_id_nxt;
    end
  end

  // A drop entry owes its release from the drop on, and gives it as soon as no report of it can
  // still come: at once behind the head, and at the head once its plane is not in transfer. The
  // entry stays to absorb its planes and keep its credit, so that a dead channel does not hold
  // its jobs until a channel reset.
  always_comb begin
    valid_nxt = valid_r;
    owed_nxt  = owed_r;
    if (i_drop) begin
      for (int unsigned e = 0; e < CHAN_OUT_DEPTH; e++) begin
        if (valid_r[e] && !entry_r[e].drop && (entry_r[e].slot == i_drop_slot)) begin
          owed_nxt[e] = 1'b1;
        end
      end
    end
    if (i_release_take && !release_request) begin
      owed_nxt[release_index] = 1'b0;
    end
    if (i_pop) begin
      valid_nxt[head_r] = 1'b0;
      owed_nxt[head_r]  = 1'b0;
    end
    if (rreq_issue) begin
      valid_nxt[tail_r] = 1'b1;
      owed_nxt[tail_r]  = push_owed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      owed_r  <= '0;
    end else begin
      valid_r <= valid_nxt;
      owed_r  <= owed_nxt;
    end
  end

  // A release of the slot whose words wait in the reader for their report would fall between
  // them and the report, so it waits. Releases of other slots go ahead, whatever that plane does.
  always_comb begin
    for (int unsigned e = 0; e < CHAN_OUT_DEPTH; e++) begin
      report_wait[e] = i_report_owed && (entry_r[e].slot == i_report_slot);
    end
  end

  assign rreq_report_wait = i_report_owed && (rreq_entry_r.slot == i_report_slot);
  assign rreq_free = rreq_owed_r && !rreq_report_wait;

  // lowest owed entry behind the head, then the request register, which is behind every entry
  always_comb begin
    owed_behind = owed_r & ~report_wait;
    owed_behind[head_r] = 1'b0;
    behind_entry = |owed_behind;
    behind_index = '0;
    behind_slot = '0;
    for (int e = CHAN_OUT_DEPTH - 1; e >= 0; e--) begin
      if (owed_behind[e]) begin
        behind_index = CHAN_OUT_PTR_W'(e);
        behind_slot  = entry_r[e].slot;
      end
    end
  end

  assign head_owed = owed_r[head_r];
  assign release_head = head_owed && i_head_free;
  assign behind_any = behind_entry || rreq_free;
  assign release_request = !release_head && !behind_entry && rreq_free;
  assign release_index = release_head ? head_r : behind_index;
  assign o_head_owed = head_owed;
  assign o_release_valid = release_head || behind_any;
  assign o_release_slot = release_request ? rreq_entry_r.slot :
      (release_head ? entry_r[head_r].slot : behind_slot);

  // release given by the held request, for the assertions
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rreq_released_r <= 1'b0;
    end else if (req_take) begin
      rreq_released_r <= 1'b0;
    end else if (i_release_take && release_request) begin
      rreq_released_r <= 1'b1;
    end
  end

  assign o_head = entry_r[head_r];
  assign o_head_id = head_id_r;
  assign o_count = count_r;
  assign o_count_nxt = count_nxt;

  a_rreq_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rreq_valid && !i_rreq_ready |=> o_rreq_valid && $stable(
      o_rreq_id
  ) && $stable(
      o_rreq_page
  ) && $stable(
      o_rreq_die
  ));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) < CHAN_OUT_DEPTH);

  // requests outstanding and waiting to issue stay within the largest credit count
  a_outstanding_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) + 32'(rreq_valid_r) <= 32'((1 << $bits(
      i_credits
  )) - 1));

  a_head_id :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      head_id_r == next_id_r - REQ_ID_W'(count_r));

  a_owed_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (owed_r & ~valid_r) == '0);

  a_release_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_take && !release_request |->
      o_release_valid && owed_r[release_index] && entry_r[release_index].drop);

  // A held request that is dropped owes its release until it gives it, and an entry pushed
  // for it owes the release exactly when the register has not given it.
  a_request_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rreq_owed_r |-> rreq_valid_r && rreq_entry_r.drop);

  a_request_owed_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rreq_valid_r && rreq_entry_r.drop |-> rreq_owed_r != rreq_released_r);

  a_request_release :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_release_take && release_request |-> o_release_valid && rreq_owed_r);

  a_request_push_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rreq_issue && (rreq_entry_r.drop || drop_pending) |->
      push_owed != (rreq_released_r || (i_release_take && release_request)));

  a_request_live_push :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      rreq_issue && !rreq_entry_r.drop && !drop_pending |-> !push_owed);

  a_valid_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'($countones(
      valid_r
  )) == 32'(count_r));

  a_pop_nonempty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> count_r != '0);

  a_soft_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_req_valid |-> i_req.soft_count != '1);

  a_payload_align :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_req_valid |-> i_req.payload_bits[$clog2(
      CHAN_DWORD_W
  )-1:0] == '0);

endmodule
