module cel_chan_rd
  import cel_pkg::*;
  import cel_chan_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_chan_reset,

    input  cel_chan_entry_t                        i_head,
    input  logic            [        REQ_ID_W-1:0] i_head_id,
    input  logic            [CHAN_OUT_COUNT_W-1:0] i_count,
    input  logic            [CHAN_OUT_COUNT_W-1:0] i_count_nxt,
    output logic                                   o_pop,
    output logic                                   o_hold,
    output logic                                   o_head_free,
    input  logic                                   i_head_owed,
    input  logic                                   i_release_valid,
    input  logic            [          SLOT_W-1:0] i_release_slot,
    output logic                                   o_release_take,
    output logic                                   o_report_owed,
    output logic            [          SLOT_W-1:0] o_report_slot,

    input  logic                   i_rd_tvalid,
    output logic                   o_rd_tready,
    input  logic [CHAN_DATA_W-1:0] i_rd_tdata,
    input  logic                   i_rd_tlast,
    input  logic [   REQ_ID_W-1:0] i_rd_tid,
    input  logic [  RD_USER_W-1:0] i_rd_tuser,

    output logic                         o_fb_valid,
    input  logic                         i_fb_ready,
    output cel_plane_word_t              o_fb,
    output cel_fb_target_t               o_fb_target,
    output logic                         o_plane_done_valid,
    input  logic                         i_plane_done_ready,
    output cel_plane_done_t              o_plane_done,
    output cel_fb_target_t               o_plane_done_target,
    output logic                         o_drop_release,
    output logic            [SLOT_W-1:0] o_drop_release_slot
);

  localparam int unsigned BEAT_DWORDS = CHAN_DATA_W / CHAN_DWORD_W;
  localparam int unsigned POS_W = $clog2(CHAN_COL_DWORDS);
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam logic [CHAN_DW_COUNT_W-1:0] DW_ONE = 1;

  typedef enum logic [1:0] {
    QK_WORD    = 2'd0,
    QK_DONE    = 2'd1,
    QK_RELEASE = 2'd2
  } queue_kind_e;

  typedef struct packed {
    queue_kind_e        kind;
    logic [SLOT_W-1:0]  slot;
    cel_fb_target_t     target;
    logic [PLANE_W-1:0] plane;
    logic [COL_W-1:0]   col;
    logic               last;
    cel_plane_status_e  status;
    logic [Z-1:0]       data;
  } queue_entry_t;

  typedef enum logic [2:0] {
    RD_IDLE   = 3'd0,
    RD_ACCEPT = 3'd1,
    RD_DROP   = 3'd2,
    RD_ORPHAN = 3'd3,
    RD_END    = 3'd4,
    RD_SKIP   = 3'd5
  } rd_state_e;

  // column position of the stream while a plane is accepted
  typedef struct packed {
    logic [Z-1:0]               word;
    logic [COL_W-1:0]           col;
    logic [POS_W-1:0]           pos;
    logic                       in_payload;
    logic [CHAN_DW_COUNT_W-1:0] payload_left;
    logic [CHAN_DW_COUNT_W-1:0] left;
    logic                       emit;
    logic [Z-1:0]               emit_word;
    logic [COL_W-1:0]           emit_col;
    logic                       emit_last;
  } pack_state_t;

  // Place one dword. A column word is complete at its last lane, at the last payload dword
  // (zero padded past P) and at the end of the plane. Parity starts at column kb.
  function automatic pack_state_t pack_dword(pack_state_t state, logic [CHAN_DWORD_W-1:0] dword,
                                             logic [COL_W-1:0] kb);
    pack_state_t next;
    logic last_payload;
    logic last_dword;
    next = state;
    next.word[32'(state.pos)*CHAN_DWORD_W+:CHAN_DWORD_W] = dword;
    last_payload = state.in_payload && (state.payload_left == DW_ONE);
    last_dword = (state.left == DW_ONE);
    if ((state.pos == POS_W'(CHAN_COL_DWORDS - 1)) || last_payload || last_dword) begin
      next.emit      = 1'b1;
      next.emit_word = next.word;
      next.emit_col  = state.col;
      next.emit_last = last_dword;
      next.word      = '0;
      next.pos       = '0;
      next.col       = last_payload ? kb : state.col + 1'b1;
    end else begin
      next.pos = state.pos + 1'b1;
    end
    if (state.in_payload) begin
      next.payload_left = state.payload_left - 1'b1;
      next.in_payload   = !last_payload;
    end
    next.left = state.left - 1'b1;
    return next;
  endfunction

  // read side
  rd_state_e                              rd_state_r;
  rd_state_e                              rd_state_nxt;
  logic                                   absorb_r;
  logic                                   absorb_nxt;
  logic                                   flush_r;
  logic                                   flush_nxt;
  logic                                   cut_r;
  logic                                   cut_nxt;
  logic                                   end_live_r;
  logic                                   end_live_nxt;
  logic            [CHAN_OUT_COUNT_W-1:0] skip_left_r;
  logic            [CHAN_OUT_COUNT_W-1:0] skip_left_nxt;
  pack_state_t                            pack_r;
  pack_state_t                            pack_nxt;
  pack_state_t                            pack_a;
  pack_state_t                            pack_b;
  logic                                   read_err_r;
  logic                                   read_err_nxt;
  logic                                   len_err_r;
  logic                                   len_err_nxt;
  cel_rd_user_t                           rd_user;
  logic            [        REQ_ID_W-1:0] tid_distance;
  logic                                   beat;
  logic            [                 1:0] beat_dwords;
  logic                                   beat_short;
  logic                                   beat_long;
  // output queue
  logic                                   queue_push;
  logic                                   queue_ready;
  queue_entry_t                           queue_in;
  logic                                   queue_valid;
  logic                                   queue_pop;
  queue_entry_t                           queue_out;
  logic            [                 1:0] unused_queue_count;
  cel_chan_entry_t                        head;
  logic                                   pop;
  logic            [         PLANE_W-1:0] head_plane_r;
  logic            [         PLANE_W-1:0] head_plane_nxt;
  logic                                   head_last_plane;
  logic            [        REQ_ID_W-1:0] head_id_r;
  logic            [CHAN_OUT_COUNT_W-1:0] count_r;
  logic            [CHAN_OUT_COUNT_W-1:0] count_nxt;
  logic                                   queued_owed_r;
  logic                                   queued_owed_nxt;
  logic            [          SLOT_W-1:0] queued_slot_r;
  logic                                   sent_owed_r;
  logic                                   sent_owed_nxt;
  logic            [          SLOT_W-1:0] sent_slot_r;
  logic            [         PLANE_W-1:0] sent_plane_r;

  assign head = i_head;
  assign head_id_r = i_head_id;
  assign count_r = i_count;
  assign count_nxt = i_count_nxt;
  assign head_last_plane = (head_plane_r == head.planes - 2'd1);
  assign o_pop = pop;
  assign o_hold = (rd_state_r == RD_SKIP) || flush_r;

  // the head can release early while no plane of it is in transfer or about to start
  assign o_head_free = !cut_r && ((rd_state_r == RD_DROP) || (rd_state_r == RD_ORPHAN) ||
                                  ((rd_state_r == RD_IDLE) && (!i_rd_tvalid || absorb_r)));

  // read stream

  assign rd_user = cel_rd_user_t'(i_rd_tuser);
  assign tid_distance = i_rd_tid - head_id_r;
  assign beat = i_rd_tvalid && o_rd_tready;
  assign o_rd_tready = i_rst_n && (absorb_r || (rd_state_r == RD_DROP) ||
                                   (rd_state_r == RD_ORPHAN) ||
                                   ((rd_state_r == RD_ACCEPT) && queue_ready));

  // dwords of this beat that belong to the plane; none once the length is reached
  assign beat_dwords = (pack_r.left >= CHAN_DW_COUNT_W'(BEAT_DWORDS)) ? 2'(BEAT_DWORDS) :
      2'(pack_r.left);
  assign beat_short = i_rd_tlast && (pack_r.left > CHAN_DW_COUNT_W'(beat_dwords));
  assign beat_long = (beat_dwords == '0);

  always_comb begin
    pack_a = pack_r;
    pack_a.emit = 1'b0;
    if (beat_dwords != '0) begin
      pack_a = pack_dword(pack_a, i_rd_tdata[0+:CHAN_DWORD_W], head.kb);
    end
    pack_b = pack_a;
    if (beat_dwords == 2'd2) begin
      pack_b = pack_dword(pack_a, i_rd_tdata[CHAN_DWORD_W+:CHAN_DWORD_W], head.kb);
      pack_b.emit = pack_a.emit || pack_b.emit;
      if (pack_a.emit) begin
        pack_b.emit_word = pack_a.emit_word;
        pack_b.emit_col  = pack_a.emit_col;
        pack_b.emit_last = pack_a.emit_last;
      end
    end
  end

  always_comb begin
    rd_state_nxt    = rd_state_r;
    absorb_nxt      = absorb_r;
    flush_nxt       = flush_r;
    cut_nxt         = cut_r;
    end_live_nxt    = end_live_r;
    skip_left_nxt   = skip_left_r;
    pack_nxt        = pack_r;
    read_err_nxt    = read_err_r;
    len_err_nxt     = len_err_r;
    head_plane_nxt  = head_plane_r;
    pop             = 1'b0;
    queue_push      = 1'b0;
    queue_in        = '0;
    queue_in.slot   = head.slot;
    queue_in.target = head.target;
    queue_in.plane  = head_plane_r;

    case (rd_state_r)
      // look at the id of a first beat, the beat is taken in the next state
      RD_IDLE: begin
        if (i_rd_tvalid && !absorb_r) begin
          if (32'(tid_distance) >= 32'(count_r)) begin
            rd_state_nxt = RD_ORPHAN;
          end else if (tid_distance != '0) begin
            rd_state_nxt  = RD_SKIP;
            skip_left_nxt = CHAN_OUT_COUNT_W'(tid_distance);
          end else if (head.drop) begin
            rd_state_nxt = RD_DROP;
          end else begin
            rd_state_nxt          = RD_ACCEPT;
            pack_nxt              = '0;
            pack_nxt.in_payload   = 1'b1;
            pack_nxt.payload_left = head.payload_dwords;
            pack_nxt.left         = head.total_dwords;
            read_err_nxt          = 1'b0;
            len_err_nxt           = 1'b0;
          end
        end
      end

      RD_ACCEPT: begin
        if (beat) begin
          pack_nxt = pack_b;
          pack_nxt.emit = 1'b0;
          if (rd_user.read_error || (rd_user.plane != head_plane_r)) begin
            read_err_nxt = 1'b1;
          end
          if (beat_short || beat_long) begin
            len_err_nxt = 1'b1;
          end
          if (pack_b.emit) begin
            queue_push    = 1'b1;
            queue_in.kind = QK_WORD;
            queue_in.col  = pack_b.emit_col;
            queue_in.last = pack_b.emit_last;
            queue_in.data = pack_b.emit_word;
          end
          if (i_rd_tlast) begin
            rd_state_nxt = RD_END;
            end_live_nxt = 1'b1;
          end
        end
      end

      RD_DROP: begin
        if (beat && i_rd_tlast) begin
          rd_state_nxt = RD_END;
          end_live_nxt = 1'b0;
        end
      end

      RD_ORPHAN: begin
        if (beat && i_rd_tlast) begin
          rd_state_nxt = RD_IDLE;
        end
      end

      // Report the plane, and retire the entry after its last plane. An entry whose last plane
      // is reported gets no release, even when it was dropped during that plane, so that the
      // sequencer sees exactly one end for every read.
      RD_END: begin
        if (queue_ready) begin
          rd_state_nxt = RD_IDLE;
          if (end_live_r) begin
            queue_push      = 1'b1;
            queue_in.kind   = QK_DONE;
            queue_in.status = read_err_r ? PLANE_READ_ERR : (len_err_r ? PLANE_LEN_ERR : PLANE_OK);
          end else begin
            queue_push    = head_last_plane && i_head_owed;
            queue_in.kind = QK_RELEASE;
          end
          if (head_last_plane) begin
            pop            = 1'b1;
            head_plane_nxt = '0;
          end else begin
            head_plane_nxt = head_plane_r + 1'b1;
          end
        end
      end

      // Retire entries from the head: live planes skipped, drop entries released. A live plane
      // cut by a channel reset is reported first, even when its entry was dropped meanwhile,
      // because the frame buffer closes a plane only at its report.
      RD_SKIP: begin
        if (skip_left_r == '0) begin
          rd_state_nxt = RD_IDLE;
        end else if (queue_ready) begin
          queue_push = 1'b1;
          if (head.drop && !cut_r) begin
            queue_push     = i_head_owed;
            queue_in.kind  = QK_RELEASE;
            pop            = 1'b1;
            head_plane_nxt = '0;
          end else begin
            queue_in.kind   = QK_DONE;
            queue_in.status = PLANE_SKIPPED;
            cut_nxt         = 1'b0;
            if (head_last_plane) begin
              pop            = 1'b1;
              head_plane_nxt = '0;
            end else begin
              head_plane_nxt = head_plane_r + 1'b1;
            end
          end
          if (pop) begin
            skip_left_nxt = skip_left_r - 1'b1;
          end
        end
      end

      default: begin
        rd_state_nxt = RD_IDLE;
      end
    endcase

    // the rest of a plane after a channel reset is taken and thrown away
    if (absorb_r && i_rd_tvalid && i_rd_tlast) begin
      absorb_nxt = 1'b0;
    end

    // A skip started by a channel reset counts down every pop, the end of a plane included
    if (flush_r && pop && (rd_state_r != RD_SKIP)) begin
      skip_left_nxt = skip_left_r - 1'b1;
    end
    if ((rd_state_r == RD_END) && flush_r && (rd_state_nxt == RD_IDLE)) begin
      rd_state_nxt = RD_SKIP;
    end
    if ((rd_state_r == RD_SKIP) && (skip_left_r == '0)) begin
      flush_nxt = 1'b0;
    end

    // Early release, in a cycle the queue has no other use for. The request side offers none of
    // the slot whose queued words still wait for their report.
    o_release_take = 1'b0;
    if (!queue_push && queue_ready && i_release_valid) begin
      o_release_take = 1'b1;
      queue_push     = 1'b1;
      queue_in.kind  = QK_RELEASE;
      queue_in.slot  = i_release_slot;
    end

    // Channel reset: every entry retires through the skip state, the one issued in this cycle
    // included. A plane whose last beat has been taken is still reported with its own status,
    // and the rest of a plane in transfer is absorbed.
    if (i_chan_reset) begin
      flush_nxt     = 1'b1;
      skip_left_nxt = count_nxt;
      if (rd_state_nxt != RD_END) begin
        rd_state_nxt = RD_SKIP;
      end
      if (((rd_state_r == RD_ACCEPT) || (rd_state_r == RD_DROP) || (rd_state_r == RD_ORPHAN)) &&
          !(beat && i_rd_tlast)) begin
        absorb_nxt = 1'b1;
      end
      if ((rd_state_r == RD_ACCEPT) && !(beat && i_rd_tlast)) begin
        cut_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_state_r   <= RD_IDLE;
      absorb_r     <= 1'b0;
      flush_r      <= 1'b0;
      cut_r        <= 1'b0;
      end_live_r   <= 1'b0;
      skip_left_r  <= '0;
      head_plane_r <= '0;
      read_err_r   <= 1'b0;
      len_err_r    <= 1'b0;
    end else begin
      rd_state_r   <= rd_state_nxt;
      absorb_r     <= absorb_nxt;
      flush_r      <= flush_nxt;
      cut_r        <= cut_nxt;
      end_live_r   <= end_live_nxt;
      skip_left_r  <= skip_left_nxt;
      head_plane_r <= head_plane_nxt;
      read_err_r   <= read_err_nxt;
      len_err_r    <= len_err_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pack_r <= pack_nxt;
  end

  // output queue

  cel_fifo #(
      .WIDTH($bits(queue_entry_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(queue_push),
      .o_ready(queue_ready),
      .i_data (queue_in),
      .o_valid(queue_valid),
      .i_ready(queue_pop),
      .o_data (queue_out),
      .o_count(unused_queue_count)
  );

  assign queue_pop = queue_valid && ((queue_out.kind == QK_RELEASE) ||
                                     ((queue_out.kind == QK_WORD) && i_fb_ready) ||
                                     ((queue_out.kind == QK_DONE) && i_plane_done_ready));

  assign o_fb_valid = queue_valid && (queue_out.kind == QK_WORD);
  assign o_fb.slot = queue_out.slot;
  assign o_fb.plane = queue_out.plane;
  assign o_fb.col = queue_out.col;
  assign o_fb.last = queue_out.last;
  assign o_fb.data = queue_out.data;
  assign o_fb_target = queue_out.target;
  assign o_plane_done_valid = queue_valid && (queue_out.kind == QK_DONE);
  assign o_plane_done.slot = queue_out.slot;
  assign o_plane_done.plane = queue_out.plane;
  assign o_plane_done.status = queue_out.status;
  assign o_plane_done_target = queue_out.target;
  assign o_drop_release = queue_valid && (queue_out.kind == QK_RELEASE);
  assign o_drop_release_slot = queue_out.slot;

  // reports owed for words queued and words sent
  always_comb begin
    queued_owed_nxt = queued_owed_r;
    sent_owed_nxt   = sent_owed_r;
    if (queue_push && (queue_in.kind == QK_WORD)) begin
      queued_owed_nxt = 1'b1;
    end
    if (queue_push && (queue_in.kind == QK_DONE)) begin
      queued_owed_nxt = 1'b0;
    end
    if (o_fb_valid && i_fb_ready) begin
      sent_owed_nxt = 1'b1;
    end
    if (o_plane_done_valid && i_plane_done_ready) begin
      sent_owed_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queued_owed_r <= 1'b0;
      sent_owed_r   <= 1'b0;
    end else begin
      queued_owed_r <= queued_owed_nxt;
      sent_owed_r   <= sent_owed_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (queue_push && (queue_in.kind == QK_WORD)) begin
      queued_slot_r <= queue_in.slot;
    end
  end

  assign o_report_owed = queued_owed_r;
  assign o_report_slot = queued_slot_r;

  always_ff @(posedge i_clk) begin
    if (o_fb_valid && i_fb_ready) begin
      sent_slot_r  <= o_fb.slot;
      sent_plane_r <= o_fb.plane;
    end
  end

  // handshakes
  a_fb_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fb_valid && !i_fb_ready |=> o_fb_valid && $stable(
      o_fb
  ));

  a_done_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_plane_done_valid && !i_plane_done_ready |=> o_plane_done_valid && $stable(
      o_plane_done
  ));

  // invariants
  a_skip_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) skip_left_r <= count_r);

  a_head_plane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r != '0 |-> head_plane_r < head.planes);

  a_one_output :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {o_fb_valid, o_plane_done_valid, o_drop_release}
  ));

  // A plane with words queued keeps a state that reports it, and no entry of its slot is
  // released before the report. At the ports, words of a plane are followed by its report
  // before any other word or report and before any release of its slot.
  a_report_owed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queued_owed_r |->
      (rd_state_r == RD_ACCEPT) || ((rd_state_r == RD_END) && end_live_r) || cut_r);

  a_release_after_report :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_push && (queue_in.kind == QK_RELEASE) |->
      !queued_owed_r || (queue_in.slot != queued_slot_r));

  a_report_queued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      sent_owed_r |-> queued_owed_r || queue_valid);

  a_word_same_plane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fb_valid && sent_owed_r |-> (o_fb.slot == sent_slot_r) && (o_fb.plane == sent_plane_r));

  a_done_same_plane :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_plane_done_valid && sent_owed_r |->
      (o_plane_done.slot == sent_slot_r) && (o_plane_done.plane == sent_plane_r));

  a_release_after_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_drop_release |-> !sent_owed_r || (o_drop_release_slot != sent_slot_r));

  a_cut_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cut_r |-> (rd_state_r == RD_SKIP) && (skip_left_r != '0));
endmodule
