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
    output logic          [JOB_SLOTS-1:0] o_linked,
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

  localparam int unsigned GROUP = 16;
  localparam int unsigned GROUPS = JOB_SLOTS / GROUP;
  localparam int unsigned GROUP_W = $clog2(GROUP);
  localparam int unsigned GROUPS_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned WRITE = 0;
  localparam int unsigned READ = 1;

  // stored job, without its slot
  typedef struct packed {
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

  // queues: one list over the slots for each kind, in acceptance order
  logic          [JOB_SLOTS-1:0][SLOT_W-1:0] next_r;
  logic          [JOB_SLOTS-1:0][SLOT_W-1:0] next_nxt;
  logic          [JOB_SLOTS-1:0][SLOT_W-1:0] prev_r;
  logic          [JOB_SLOTS-1:0][SLOT_W-1:0] prev_nxt;
  logic          [JOB_SLOTS-1:0]             linked_r;
  logic          [JOB_SLOTS-1:0]             linked_nxt;
  logic          [JOB_SLOTS-1:0]             in_read_r;
  logic          [          1:0][SLOT_W-1:0] head_r;
  logic          [          1:0][SLOT_W-1:0] head_nxt;
  logic          [          1:0][SLOT_W-1:0] tail_r;
  logic          [          1:0][SLOT_W-1:0] tail_nxt;
  logic          [          1:0]             any_r;
  logic          [          1:0]             any_nxt;

  // queue actions of the cycle
  logic          [          1:0]             push;
  logic          [          1:0]             pop;
  logic          [          1:0]             unlink;
  logic          [          1:0][SLOT_W-1:0] after_head;
  logic          [          1:0]             skip_next;
  logic          [          1:0]             tail_gone;
  logic          [          1:0]             emptied;
  logic          [          1:0]             push_link;
  logic          [          1:0][SLOT_W-1:0] push_after;
  logic          [   SLOT_W-1:0]             push_slot;
  logic                                      unlink_read;
  logic          [   SLOT_W-1:0]             unlink_prev;
  logic          [   SLOT_W-1:0]             unlink_next;
  logic                                      write_live;
  logic                                      read_live;
  logic                                      write_act;
  logic                                      read_act;

  // unlink search
  logic          [JOB_SLOTS-1:0]             unlink_map;
  logic          [JOB_SLOTS-1:0]             beyond_map;
  logic          [     SLOT_W:0]             first_beyond;
  logic          [     SLOT_W:0]             first_any;
  logic                                      pick_valid_r;
  logic          [   SLOT_W-1:0]             pick_slot_r;

  // job store, one entry per slot
  stored_job_t                               ram_wdata;
  logic                                      ram_re;
  logic          [   SLOT_W-1:0]             ram_raddr;
  stored_job_t                               ram_rdata;
  logic                                      ram_corrected;
  logic                                      ram_uncorrectable;

  // presentation stages
  logic                                      enc_pend_r;
  logic                                      enc_pend_nxt;
  logic                                      enc_valid_r;
  logic                                      enc_valid_nxt;
  logic          [   SLOT_W-1:0]             enc_slot_r;
  stored_job_t                               enc_job_r;
  logic                                      enc_free;
  logic                                      enc_killed;
  logic                                      enc_discard;
  logic                                      rd_pend_r;
  logic                                      rd_pend_nxt;
  logic                                      rd_valid_r;
  logic                                      rd_valid_nxt;
  logic          [   SLOT_W-1:0]             rd_slot_r;
  stored_job_t                               rd_job_r;
  logic                                      rd_free;
  logic                                      rd_killed;
  logic                                      rd_discard;
  logic                                      unused_enc_fields;

  // lowest set bit, searched in groups of sixteen, with a valid bit on top
  function automatic logic [SLOT_W:0] first_set(input logic [JOB_SLOTS-1:0] map);
    logic [ GROUPS-1:0] group_any;
    logic [GROUPS_W-1:0] group_sel;
    logic [  GROUP-1:0] group_bits;
    logic [ GROUP_W-1:0] bit_sel;
    for (int unsigned g = 0; g < GROUPS; g++) begin
      group_any[g] = |map[g*GROUP+:GROUP];
    end
    group_sel = '0;
    for (int unsigned g = GROUPS; g > 0; g--) begin
      if (group_any[g-1]) begin
        group_sel = GROUPS_W'(g - 1);
      end
    end
    group_bits = map[{group_sel, GROUP_W'(0)}+:GROUP];
    bit_sel = '0;
    for (int unsigned b = GROUP; b > 0; b--) begin
      if (group_bits[b-1]) begin
        bit_sel = GROUP_W'(b - 1);
      end
    end
    return {|group_any, SLOT_W'({group_sel, bit_sel})};
  endfunction

  // job store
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

  // Killed entries are unlinked one a cycle, searched round the slots from the last one picked,
  // so each is picked within JOB_SLOTS searches. The entry being unlinked is still linked and is
  // kept out of the search.
  assign unlink_map = linked_r & i_killed &
      ~(JOB_SLOTS'(pick_valid_r) << pick_slot_r);

  always_comb begin
    for (int unsigned s = 0; s < JOB_SLOTS; s++) begin
      beyond_map[s] = unlink_map[s] && (SLOT_W'(s) > pick_slot_r);
    end
  end

  assign first_beyond = first_set(beyond_map);
  assign first_any = first_set(unlink_map);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pick_valid_r <= 1'b0;
      pick_slot_r  <= '0;
    end else begin
      pick_valid_r <= first_any[SLOT_W];
      if (first_beyond[SLOT_W]) begin
        pick_slot_r <= first_beyond[SLOT_W-1:0];
      end else if (first_any[SLOT_W]) begin
        pick_slot_r <= first_any[SLOT_W-1:0];
      end
    end
  end

  // A head is taken only when its job is live, and a killed head waits for the unlink, so a
  // pop and an unlink never name the same slot.
  assign write_live = any_r[WRITE] && i_queued_write[head_r[WRITE]];
  assign read_live = any_r[READ] && i_queued_read[head_r[READ]];
  assign write_act = write_live && enc_free;
  assign read_act = read_live && rd_free;

  // Write jobs go first. A write takes the store only every other cycle, because its stage
  // stays busy until the job is presented, so read jobs still get their turns.
  assign pop[WRITE] = write_act;
  assign pop[READ] = read_act && !write_act;
  assign ram_re = write_act || read_act;
  assign ram_raddr = write_act ? head_r[WRITE] : head_r[READ];

  assign push[WRITE] = i_push_valid && !i_push_read;
  assign push[READ] = i_push_valid && i_push_read;
  assign push_slot = i_push_job.slot;

  assign unlink_read = in_read_r[pick_slot_r];
  assign unlink_prev = prev_r[pick_slot_r];
  assign unlink_next = next_r[pick_slot_r];
  assign unlink[WRITE] = pick_valid_r && !unlink_read;
  assign unlink[READ] = pick_valid_r && unlink_read;

  // Head, tail and emptiness after the cycle's pop, unlink and push on each list. A pop and an
  // unlink of the entry after the head take two entries off the front, and a push behind an
  // unlinked tail links the new entry to the tail's predecessor.
  always_comb begin
    for (int unsigned q = 0; q < 2; q++) begin
      skip_next[q] = pop[q] && unlink[q] && (next_r[head_r[q]] == pick_slot_r);
      tail_gone[q] = unlink[q] && (pick_slot_r == tail_r[q]);
      emptied[q] = (pop[q] && (head_r[q] == tail_r[q])) ||
          (tail_gone[q] && (skip_next[q] || (pick_slot_r == head_r[q])));
      after_head[q] = skip_next[q] ? unlink_next : next_r[head_r[q]];
      push_after[q] = tail_gone[q] ? unlink_prev : tail_r[q];
      push_link[q] = push[q] && any_r[q] && !emptied[q];

      head_nxt[q] = head_r[q];
      tail_nxt[q] = tail_r[q];
      any_nxt[q] = any_r[q] && !emptied[q];
      if (pop[q]) begin
        head_nxt[q] = after_head[q];
      end else if (unlink[q] && (pick_slot_r == head_r[q])) begin
        head_nxt[q] = unlink_next;
      end
      if (tail_gone[q]) begin
        tail_nxt[q] = unlink_prev;
      end
      if (push[q]) begin
        tail_nxt[q] = push_slot;
        any_nxt[q]  = 1'b1;
        if (!any_r[q] || emptied[q]) begin
          head_nxt[q] = push_slot;
        end
      end
    end
  end

  // Links written in the cycle. An unlinked head has no predecessor and an unlinked tail no
  // successor to write, and a push into an empty list links nothing. The two writes to a next
  // field never meet, since a tail that is unlinked hands its write to its predecessor.
  always_comb begin
    next_nxt = next_r;
    prev_nxt = prev_r;
    linked_nxt = linked_r;
    for (int unsigned q = 0; q < 2; q++) begin
      if (unlink[q] && (pick_slot_r != head_r[q])) begin
        next_nxt[unlink_prev] = (tail_gone[q] && push[q]) ? push_slot : unlink_next;
      end
      if (unlink[q] && !tail_gone[q]) begin
        prev_nxt[unlink_next] = unlink_prev;
      end
      if (push_link[q] && !tail_gone[q]) begin
        next_nxt[tail_r[q]] = push_slot;
      end
      if (pop[q]) begin
        linked_nxt[head_r[q]] = 1'b0;
      end
    end
    if (i_push_valid) begin
      prev_nxt[push_slot] = push_after[i_push_read];
    end
    if (pick_valid_r) begin
      linked_nxt[pick_slot_r] = 1'b0;
    end
    if (i_push_valid) begin
      linked_nxt[push_slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      linked_r <= '0;
      any_r    <= '0;
    end else begin
      linked_r <= linked_nxt;
      any_r    <= any_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    next_r <= next_nxt;
    prev_r <= prev_nxt;
    head_r <= head_nxt;
    tail_r <= tail_nxt;
    if (i_push_valid) begin
      in_read_r[push_slot] <= i_push_read;
    end
  end

  // a slot is free for a new job only once its entry has left its list
  assign o_linked = linked_r;

  // A presented job that is killed is dropped at once, and the table completes it.
  assign enc_killed = i_killed[enc_slot_r];
  assign rd_killed = i_killed[rd_slot_r];
  assign o_enc_job_valid = enc_valid_r && !enc_killed;
  assign o_rd_job_valid = rd_valid_r && !rd_killed;
  assign o_enc_handed = o_enc_job_valid && i_enc_job_ready;
  assign o_rd_handed = o_rd_job_valid && i_rd_job_ready;
  assign enc_discard = enc_valid_r && enc_killed;
  assign rd_discard = rd_valid_r && rd_killed;
  assign enc_free = !enc_pend_r && (!enc_valid_r || o_enc_handed || enc_discard);
  assign rd_free = !rd_pend_r && (!rd_valid_r || o_rd_handed || rd_discard);

  always_comb begin
    enc_pend_nxt  = pop[WRITE];
    rd_pend_nxt   = pop[READ];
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
    if (pop[WRITE]) begin
      enc_slot_r <= head_r[WRITE];
    end
    if (pop[READ]) begin
      rd_slot_r <= head_r[READ];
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

  // Walk of one list from head to tail. It holds when every entry on the way is linked in that
  // list, each entry's successor points back to it, and the walk ends at the tail having met as
  // many entries as the list has linked slots, so no slot is met twice or left out.
  function automatic logic list_intact(input logic read);
    logic [JOB_SLOTS-1:0] members;
    logic [   SLOT_W-1:0] slot;
    int unsigned          length;
    members = linked_r & (read ? in_read_r : ~in_read_r);
    if (!any_r[read]) begin
      return members == '0;
    end
    slot   = head_r[read];
    length = 1;
    while (slot != tail_r[read]) begin
      if (!members[slot] || (length >= JOB_SLOTS) || (prev_r[next_r[slot]] != slot)) begin
        return 1'b0;
      end
      slot   = next_r[slot];
      length = length + 1;
    end
    return members[slot] && (length == 32'($countones(members)));
  endfunction

  a_write_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_intact(1'b0));

  a_read_list :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) list_intact(1'b1));

  // a linked slot holds a live job of its list's kind, or a killed one awaiting its unlink
  a_linked_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (linked_r & ~i_killed & ~(in_read_r & i_queued_read) & ~(~in_read_r & i_queued_write)) ==
      '0);

  // every live queued job is linked
  a_queued_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((i_queued_write | i_queued_read) & ~linked_r & ~({JOB_SLOTS{enc_pend_r || enc_valid_r}} &
      (JOB_SLOTS'(1) << enc_slot_r)) & ~({JOB_SLOTS{rd_pend_r || rd_valid_r}} &
      (JOB_SLOTS'(1) << rd_slot_r))) == '0);

  a_pick_linked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      pick_valid_r |-> linked_r[pick_slot_r] && i_killed[pick_slot_r]);

  a_push_unlinked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push_valid |-> !linked_r[push_slot]);

  // a slot is given to a new job only after its stage entry has gone
  a_push_not_staged :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push_valid |-> !((enc_pend_r || enc_valid_r) && (enc_slot_r == push_slot)) &&
      !((rd_pend_r || rd_valid_r) && (rd_slot_r == push_slot)));

  a_pop_not_unlinked :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(pop[WRITE] && unlink[WRITE] && (pick_slot_r == head_r[WRITE])) &&
      !(pop[READ] && unlink[READ] && (pick_slot_r == head_r[READ])));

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
