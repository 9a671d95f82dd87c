module cel_job_dispatch
  import cel_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_push_valid,
    input  logic                          i_push_read,
    input  cel_read_job_t                 i_push_job,
    input  logic          [JOB_SLOTS-1:0] i_killed,
    input  logic          [JOB_SLOTS-1:0] i_queued_write,
    input  logic          [JOB_SLOTS-1:0] i_queued_read,
    output logic                          o_write_room,
    output logic                          o_read_room,
    output logic                          o_enc_handed,
    output logic          [   SLOT_W-1:0] o_enc_slot,
    output logic                          o_rd_handed,
    output logic          [   SLOT_W-1:0] o_rd_slot,
    output logic                          o_enc_job_valid,
    input  logic                          i_enc_job_ready,
    output cel_enc_job_t                  o_enc_job,
    output logic                          o_rd_job_valid,
    input  logic                          i_rd_job_ready,
    output cel_read_job_t                 o_rd_job,
    output logic                          o_ecc_corrected,
    output logic                          o_ecc_fail,
    output logic          [   SLOT_W-1:0] o_ecc_fail_slot
);

  localparam int unsigned QUEUE_DEPTH = 2 * JOB_SLOTS;
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned POS_W = $clog2(QUEUE_DEPTH);

  // stored job, with its position in its queue in place of the slot
  typedef struct packed {
    logic [POS_W-1:0]      pos;
    logic                  gc;
    logic [CODE_W-1:0]     code;
    logic [CHAN_W-1:0]     channel;
    logic [DIE_W-1:0]      die;
    cel_page_t             page;
    logic [6:0]            meta_len;
    logic [AXI_ADDR_W-1:0] data_addr;
    logic [AXI_ADDR_W-1:0] meta_addr;
    logic [AXI_ADDR_W-1:0] soft_addr;
  } stored_job_t;

  // queues of slot numbers, in acceptance order
  logic                        wq_push;
  logic                        wq_ready;
  logic                        wq_valid;
  logic          [ SLOT_W-1:0] wq_slot;
  logic                        wq_pop;
  logic          [COUNT_W-1:0] wq_count;
  logic                        rq_push;
  logic                        rq_ready;
  logic                        rq_valid;
  logic          [ SLOT_W-1:0] rq_slot;
  logic                        rq_pop;
  logic          [COUNT_W-1:0] rq_count;

  logic          [  POS_W-1:0] wq_head_r;
  logic          [  POS_W-1:0] wq_tail_r;
  logic          [  POS_W-1:0] rq_head_r;
  logic          [  POS_W-1:0] rq_tail_r;
  logic                        wq_dead;
  logic                        rq_dead;
  logic                        wq_act;
  logic                        rq_act;
  logic                        sel_read;
  logic                        take;

  // job store, one entry per slot
  stored_job_t                 ram_wdata;
  logic                        ram_re;
  logic          [ SLOT_W-1:0] ram_raddr;
  stored_job_t                 ram_rdata;
  logic                        ram_corrected;
  logic                        ram_uncorrectable;

  // presentation stages
  logic                        enc_pend_r;
  logic                        enc_pend_nxt;
  logic                        enc_valid_r;
  logic                        enc_valid_nxt;
  logic          [ SLOT_W-1:0] enc_slot_r;
  logic          [  POS_W-1:0] enc_pos_r;
  stored_job_t                 enc_job_r;
  logic                        enc_free;
  logic                        enc_killed;
  logic                        enc_stale;
  logic                        enc_discard;
  logic                        rd_pend_r;
  logic                        rd_pend_nxt;
  logic                        rd_valid_r;
  logic                        rd_valid_nxt;
  logic          [ SLOT_W-1:0] rd_slot_r;
  logic          [  POS_W-1:0] rd_pos_r;
  stored_job_t                 rd_job_r;
  logic                        rd_free;
  logic                        rd_killed;
  logic                        rd_stale;
  logic                        rd_discard;
  logic                        unused_enc_fields;

  assign wq_push = i_push_valid && !i_push_read;
  assign rq_push = i_push_valid && i_push_read;

  cel_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_write_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(wq_push),
      .o_ready(wq_ready),
      .i_data (i_push_job.slot),
      .o_valid(wq_valid),
      .i_ready(wq_pop),
      .o_data (wq_slot),
      .o_count(wq_count)
  );

  cel_fifo #(
      .WIDTH(SLOT_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_read_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(rq_push),
      .o_ready(rq_ready),
      .i_data (i_push_job.slot),
      .o_valid(rq_valid),
      .i_ready(rq_pop),
      .o_data (rq_slot),
      .o_count(rq_count)
  );

  // A killed job leaves its queue entry behind, and its slot may be given to a new job before
  // the entry is popped. The stored position tells the entry of the slot's current job apart.
  assign o_write_room = wq_ready;
  assign o_read_room = rq_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wq_head_r <= '0;
      wq_tail_r <= '0;
      rq_head_r <= '0;
      rq_tail_r <= '0;
    end else begin
      if (wq_push) begin
        wq_tail_r <= wq_tail_r + 1'b1;
      end
      if (wq_pop) begin
        wq_head_r <= wq_head_r + 1'b1;
      end
      if (rq_push) begin
        rq_tail_r <= rq_tail_r + 1'b1;
      end
      if (rq_pop) begin
        rq_head_r <= rq_head_r + 1'b1;
      end
    end
  end

  assign ram_wdata.pos = i_push_read ? rq_tail_r : wq_tail_r;
  assign ram_wdata.gc = i_push_job.gc;
  assign ram_wdata.code = i_push_job.code;
  assign ram_wdata.channel = i_push_job.channel;
  assign ram_wdata.die = i_push_job.die;
  assign ram_wdata.page = i_push_job.page;
  assign ram_wdata.meta_len = i_push_job.meta_len;
  assign ram_wdata.data_addr = i_push_job.data_addr;
  assign ram_wdata.meta_addr = i_push_job.meta_addr;
  assign ram_wdata.soft_addr = i_push_job.soft_addr;

  cel_sram_secded_1r1w #(
      .WIDTH($bits(stored_job_t)),
      .DEPTH(JOB_SLOTS)
  ) u_jobs (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_we           (i_push_valid),
      .i_waddr        (i_push_job.slot),
      .i_wdata        (ram_wdata),
      .i_re           (ram_re),
      .i_raddr        (ram_raddr),
      .o_rdata        (ram_rdata),
      .o_corrected    (ram_corrected),
      .o_uncorrectable(ram_uncorrectable)
  );

  // A job whose stored entry is uncorrectable is killed by the table before it is presented, so
  // it is discarded and completed by the table.
  assign o_ecc_corrected = ram_corrected;
  assign o_ecc_fail = ram_uncorrectable;
  assign o_ecc_fail_slot = enc_pend_r ? enc_slot_r : rd_slot_r;

  // A head whose slot has no live job of its kind queued is dropped and any other moves to its
  // stage, one queue action a cycle. The slot's job may be a later one still queued behind the
  // head, and the stage then finds the stored position different and drops the entry.
  assign enc_killed = i_killed[enc_slot_r];
  assign rd_killed = i_killed[rd_slot_r];
  assign enc_stale = (enc_job_r.pos != enc_pos_r);
  assign rd_stale = (rd_job_r.pos != rd_pos_r);
  assign o_enc_job_valid = enc_valid_r && !enc_killed && !enc_stale;
  assign o_rd_job_valid = rd_valid_r && !rd_killed && !rd_stale;
  assign o_enc_handed = o_enc_job_valid && i_enc_job_ready;
  assign o_rd_handed = o_rd_job_valid && i_rd_job_ready;
  assign enc_discard = enc_valid_r && (enc_killed || enc_stale);
  assign rd_discard = rd_valid_r && (rd_killed || rd_stale);
  assign enc_free = !enc_pend_r && (!enc_valid_r || o_enc_handed || enc_discard);
  assign rd_free = !rd_pend_r && (!rd_valid_r || o_rd_handed || rd_discard);

  assign wq_dead = !i_queued_write[wq_slot];
  assign rq_dead = !i_queued_read[rq_slot];
  assign wq_act = wq_valid && (wq_dead || enc_free);
  assign rq_act = rq_valid && (rq_dead || rd_free);
  // Write jobs go first. A write takes the store only every other cycle, because its stage
  // stays busy until the job is presented, so read jobs still get their turns.
  assign sel_read = rq_act && !wq_act;
  assign wq_pop = wq_act && !sel_read;
  assign rq_pop = rq_act && sel_read;

  assign take = (wq_pop && !wq_dead) || (rq_pop && !rq_dead);
  assign ram_re = take;
  assign ram_raddr = sel_read ? rq_slot : wq_slot;

  always_comb begin
    enc_pend_nxt  = wq_pop && !wq_dead;
    rd_pend_nxt   = rq_pop && !rq_dead;
    enc_valid_nxt = enc_valid_r && !o_enc_handed && !enc_discard;
    rd_valid_nxt  = rd_valid_r && !o_rd_handed && !rd_discard;
    if (enc_pend_r) begin
      enc_valid_nxt = 1'b1;
    end
    if (rd_pend_r) begin
      rd_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_pend_r  <= 1'b0;
      enc_valid_r <= 1'b0;
      rd_pend_r   <= 1'b0;
      rd_valid_r  <= 1'b0;
    end else begin
      enc_pend_r  <= enc_pend_nxt;
      enc_valid_r <= enc_valid_nxt;
      rd_pend_r   <= rd_pend_nxt;
      rd_valid_r  <= rd_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (wq_pop && !wq_dead) begin
      enc_slot_r <= wq_slot;
      enc_pos_r  <= wq_head_r;
    end
    if (rq_pop && !rq_dead) begin
      rd_slot_r <= rq_slot;
      rd_pos_r  <= rq_head_r;
    end
    if (enc_pend_r) begin
      enc_job_r <= ram_rdata;
    end
    if (rd_pend_r) begin
      rd_job_r <= ram_rdata;
    end
  end

  assign o_enc_slot          = enc_slot_r;
  assign o_rd_slot           = rd_slot_r;

  assign o_enc_job.slot      = enc_slot_r;
  assign o_enc_job.code      = enc_job_r.code;
  assign o_enc_job.channel   = enc_job_r.channel;
  assign o_enc_job.die       = enc_job_r.die;
  assign o_enc_job.page      = enc_job_r.page;
  assign o_enc_job.meta_len  = enc_job_r.meta_len;
  assign o_enc_job.data_addr = enc_job_r.data_addr;
  assign o_enc_job.meta_addr = enc_job_r.meta_addr;
  assign o_rd_job.slot       = rd_slot_r;
  assign o_rd_job.gc         = rd_job_r.gc;
  assign o_rd_job.code       = rd_job_r.code;
  assign o_rd_job.channel    = rd_job_r.channel;
  assign o_rd_job.die        = rd_job_r.die;
  assign o_rd_job.page       = rd_job_r.page;
  assign o_rd_job.meta_len   = rd_job_r.meta_len;
  assign o_rd_job.data_addr  = rd_job_r.data_addr;
  assign o_rd_job.meta_addr  = rd_job_r.meta_addr;
  assign o_rd_job.soft_addr  = rd_job_r.soft_addr;

  // write jobs carry neither the ring nor a soft-data address
  assign unused_enc_fields   = ^{enc_job_r.gc, enc_job_r.soft_addr};

  a_write_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) wq_push |-> wq_ready);

  a_read_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) rq_push |-> rq_ready);

  a_write_positions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(POS_W'(wq_tail_r - wq_head_r)) == 32'(wq_count) % QUEUE_DEPTH);

  a_read_positions :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(POS_W'(rq_tail_r - rq_head_r)) == 32'(rq_count) % QUEUE_DEPTH);

  // a slot is given to a new job only after its stage entry has gone
  a_push_not_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push_valid |-> !((enc_pend_r || enc_valid_r) && (enc_slot_r == i_push_job.slot)) &&
      !((rd_pend_r || rd_valid_r) && (rd_slot_r == i_push_job.slot)));

  a_one_pend :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(enc_pend_r && rd_pend_r));

  a_enc_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_enc_job_valid |-> i_queued_write[enc_slot_r]);

  a_rd_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_job_valid |-> i_queued_read[rd_slot_r]);

  a_ecc_on_take :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_ecc_fail || o_ecc_corrected |-> enc_pend_r || rd_pend_r);

endmodule
