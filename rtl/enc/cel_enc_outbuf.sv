module cel_enc_outbuf
  import cel_pkg::*;
  import cel_enc_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_pay_wr_valid,
    input  cel_enc_buf_wr_t                 i_pay_wr,
    input  logic                            i_par_wr_valid,
    input  cel_enc_buf_wr_t                 i_par_wr,
    input  cel_enc_ctx_t    [BUF_SLOTS-1:0] i_ctx,
    input  logic                            i_cand_valid,
    input  logic                            i_cand_slot,
    input  logic            [BUF_SLOTS-1:0] i_sendable,
    input  logic            [BUF_SLOTS-1:0] i_cancel,
    output logic                            o_grant_req,
    output logic                            o_grant_slot,
    input  logic                            i_grant,
    output logic                            o_present,
    output logic                            o_present_slot,
    output logic                            o_finish,
    output logic                            o_finish_slot,
    output logic                            o_ecc_corrected,
    output logic                            o_ecc_fail,
    output logic                            o_ecc_fail_slot,
    output logic                            o_cw_valid,
    input  logic                            i_cw_ready,
    output cel_cw_beat_t                    o_cw
);

  localparam int unsigned QUEUE_DEPTH = 2;

  typedef struct packed {
    logic               slot;
    logic [FRAME_W-1:0] frame;
    logic               first;
    logic               last_word;
    logic               last_frame;
    logic               ecc_fail;
  } word_tag_t;

  // buffer rams, one per slot and frame so that a frame's parity and the next frame's payload
  // are written in the same cycle
  logic         [ BUF_SLOTS-1:0][FRAMES_PER_SECTOR-1:0][Z-1:0] ram_rdata;
  logic         [ BUF_SLOTS-1:0][FRAMES_PER_SECTOR-1:0]        ram_corrected;
  logic         [ BUF_SLOTS-1:0][FRAMES_PER_SECTOR-1:0]        ram_uncorrectable;

  logic                                                        rd_valid_r;
  logic                                                        rd_valid_nxt;
  logic                                                        rd_slot_r;
  logic                                                        rd_slot_nxt;
  logic                                                        rd_granted_r;
  logic                                                        rd_granted_nxt;
  logic                                                        rd_issued_r;
  logic                                                        rd_issued_nxt;
  logic         [   FRAME_W-1:0]                               rd_frame_r;
  logic         [   FRAME_W-1:0]                               rd_frame_nxt;
  logic         [BUF_ADDR_W-1:0]                               rd_word_r;
  logic         [BUF_ADDR_W-1:0]                               rd_word_nxt;
  logic                                                        inflight_r;
  logic                                                        inflight_nxt;
  word_tag_t                                                   inflight_tag_r;
  word_tag_t                                                   inflight_tag_nxt;

  logic         [           1:0]                               q_count_r;
  logic         [           1:0]                               q_count_nxt;
  logic         [         Z-1:0]                               q_data_r          [QUEUE_DEPTH];
  logic         [         Z-1:0]                               q_data_nxt        [QUEUE_DEPTH];
  word_tag_t                                                   q_tag_r           [QUEUE_DEPTH];
  word_tag_t                                                   q_tag_nxt         [QUEUE_DEPTH];

  logic         [    BEAT_W-1:0]                               beat_r;
  logic         [    BEAT_W-1:0]                               beat_nxt;
  logic                                                        out_valid_r;
  logic                                                        out_valid_nxt;
  cel_cw_beat_t                                                out_r;
  cel_cw_beat_t                                                out_nxt;
  logic                                                        out_first_r;
  logic                                                        out_first_nxt;
  logic                                                        out_job_last_r;
  logic                                                        out_job_last_nxt;
  logic                                                        out_slot_r;
  logic                                                        out_slot_nxt;
  logic                                                        out_poison_r;
  logic                                                        out_poison_nxt;

  logic         [BUF_ADDR_W-1:0]                               rd_words;
  logic                                                        rd_last_word;
  logic                                                        rd_last_frame;
  logic                                                        cancel;
  logic                                                        flush;
  logic                                                        issue;
  logic                                                        head_ungranted;
  logic                                                        out_take;
  logic                                                        out_free;
  logic                                                        load;
  logic                                                        pop;
  logic                                                        push;
  logic         [         Z-1:0]                               push_data;
  word_tag_t                                                   push_tag;
  logic         [      BEAT_W:0]                               head_beats;
  logic                                                        word_done;
  logic         [           1:0]                               q_kept;
  cel_page_t                                                   head_page;

  for (genvar s = 0; s < BUF_SLOTS; s++) begin : g_slot
    for (genvar f = 0; f < FRAMES_PER_SECTOR; f++) begin : g_frame
      localparam logic SLOT_ID = (s == 1);

      logic                  pay_hit;
      logic                  par_hit;
      logic                  we;
      logic [BUF_ADDR_W-1:0] waddr;
      logic [         Z-1:0] wdata;
      logic                  re;

      assign pay_hit = i_pay_wr_valid && (i_pay_wr.ctx[0] == SLOT_ID) && (32'(i_pay_wr.frame) == f);
      assign par_hit = i_par_wr_valid && (i_par_wr.ctx[0] == SLOT_ID) && (32'(i_par_wr.frame) == f);
      assign we = pay_hit || par_hit;
      assign waddr = par_hit ? i_par_wr.addr : i_pay_wr.addr;
      assign wdata = par_hit ? i_par_wr.data : i_pay_wr.data;
      assign re = issue && (rd_slot_r == SLOT_ID) && (32'(rd_frame_r) == f);

      cel_sram_secded_1r1w #(
          .WIDTH(Z),
          .DEPTH(BUF_DEPTH)
      ) u_ram (
          .i_clk          (i_clk),
          .i_rst_n        (i_rst_n),
          .i_we           (we),
          .i_waddr        (waddr),
          .i_wdata        (wdata),
          .i_re           (re),
          .i_raddr        (rd_word_r),
          .o_rdata        (ram_rdata[s][f]),
          .o_corrected    (ram_corrected[s][f]),
          .o_uncorrectable(ram_uncorrectable[s][f])
      );

      a_one_writer :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pay_hit && par_hit));
    end
  end

  // read side: the granted sector, then a look-ahead into the next one
  assign rd_words = BUF_ADDR_W'(DATA_COLS) + BUF_ADDR_W'(i_ctx[rd_slot_r].meta_cols) +
                    BUF_ADDR_W'(i_ctx[rd_slot_r].mb);
  assign rd_last_word = (rd_word_r == rd_words - 1'b1);
  assign rd_last_frame = (32'(rd_frame_r) == FRAMES_PER_SECTOR - 1);

  // A sector dropped while it was being looked ahead leaves the queue, and so does a granted
  // sector whose first beat a drop withdraws before the channel port has taken it.
  assign cancel = out_valid_r && out_first_r && i_cancel[out_slot_r];
  assign flush = rd_valid_r && ((!rd_granted_r && !i_sendable[rd_slot_r]) || cancel);
  assign issue = rd_valid_r && !rd_issued_r && !flush &&
                 ((q_count_r + 2'(inflight_r)) < 2'(QUEUE_DEPTH));

  always_comb begin
    rd_valid_nxt     = rd_valid_r;
    rd_slot_nxt      = rd_slot_r;
    rd_granted_nxt   = rd_granted_r;
    rd_issued_nxt    = rd_issued_r;
    rd_frame_nxt     = rd_frame_r;
    rd_word_nxt      = rd_word_r;
    inflight_nxt     = issue;
    inflight_tag_nxt = inflight_tag_r;

    if (!rd_valid_r) begin
      if (i_cand_valid && i_sendable[i_cand_slot]) begin
        rd_valid_nxt   = 1'b1;
        rd_slot_nxt    = i_cand_slot;
        rd_granted_nxt = 1'b0;
        rd_issued_nxt  = 1'b0;
        rd_frame_nxt   = '0;
        rd_word_nxt    = '0;
      end
    end else if (flush) begin
      rd_valid_nxt = 1'b0;
    end else begin
      if (issue) begin
        inflight_tag_nxt.slot       = rd_slot_r;
        inflight_tag_nxt.frame      = rd_frame_r;
        inflight_tag_nxt.first      = (rd_word_r == '0) && (rd_frame_r == '0);
        inflight_tag_nxt.last_word  = rd_last_word;
        inflight_tag_nxt.last_frame = rd_last_frame;
        inflight_tag_nxt.ecc_fail   = 1'b0;
        rd_word_nxt                 = rd_word_r + 1'b1;
        if (rd_last_word) begin
          rd_word_nxt  = '0;
          rd_frame_nxt = rd_frame_r + 1'b1;
          if (rd_last_frame) begin
            rd_issued_nxt = 1'b1;
          end
        end
      end
      if (load && head_ungranted) begin
        rd_granted_nxt = 1'b1;
      end
      if (rd_issued_r && rd_granted_r) begin
        rd_valid_nxt = 1'b0;
      end
    end
  end

  // beat side
  assign head_ungranted = rd_valid_r && !rd_granted_r && (q_tag_r[0].slot == rd_slot_r);
  assign out_take = o_cw_valid && i_cw_ready;
  assign out_free = !out_valid_r || out_take;
  assign o_grant_req = (q_count_r != '0) && head_ungranted && q_tag_r[0].first &&
                       out_free && !flush;
  assign o_grant_slot = q_tag_r[0].slot;
  assign load = (q_count_r != '0) && out_free && !flush &&
                (head_ungranted ? (q_tag_r[0].first && i_grant) : 1'b1);

  // the last word of a frame holds tail_lanes 32-bit lanes
  assign head_beats = q_tag_r[0].last_word ? (BEAT_W + 1)'((i_ctx[q_tag_r[0].slot].tail_lanes + 1'b1) >> 1)
                                           : (BEAT_W + 1)'(BEATS_PER_WORD);
  assign word_done = ((BEAT_W + 1)'(beat_r) == head_beats - 1'b1);
  assign pop = load && word_done;

  always_comb begin
    head_page       = i_ctx[q_tag_r[0].slot].job.page;
    head_page.frame = (q_tag_r[0].frame != '0);
  end

  always_comb begin
    out_valid_nxt    = out_valid_r && !out_take && !cancel;
    out_nxt          = out_r;
    out_first_nxt    = out_first_r;
    out_job_last_nxt = out_job_last_r;
    out_slot_nxt     = out_slot_r;
    out_poison_nxt   = out_poison_r;
    beat_nxt         = beat_r;

    // the rest of a withdrawn first word is thrown away with the queue
    if (cancel) begin
      beat_nxt = '0;
    end

    if (load) begin
      out_valid_nxt     = 1'b1;
      out_nxt.data      = q_data_r[0][CHAN_DATA_W*32'(beat_r)+:CHAN_DATA_W];
      out_nxt.last      = q_tag_r[0].last_word && word_done;
      out_nxt.keep      = '1;
      out_nxt.user.die  = i_ctx[q_tag_r[0].slot].job.die;
      out_nxt.user.page = head_page;
      if (q_tag_r[0].last_word && word_done && i_ctx[q_tag_r[0].slot].tail_lanes[0]) begin
        out_nxt.keep = 8'h0F;
      end
      out_first_nxt       = head_ungranted;
      out_job_last_nxt    = q_tag_r[0].last_word && q_tag_r[0].last_frame && word_done;
      out_slot_nxt        = q_tag_r[0].slot;
      beat_nxt            = word_done ? '0 : beat_r + 1'b1;

      // a failed word poisons the last beat of its packet and of every later packet of the sector
      out_poison_nxt      = (out_poison_r && !q_tag_r[0].first) || q_tag_r[0].ecc_fail;
      out_nxt.user.poison = out_poison_nxt && out_nxt.last;
    end
  end

  // word queue: pop, drop the look-ahead on a flush, then take the returning word
  assign push = inflight_r && !(flush && (inflight_tag_r.slot == rd_slot_r));
  assign push_data = ram_rdata[inflight_tag_r.slot][inflight_tag_r.frame];

  always_comb begin
    push_tag          = inflight_tag_r;
    push_tag.ecc_fail = ram_uncorrectable[inflight_tag_r.slot][inflight_tag_r.frame];
  end

  always_comb begin
    q_data_nxt = q_data_r;
    q_tag_nxt  = q_tag_r;
    q_kept     = q_count_r - 2'(pop);

    if (pop) begin
      q_data_nxt[0] = q_data_r[1];
      q_tag_nxt[0]  = q_tag_r[1];
    end

    if (flush) begin
      if (q_kept != '0 && q_tag_nxt[0].slot == rd_slot_r) begin
        q_kept = '0;
      end else if (q_kept == 2'd2 && q_tag_nxt[1].slot == rd_slot_r) begin
        q_kept = 2'd1;
      end
    end

    q_count_nxt = q_kept;
    if (push) begin
      q_data_nxt[q_kept[0]] = push_data;
      q_tag_nxt[q_kept[0]]  = push_tag;
      q_count_nxt           = q_kept + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r     <= 1'b0;
      rd_granted_r   <= 1'b0;
      rd_issued_r    <= 1'b0;
      inflight_r     <= 1'b0;
      q_count_r      <= '0;
      beat_r         <= '0;
      out_valid_r    <= 1'b0;
      out_first_r    <= 1'b0;
      out_job_last_r <= 1'b0;
      out_poison_r   <= 1'b0;
    end else begin
      rd_valid_r     <= rd_valid_nxt;
      rd_granted_r   <= rd_granted_nxt;
      rd_issued_r    <= rd_issued_nxt;
      inflight_r     <= inflight_nxt;
      q_count_r      <= q_count_nxt;
      beat_r         <= beat_nxt;
      out_valid_r    <= out_valid_nxt;
      out_first_r    <= out_first_nxt;
      out_job_last_r <= out_job_last_nxt;
      out_poison_r   <= out_poison_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rd_slot_r      <= rd_slot_nxt;
    rd_frame_r     <= rd_frame_nxt;
    rd_word_r      <= rd_word_nxt;
    inflight_tag_r <= inflight_tag_nxt;
    q_data_r       <= q_data_nxt;
    q_tag_r        <= q_tag_nxt;
    out_r          <= out_nxt;
    out_slot_r     <= out_slot_nxt;
  end

  // a first beat is withdrawn in the cycle of its drop
  assign o_cw_valid = out_valid_r && !cancel;
  assign o_cw = out_r;
  assign o_present = out_take && out_first_r;
  assign o_present_slot = out_slot_r;
  assign o_finish = out_take && out_job_last_r;
  assign o_finish_slot = out_slot_r;

  // buffer ecc, a failure once per word as it leaves the queue
  assign o_ecc_corrected = inflight_r && ram_corrected[inflight_tag_r.slot][inflight_tag_r.frame];
  assign o_ecc_fail = pop && q_tag_r[0].ecc_fail;
  assign o_ecc_fail_slot = q_tag_r[0].slot;

  a_cw_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cw_valid && !i_cw_ready |=> (o_cw_valid || cancel) && $stable(
      o_cw
  ));

  a_cancel_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      cancel |-> rd_valid_r && rd_granted_r && !rd_issued_r && (rd_slot_r == out_slot_r) &&
      !out_job_last_r);

  a_queue_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(q_count_r) + 32'(inflight_r) <= QUEUE_DEPTH);

  a_grant_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant |-> o_grant_req);

  a_poison_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_cw_valid && o_cw.user.poison |-> o_cw.last);

  a_flush_lookahead :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flush |-> !rd_issued_r);

endmodule
