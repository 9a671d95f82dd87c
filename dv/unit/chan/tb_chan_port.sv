// the reference model computes in 32-bit integers
/* verilator lint_off WIDTHEXPAND */
module tb_chan_port;
  import cel_pkg::*;

`ifdef CEL_SMALL
  localparam string TEST_NAME = "chan_port_small";
`else
  localparam string TEST_NAME = "chan_port_large";
`endif

  localparam int unsigned COL_DWORDS = Z / 32;
  localparam int unsigned META_LENGTHS = 9;

  // ports
  logic                              i_clk = 1'b0;
  logic                              i_rst_n = 1'b0;
  logic                              chan_reset;
  logic            [            5:0] credits;
  logic                              req_valid;
  logic                              req_ready;
  cel_chan_req_t                     req;
  cel_fb_target_t                    req_target;
  logic                              rreq_valid;
  logic                              rreq_ready;
  logic            [   REQ_ID_W-1:0] rreq_id;
  logic            [      DIE_W-1:0] rreq_die;
  logic            [           31:0] rreq_page;
  logic            [   OFFSET_W-1:0] rreq_offset;
  logic            [     SOFT_W-1:0] rreq_soft;
  logic                              rd_tvalid;
  logic                              rd_tready;
  logic            [CHAN_DATA_W-1:0] rd_tdata;
  logic                              rd_tlast;
  logic            [   REQ_ID_W-1:0] rd_tid;
  logic            [  RD_USER_W-1:0] rd_tuser;
  logic                              fb_valid;
  logic                              fb_ready;
  cel_plane_word_t                   fb;
  cel_fb_target_t                    fb_target;
  logic                              done_valid;
  logic                              done_ready;
  cel_plane_done_t                   done;
  cel_fb_target_t                    done_target;
  logic                              drop;
  logic            [     SLOT_W-1:0] drop_slot;
  logic                              release_valid;
  logic            [     SLOT_W-1:0] release_slot;
  logic                              cw_valid;
  logic                              cw_ready;
  cel_cw_beat_t                      cw;
  logic                              wr_tvalid;
  logic                              wr_tready;
  logic            [CHAN_DATA_W-1:0] wr_tdata;
  logic            [CHAN_KEEP_W-1:0] wr_tkeep;
  logic                              wr_tlast;
  logic            [  WR_USER_W-1:0] wr_tuser;
  logic                              wr_packet_sent;

  always #5 i_clk = ~i_clk;

  cel_chan_port dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_chan_reset       (chan_reset),
      .i_credits          (credits),
      .i_req_valid        (req_valid),
      .o_req_ready        (req_ready),
      .i_req              (req),
      .i_req_target       (req_target),
      .o_rreq_valid       (rreq_valid),
      .i_rreq_ready       (rreq_ready),
      .o_rreq_id          (rreq_id),
      .o_rreq_die         (rreq_die),
      .o_rreq_page        (rreq_page),
      .o_rreq_offset      (rreq_offset),
      .o_rreq_soft        (rreq_soft),
      .i_rd_tvalid        (rd_tvalid),
      .o_rd_tready        (rd_tready),
      .i_rd_tdata         (rd_tdata),
      .i_rd_tlast         (rd_tlast),
      .i_rd_tid           (rd_tid),
      .i_rd_tuser         (rd_tuser),
      .o_fb_valid         (fb_valid),
      .i_fb_ready         (fb_ready),
      .o_fb               (fb),
      .o_fb_target        (fb_target),
      .o_plane_done_valid (done_valid),
      .i_plane_done_ready (done_ready),
      .o_plane_done       (done),
      .o_plane_done_target(done_target),
      .i_drop             (drop),
      .i_drop_slot        (drop_slot),
      .o_drop_release     (release_valid),
      .o_drop_release_slot(release_slot),
      .i_cw_valid         (cw_valid),
      .o_cw_ready         (cw_ready),
      .i_cw               (cw),
      .o_cw_sent          (wr_packet_sent),
      .o_wr_tvalid        (wr_tvalid),
      .i_wr_tready        (wr_tready),
      .o_wr_tdata         (wr_tdata),
      .o_wr_tkeep         (wr_tkeep),
      .o_wr_tlast         (wr_tlast),
      .o_wr_tuser         (wr_tuser)
  );

  // random numbers
  // stimulus seed, +seed=N to change it
  function automatic int unsigned first_rng();
    int unsigned seed;
    if ($value$plusargs("seed=%d", seed)) return seed | 1;
    return 32'hC4A7_0001;
  endfunction

  int unsigned rng = first_rng();

  function automatic int unsigned next_rand();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic bit chance(int unsigned percent);
    return (next_rand() % 100) < percent;
  endfunction

  // knobs, changed by the test phases
  int unsigned fb_ready_pct = 100;
  int unsigned done_ready_pct = 100;
  int unsigned rreq_ready_pct = 100;
  int unsigned tvalid_pct = 100;
  int unsigned wr_ready_pct = 100;
  int unsigned fault_pct = 0;
  int unsigned drop_pct = 0;  // per 10,000 cycles
  int unsigned reset_pct = 0;
  int unsigned stale_pct = 0;
  bit          hold_planes = 1'b0;
  bit          force_reset = 1'b0;
  bit          inject_drop = 1'b0;
  bit          inject_reset = 1'b0;
  int unsigned inject_slot = 0;
  bit          requests_on = 1'b0;
  int          errors = 0;

  task automatic fail(string message);
    if (errors < 10) $display("%0t: %s", $time, message);
    errors++;
  endtask

  // ---------------------------------------------------------------------------------------------
  // reference model of the port, driven only by what is seen at its ports

  typedef enum int {
    EV_WORD,
    EV_DONE,
    EV_RELEASE
  } event_kind_e;

  typedef struct {
    event_kind_e       kind;
    int unsigned       slot;
    cel_fb_target_t    target;
    int unsigned       plane;
    cel_plane_status_e status;
    int unsigned       col;
    bit                last;
    logic [Z-1:0]      data;
  } event_t;

  typedef struct {
    int unsigned    id;
    int unsigned    slot;
    cel_fb_target_t target;
    int unsigned    planes;
    int unsigned    next_plane;
    int unsigned    payload_bits;
    int unsigned    kb;
    int unsigned    mb;
    bit             drop;
    bit             last_reported;
  } entry_t;

  event_t      expected         [$];
  int unsigned flush_marker = 0;
  event_t      observed         [$];
  entry_t      outstanding      [$];
  entry_t      pending;
  bit          pending_valid;
  int unsigned next_id;

  // plane in transfer
  typedef enum int {
    PL_NONE,
    PL_LIVE,
    PL_ABSORB
  } plane_mode_e;

  plane_mode_e        plane_mode;
  int unsigned        plane_beats;
  bit                 plane_read_err;
  logic        [31:0] plane_dwords          [           $];

  // statistics
  int                 count_status          [           4];
  int                 count_words = 0;
  int                 count_release = 0;
  int                 count_orphan = 0;
  int                 count_skip_newer = 0;
  int                 count_resets = 0;
  int                 count_resets_mid = 0;
  int                 count_drops = 0;
  int                 count_drop_at_end = 0;
  int                 meta_seen             [META_LENGTHS];

  function automatic int unsigned total_dwords(entry_t e);
    return e.payload_bits / 32 + e.mb * COL_DWORDS;
  endfunction

  // column words completed by the first `delivered` dwords, in stream order
  int unsigned words_emitted;

  task automatic emit_words(entry_t e, int unsigned delivered);
    int unsigned pd;
    int unsigned pc;
    pd = e.payload_bits / 32;
    pc = (pd + COL_DWORDS - 1) / COL_DWORDS;
    for (int unsigned c = words_emitted; c < pc + e.mb; c++) begin
      int unsigned first;
      int unsigned stop;
      event_t ev;
      if (c < pc) begin
        first = c * COL_DWORDS;
        stop  = (first + COL_DWORDS < pd) ? first + COL_DWORDS : pd;
      end else begin
        first = pd + (c - pc) * COL_DWORDS;
        stop  = first + COL_DWORDS;
      end
      if (stop > delivered) break;
      ev = '{
          kind: EV_WORD,
          slot: e.slot,
          target: e.target,
          plane: e.next_plane,
          status: PLANE_OK,
          col: (c < pc) ? c : e.kb + (c - pc),
          last: (c == pc + e.mb - 1),
          data: '0
      };
      for (int unsigned d = first; d < stop; d++) ev.data[(d-first)*32+:32] = plane_dwords[d];
      expected.push_back(ev);
      count_words++;
      words_emitted++;
    end
  endtask

  task automatic report_plane(inout entry_t e, input cel_plane_status_e status);
    expected.push_back('{kind: EV_DONE, slot: e.slot, target: e.target, plane: e.next_plane,
                       status: status, col: 0, last: 0, data: '0});
    count_status[status]++;
    if (e.next_plane + 1 == e.planes) e.last_reported = 1'b1;
    e.next_plane++;
  endtask

  // An entry ends with the report of its last plane or with a release, never both. A drop entry
  // owes its release from the drop, unless the drop met its last plane in transfer, and the port
  // may give it at any time after that plane's report, so releases are counted per slot rather
  // than placed in the order of words and reports.
  int release_owed[JOB_SLOTS];

  task automatic mark_drop(inout entry_t e, input bit head);
    if (e.drop) return;
    e.drop = 1'b1;
    if (!(head && plane_mode == PL_LIVE && e.next_plane + 1 == e.planes)) begin
      release_owed[e.slot]++;
      count_release++;
    end
  endtask

  task automatic retire_head();
    entry_t e;
    e = outstanding.pop_front();
    if (!e.drop) begin
      while (e.next_plane < e.planes) report_plane(e, PLANE_SKIPPED);
    end
  endtask

  // first beat of a plane: find its entry by id
  task automatic start_plane(int unsigned tid);
    int unsigned distance;
    int match;
    plane_mode = PL_ABSORB;
    plane_beats = 0;
    plane_read_err = 1'b0;
    plane_dwords.delete();
    words_emitted = 0;
    if (outstanding.size() == 0) begin
      count_orphan++;
      return;
    end
    distance = (tid - outstanding[0].id) % 256;
    match = -1;
    if (distance < 128) begin
      foreach (outstanding[i]) if (outstanding[i].id == tid) match = i;
    end
    if (match < 0) begin
      count_orphan++;
      return;
    end
    if (match > 0) count_skip_newer++;
    for (int i = 0; i < match; i++) retire_head();
    plane_mode = outstanding[0].drop ? PL_ABSORB : PL_LIVE;
  endtask

  task automatic end_live_plane(bit tlast);
    entry_t e;
    int unsigned td;
    int unsigned expected_beats;
    cel_plane_status_e status;
    e = outstanding[0];
    td = total_dwords(e);
    expected_beats = (td + 1) / 2;
    emit_words(e, plane_dwords.size());
    if (!tlast) return;
    status = plane_read_err ? PLANE_READ_ERR :
        ((plane_beats != expected_beats) ? PLANE_LEN_ERR : PLANE_OK);
    report_plane(e, status);
    outstanding[0] = e;
    if (e.next_plane == e.planes) retire_head();
  endtask

  task automatic model_beat();
    cel_rd_user_t user;
    bit first;
    first = (plane_mode == PL_NONE);
    if (first) begin
      start_plane(rd_tid);
      // a drop entry counts its planes too
      if (plane_mode == PL_ABSORB && outstanding.size() != 0 && outstanding[0].id == rd_tid &&
          outstanding[0].drop) begin
        plane_mode  = PL_ABSORB;
        plane_beats = 1000000;
      end
    end
    user = cel_rd_user_t'(rd_tuser);
    if (plane_mode == PL_LIVE) begin
      int unsigned td;
      td = total_dwords(outstanding[0]);
      if (user.read_error || user.plane != PLANE_W'(outstanding[0].next_plane)) begin
        plane_read_err = 1'b1;
      end
      for (int h = 0; h < 2; h++) begin
        if (plane_dwords.size() < td) plane_dwords.push_back(rd_tdata[32*h+:32]);
      end
      plane_beats++;
      emit_words(outstanding[0], plane_dwords.size());
      if (rd_tlast) begin
        end_live_plane(1'b1);
        plane_mode = PL_NONE;
      end
    end else begin
      if (rd_tlast) begin
        // end of a plane of a drop entry
        if (plane_beats == 1000000 && outstanding.size() != 0 && outstanding[0].drop) begin
          outstanding[0].next_plane++;
          if (outstanding[0].next_plane == outstanding[0].planes) retire_head();
        end
        plane_mode = PL_NONE;
      end
    end
  endtask

  function automatic int unsigned waiting_skips();
    if (!rd_tvalid || plane_mode != PL_NONE || outstanding.size() == 0) return 0;
    foreach (outstanding[i]) if (outstanding[i].id == rd_tid && i > 0) return i;
    return 0;
  endfunction

  task automatic model_chan_reset();
    count_resets++;
    count_resets_mid += (plane_mode != PL_NONE);
    // a live plane cut here is reported skipped, ahead of the release of a drop entry
    if (plane_mode == PL_LIVE) begin
      entry_t e;
      end_live_plane(1'b0);
      e = outstanding[0];
      report_plane(e, PLANE_SKIPPED);
      outstanding[0] = e;
    end
    if (plane_mode != PL_NONE) begin
      plane_mode  = PL_ABSORB;
      plane_beats = 0;
    end
    while (outstanding.size() != 0) retire_head();
    flush_marker = expected.size();
  endtask

  task automatic model_block_reset();
    foreach (release_owed[i]) release_owed[i] = 0;
    expected.delete();
    observed.delete();
    outstanding.delete();
    flush_marker = 0;
    pending_valid = 1'b0;
    next_id = 0;
    plane_mode = PL_NONE;
  endtask

  // requests handed to the port, in order, with their geometry for the sequencer model
  typedef struct {
    cel_chan_req_t  req;
    cel_fb_target_t target;
  } submitted_t;

  submitted_t submitted[$];

  // sequencer's view: requests it accepted, in order
  typedef struct {
    int unsigned id;
    int unsigned planes;
    int unsigned td;
    int unsigned time_accepted;
  } seq_req_t;

  seq_req_t seq_queue[$];
  int unsigned cycle = 0;
  logic reset_edge_seen = 1'b0;

  always @(posedge i_clk) begin
    cycle++;
    reset_edge_seen <= !i_rst_n;
    if (!i_rst_n) begin
      model_block_reset();
      submitted.delete();
      seq_queue.delete();
      // read data is refused in reset, and nothing is offered from its first edge on
      if (rd_tready || (reset_edge_seen && (rreq_valid || wr_tvalid || fb_valid || done_valid ||
                                            release_valid))) begin
        fail("port active in reset");
      end
    end else begin
      // output side
      if (fb_valid && fb_ready) begin
        observed.push_back('{kind: EV_WORD, slot: fb.slot, target: fb_target, plane: fb.plane,
                           status: PLANE_OK, col: fb.col, last: fb.last, data: fb.data});
      end
      if (done_valid && done_ready) begin
        observed.push_back('{kind: EV_DONE, slot: done.slot, target: done_target,
                           plane: done.plane, status: done.status, col: 0, last: 0, data: '0});
      end
      if (release_valid) begin
        if (release_owed[release_slot] == 0) begin
          fail($sformatf("release of slot %0d, which owes none", release_slot));
        end else begin
          release_owed[release_slot]--;
        end
      end

      // issue of the pending request
      if (rreq_valid && rreq_ready) begin
        if (!pending_valid) begin
          fail("request issued that was never taken");
        end else begin
          submitted_t s;
          s = submitted.pop_front();
          if (rreq_id != REQ_ID_W'(next_id) || rreq_die != s.req.die ||
              rreq_page != s.req.page || rreq_offset != s.req.offset ||
              rreq_soft != s.req.soft_count) begin
            fail($sformatf("request fields, id %0d expected %0d", rreq_id, next_id));
          end
          pending.id = next_id % 256;
          outstanding.push_back(pending);
          seq_queue.push_back('{next_id % 256, pending.planes, total_dwords(pending), cycle});
          next_id++;
          pending_valid = 1'b0;
        end
      end

      // drop marking
      if (drop) begin
        count_drops++;
        foreach (outstanding[i]) begin
          if (outstanding[i].slot == drop_slot) begin
            entry_t e;
            e = outstanding[i];
            mark_drop(e, i == 0);
            outstanding[i] = e;
          end
        end
        if (pending_valid && pending.slot == drop_slot) mark_drop(pending, 1'b0);
      end

      // a request taken by the port
      if (req_valid && req_ready) begin
        if (pending_valid) fail("request taken while one is pending");
        // the port may already have skipped entries ahead of a plane that waits on the stream
        if (outstanding.size() - waiting_skips() >= credits) begin
          fail($sformatf(
               "request taken beyond the credits: %0d outstanding, %0d credits",
               outstanding.size(),
               credits
               ));
        end
        pending = '{
            id: 0,
            slot: req.slot,
            target: req_target,
            planes: req.soft_count + 1,
            next_plane: 0,
            payload_bits: req.payload_bits,
            kb: req.kb,
            mb: req.mb,
            drop: 0,
            last_reported: 0
        };
        pending_valid = 1'b1;
      end

      // read stream
      if (drop && rd_tvalid && rd_tready && rd_tlast && plane_mode == PL_LIVE &&
          outstanding[0].slot == drop_slot) begin
        count_drop_at_end++;
      end
      if (rd_tvalid && rd_tready) model_beat();
      if (chan_reset) model_chan_reset();

      // compare in order
      while (expected.size() != 0 && observed.size() != 0) begin
        event_t e;
        event_t o;
        e = expected.pop_front();
        o = observed.pop_front();
        if (flush_marker != 0) flush_marker--;
        if (e.kind != o.kind || e.slot != o.slot ||
            (e.kind != EV_RELEASE && (e.target != o.target || e.plane != o.plane)) ||
            (e.kind == EV_DONE && e.status != o.status) ||
            (e.kind == EV_WORD && (e.col != o.col || e.last != o.last || e.data !== o.data))) begin
          fail($sformatf(
               "event kind %0d/%0d slot %0d/%0d plane %0d/%0d status %0d/%0d col %0d/%0d",
               e.kind,
               o.kind,
               e.slot,
               o.slot,
               e.plane,
               o.plane,
               e.status,
               o.status,
               e.col,
               o.col
               ));
        end
      end
      if (observed.size() > 8 + 3 * waiting_skips()) begin
        fail($sformatf(
             "output without a reason: kind %0d slot %0d plane %0d status %0d, state %0d",
             observed[0].kind,
             observed[0].slot,
             observed[0].plane,
             observed[0].status,
`ifdef CEL_GLS
             0
`else
             dut.u_rd.rd_state_r
`endif
             ));
        observed.delete();
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // the report rule, checked apart from the model: once a word of a plane is sent, its report
  // comes before any word of another plane and before any release of its slot

  bit          owed = 1'b0;
  int unsigned owed_slot;
  int unsigned owed_plane;

  // what a directed test saw
  bit          tally_after_reset;
  int          tally_words;
  int          tally_words_after_reset;
  int          tally_done              [4];
  int          tally_release;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed = 1'b0;
    end else begin
      if (fb_valid && fb_ready) begin
        if (owed && (fb.slot != owed_slot || fb.plane != owed_plane)) begin
          fail($sformatf(
               "word of slot %0d plane %0d before the report of slot %0d plane %0d",
               fb.slot,
               fb.plane,
               owed_slot,
               owed_plane
               ));
        end
        owed = 1'b1;
        owed_slot = fb.slot;
        owed_plane = fb.plane;
        tally_words++;
        if (tally_after_reset) tally_words_after_reset++;
      end
      if (done_valid && done_ready) begin
        if (owed && (done.slot != owed_slot || done.plane != owed_plane)) begin
          fail($sformatf(
               "report of slot %0d plane %0d while slot %0d plane %0d is owed",
               done.slot,
               done.plane,
               owed_slot,
               owed_plane
               ));
        end
        owed = 1'b0;
        tally_done[done.status]++;
      end
      if (release_valid) begin
        if (owed && release_slot == owed_slot) begin
          fail($sformatf(
               "release of slot %0d before the report of its plane %0d", release_slot, owed_plane));
        end
        tally_release++;
      end
      if (chan_reset) tally_after_reset = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // request driver

  int unsigned slot_in_use[JOB_SLOTS];

  task automatic drive_request(int soft_count = -1, int slot = -1);
    cel_chan_req_t r;
    int unsigned   meta;
    int unsigned   payload;
    int unsigned   pc;
    r = cel_chan_req_t'({next_rand(), next_rand(), next_rand(), next_rand()});
    meta = next_rand() % META_LENGTHS;
    payload = 8 * (FRAME_DATA_BYTES + meta * 8 / FRAMES_PER_SECTOR + CRC_BYTES);
    pc = (payload + Z - 1) / Z;
    r.payload_bits = 16'(payload);
    r.mb = MB_W'(MB_MIN + next_rand() % (MB_MAX - MB_MIN + 1));
    r.kb = COL_W'(pc + next_rand() % 3);
    r.soft_count = SOFT_W'((soft_count < 0) ? next_rand() % 3 : soft_count);
    r.slot = SLOT_W'((slot < 0) ? next_rand() % JOB_SLOTS : slot);
    req = r;
    req_target = cel_fb_target_t'(next_rand());
    req_valid = 1'b1;
    do @(posedge i_clk); while (!(req_ready && i_rst_n));
    meta_seen[meta]++;
    submitted.push_back('{r, req_target});
    #1;
    req_valid = 1'b0;
    req = cel_chan_req_t'({next_rand(), next_rand(), next_rand(), next_rand()});
  endtask

  initial begin
    req_valid = 1'b0;
    req = '0;
    req_target = '0;
    forever begin
      @(negedge i_clk);
      if (requests_on && i_rst_n && seq_queue.size() < 24 && chance(30)) drive_request();
    end
  end

  // ---------------------------------------------------------------------------------------------
  // channel sequencer model: planes in request order, with faults

  task automatic send_beat(logic [63:0] data, bit last, int unsigned tid, cel_rd_user_t user);
    while (!chance(
        tvalid_pct
    )) begin
      rd_tvalid = 1'b0;
      @(negedge i_clk);
    end
    rd_tvalid = 1'b1;
    rd_tdata = data;
    rd_tlast = last;
    rd_tid = REQ_ID_W'(tid);
    rd_tuser = RD_USER_W'(user);
    do @(posedge i_clk); while (!rd_tready);
    #1;
    rd_tvalid = 1'b0;
    rd_tdata = {next_rand(), next_rand()};
    rd_tid = REQ_ID_W'(next_rand());
  endtask

  task automatic send_plane(int unsigned tid, int unsigned plane, int unsigned td, int fault);
    int unsigned beats;
    int unsigned error_beat;
    beats = (td + 1) / 2;
    error_beat = next_rand() % beats;
    // fault 1 read error, 2 wrong plane index, 3 short, 4 long
    if (fault == 3) beats = 1 + next_rand() % (beats - 1);
    if (fault == 4) beats = beats + 1 + next_rand() % 3;
    for (int unsigned b = 0; b < beats; b++) begin
      cel_rd_user_t user;
      user.plane = PLANE_W'(plane);
      user.read_error = (fault == 1) && (b == error_beat);
      if (fault == 2 && (b == error_beat || b == 0)) user.plane = PLANE_W'(plane + 1);
      send_beat({next_rand(), next_rand()}, b == beats - 1, tid, user);
    end
  endtask

  int unsigned last_sent_id = 0;

  initial begin
    rd_tvalid = 1'b0;
    rd_tdata = '0;
    rd_tlast = 1'b0;
    rd_tid = '0;
    rd_tuser = '0;
    forever begin
      @(negedge i_clk);
      if (i_rst_n && !hold_planes && seq_queue.size() != 0 &&
          cycle - seq_queue[0].time_accepted > 20) begin
        seq_req_t s;
        s = seq_queue.pop_front();
        // stray planes: an old id or one that matches nothing
        if (chance(stale_pct)) send_plane(s.id - 1 - next_rand() % 4, 0, 64, 0);
        if (chance(stale_pct)) send_plane(s.id + 64 + next_rand() % 60, 0, 64, 0);
        // the id of the next request, sent only while no request can be issued, so also not
        // while a request is still being handed to the port
        if (chance(stale_pct) && !requests_on && !req_valid && !pending_valid) begin
          send_plane(next_id, 0, 64, 0);
        end
        // a request whose planes never come
        if (chance(fault_pct / 2)) continue;
        for (int unsigned p = 0; p < s.planes; p++) begin
          int fault;
          fault = chance(fault_pct) ? 1 + int'(next_rand() % 4) : 0;
          send_plane(s.id, p, s.td, fault);
        end
        last_sent_id = s.id;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // sequencer ready, frame buffer ready, drops and channel resets

  always @(negedge i_clk) begin
    fb_ready   <= chance(fb_ready_pct);
    done_ready <= chance(done_ready_pct);
    wr_tready  <= chance(wr_ready_pct);
  end

  // A drop or a channel reset is given only between planes with the stream idle, or inside a
  // plane, and never while an earlier channel reset is still being reported, so that the
  // reference model needs no knowledge of the port's internal timing.
  bit mid_plane;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_plane <= 1'b0;
    end else if (rd_tvalid && rd_tready) begin
      mid_plane <= !rd_tlast;
    end
  end

  always @(negedge i_clk) begin
    bit quiet;
    drop = 1'b0;
    chan_reset = 1'b0;
    rreq_ready = chance(rreq_ready_pct);
    quiet = i_rst_n && (!rd_tvalid || mid_plane) && (flush_marker == 0);
    if (quiet && drop_pct != 0 && rd_tvalid && rd_tlast && outstanding.size() != 0 && chance(
            10
        )) begin
      // the job of the plane that ends in this cycle
      drop = 1'b1;
      drop_slot = SLOT_W'(outstanding[0].slot);
    end else if (quiet && drop_pct != 0 && pending_valid && chance(2)) begin
      // a request taken but not issued yet
      drop = 1'b1;
      drop_slot = SLOT_W'(pending.slot);
    end else if (quiet && (next_rand() % 10000) < drop_pct && outstanding.size() != 0) begin
      drop = 1'b1;
      drop_slot = SLOT_W'(outstanding[next_rand()%outstanding.size()].slot);
    end else if (quiet && ((next_rand() % 10000) < reset_pct || force_reset ||
                           (reset_pct != 0 && rreq_valid && rreq_ready && chance(
            5
        )))) begin
      chan_reset  = 1'b1;
      force_reset = 1'b0;
      // the sequencer forgets its queue, or keeps it and sends stale planes
      if (chance(50)) seq_queue.delete();
    end

    // directed tests
    if (inject_drop || inject_reset) begin
      drop = inject_drop;
      drop_slot = SLOT_W'(inject_slot);
      chan_reset = inject_reset;
      inject_drop = 1'b0;
      inject_reset = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // encoded-data side: a pass-through in order, whatever the read side does

  cel_cw_beat_t cw_sent        [$];
  int           cw_checked = 0;

  initial begin
    cw_valid = 1'b0;
    cw = '0;
    forever begin
      @(negedge i_clk);
      if (i_rst_n && chance(60)) begin
        cw_valid = 1'b1;
        cw = cel_cw_beat_t'({next_rand(), next_rand(), next_rand(), next_rand()});
        do @(posedge i_clk); while (!(cw_ready && i_rst_n));
        cw_sent.push_back(cw);
        #1;
        cw_valid = 1'b0;
      end
    end
  end

  // A packet starts only into an empty buffer and is on the stream in the next cycle, and the
  // sent pulse marks every accepted TLAST beat.
  int           cw_held = 0;
  bit           cw_in_packet = 0;
  bit           cw_start_due = 0;
  cel_cw_beat_t cw_start_beat;
  int           cw_starts = 0;
  int           cw_starts_waited = 0;

  always @(posedge i_clk) begin
    bit taken;
    bit emitted;
    if (!i_rst_n) begin
      cw_held = 0;
      cw_in_packet = 0;
      cw_start_due = 0;
    end else begin
      taken   = cw_valid && cw_ready;
      emitted = wr_tvalid && wr_tready;
      if (wr_packet_sent !== (emitted && wr_tlast))
        fail("sent pulse differs from the accepted TLAST");
      if (cw_ready !== ((cw_held < 2) && (cw_in_packet || cw_held == 0))) begin
        fail($sformatf(
             "encoded ready %0d with %0d beats held, in packet %0d", cw_ready, cw_held, cw_in_packet
             ));
      end
      if (cw_start_due) begin
        if (!wr_tvalid || wr_tdata != cw_start_beat.data || wr_tlast != cw_start_beat.last) begin
          fail("first beat of a packet not on the stream in the cycle after it was taken");
        end
        cw_start_due = 0;
      end
      if (cw_valid && !cw_in_packet && !cw_ready) cw_starts_waited++;
      if (taken && !cw_in_packet) begin
        if (cw_held != 0) fail("packet started into a buffer that holds beats");
        cw_start_due  = 1;
        cw_start_beat = cw;
        cw_starts++;
      end
      if (taken) cw_in_packet = !cw.last;
      cw_held += int'(taken) - int'(emitted);
    end
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      cw_sent.delete();
    end else if (wr_tvalid && wr_tready) begin
      if (cw_sent.size() == 0) begin
        fail("encoded beat without input");
      end else begin
        cel_cw_beat_t c;
        c = cw_sent.pop_front();
        if (wr_tdata != c.data || wr_tkeep != c.keep || wr_tlast != c.last ||
            wr_tuser != WR_USER_W'(c.user)) begin
          fail("encoded beat differs");
        end
        cw_checked++;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // phases

  task automatic drain(int unsigned limit);
    int unsigned waited;
    int unsigned idle;
    waited = 0;
    idle = 0;
    requests_on = 1'b0;
    // A request still offered to the port is taken once a credit frees, possibly after the
    // rest has drained, so the drain also waits for it.
    while ((seq_queue.size() != 0 || outstanding.size() != 0 || pending_valid || req_valid ||
            expected.size() != 0 || rd_tvalid || submitted.size() != 0) && waited < limit) begin
      @(posedge i_clk);
      waited++;
      // requests whose planes never come are cleared by a channel reset
      idle = (seq_queue.size() == 0 && !rd_tvalid) ? idle + 1 : 0;
      if (idle == 2000) force_reset = 1'b1;
    end
    if (waited >= limit) begin
      fail($sformatf(
           "drain timeout: seq %0d outstanding %0d expected %0d",
           seq_queue.size(),
           outstanding.size(),
           expected.size()
           ));
    end
    repeat (10) @(posedge i_clk);
    if (owed) fail($sformatf("slot %0d plane %0d has words and no report", owed_slot, owed_plane));
    foreach (release_owed[i]) begin
      if (release_owed[i] != 0)
        fail($sformatf("slot %0d still owes %0d releases", i, release_owed[i]));
    end
  endtask

  // with the planes held, exactly the credit count is issued; an entry left behind shows here
  task automatic credit_probe(int unsigned limit);
    logic [5:0] saved;
    int unsigned saved_resets;
    saved = credits;
    saved_resets = reset_pct;
    reset_pct = 0;
    credits = 6'(limit);
    hold_planes = 1'b1;
    requests_on = 1'b1;
    repeat (1500) @(posedge i_clk);
    if (outstanding.size() != limit) begin
      fail($sformatf("%0d requests outstanding with %0d credits", outstanding.size(), limit));
    end
    hold_planes = 1'b0;
    drain(400000);
    credits   = saved;
    reset_pct = saved_resets;
  endtask

  // Directed tests: one request, then a drop, a channel reset or both around a plane that has
  // sent words. A beat index of -1 means no event and -2 the last beat. An event goes with the
  // beat when its `_with` flag is set, else in the idle cycle after it. With `hold_fb` the frame
  // buffer is not ready for the two columns before the reset, so both sit in the output queue.
  localparam int NO_BEAT = -1;
  localparam int LAST_BEAT = -2;
  localparam int unsigned COL_BEATS = COL_DWORDS / 2;

  int directed_count = 0;

  task automatic run_directed(string name, int planes, int cut_plane, int drop_beat, bit drop_with,
                              int reset_beat, bit reset_with, bit hold_fb, int expect_ok,
                              int expect_skipped, int expect_release);
    seq_req_t s;
    int unsigned slot;
    int beats;
    int drop_at;
    int reset_at;
    bit cut;
    int errors_before;
    $display("%0t: directed %s", $time, name);
    errors_before = errors;
    hold_planes   = 1'b1;
    requests_on   = 1'b0;
    @(negedge i_clk);
    drive_request(planes - 1);
    while (seq_queue.size() == 0) @(posedge i_clk);
    s = seq_queue.pop_front();
    slot = outstanding[outstanding.size()-1].slot;
    tally_after_reset = 1'b0;
    tally_words = 0;
    tally_words_after_reset = 0;
    tally_release = 0;
    foreach (tally_done[i]) tally_done[i] = 0;
    @(negedge i_clk);

    cut = 1'b0;
    for (int p = 0; p < int'(s.planes) && !cut; p++) begin
      beats = (s.td + 1) / 2;
      drop_at = (p != cut_plane) ? NO_BEAT : (drop_beat == LAST_BEAT) ? beats - 1 : drop_beat;
      reset_at = (p != cut_plane) ? NO_BEAT : (reset_beat == LAST_BEAT) ? beats - 1 : reset_beat;
      for (int b = 0; b < beats; b++) begin
        cel_rd_user_t user;
        bit want_drop;
        bit want_reset;
        bit after_event;
        user = '0;
        user.plane = PLANE_W'(p);

        // hold the frame buffer once the queue has drained
        if (hold_fb && reset_at != NO_BEAT && b == reset_at + 1 - 2 * int'(COL_BEATS)) begin
          repeat (3) @(posedge i_clk);
          fb_ready_pct = 0;
          @(posedge i_clk);
          #1;
        end

        want_drop  = (b == drop_at) && drop_with;
        want_reset = (b == reset_at) && reset_with;
        if (want_drop) begin
          inject_drop = 1'b1;
          inject_slot = slot;
        end
        if (want_reset) inject_reset = 1'b1;
        send_beat({next_rand(), next_rand()}, b == beats - 1, s.id, user);
        if ((want_drop && !drop) || (want_reset && !chan_reset)) begin
          fail($sformatf("%s: beat %0d not taken in the cycle of its event", name, b));
        end

        after_event = 1'b0;
        if (b == drop_at && !drop_with) begin
          inject_drop = 1'b1;
          inject_slot = slot;
          after_event = 1'b1;
        end
        if (b == reset_at && !reset_with) begin
          inject_reset = 1'b1;
          after_event  = 1'b1;
        end
        if (after_event) begin
          @(posedge i_clk);
          #1;
        end
        if (b == reset_at) cut = 1'b1;
      end
      fb_ready_pct = 100;
    end

    drain(40000);
    hold_planes = 1'b0;
    if (tally_done[PLANE_OK] != expect_ok || tally_done[PLANE_SKIPPED] != expect_skipped ||
        tally_done[PLANE_READ_ERR] != 0 || tally_done[PLANE_LEN_ERR] != 0 ||
        tally_release != expect_release) begin
      fail($sformatf(
           "%s: reports ok %0d skipped %0d errors %0d, releases %0d; expected %0d %0d 0, %0d",
           name,
           tally_done[PLANE_OK],
           tally_done[PLANE_SKIPPED],
           tally_done[PLANE_READ_ERR] + tally_done[PLANE_LEN_ERR],
           tally_release,
           expect_ok,
           expect_skipped,
           expect_release
           ));
    end
    if (tally_words == 0) fail($sformatf("%s: no word sent", name));
    if (hold_fb && tally_words_after_reset == 0) begin
      fail($sformatf("%s: no word left queued at the reset", name));
    end
    if (errors != errors_before) $display("%0t: directed %s failed", $time, name);
    directed_count++;
  endtask

  int dead_count = 0;

  // A channel that returns nothing holds every credit with requests whose jobs are then
  // dropped. Each drop entry must release at once, so that its job can end, and keep its credit
  // until the channel reset. The channel sequencer then returns the planes of the old ids ahead
  // of those of new requests, which must all complete.
  task automatic run_dead_channel(int unsigned limit, int unsigned fresh);
    int unsigned first_slot;
    int errors_before;
    $display("%0t: dead channel, %0d credits, %0d reads after the reset", $time, limit, fresh);
    errors_before = errors;
    credits = 6'(limit);
    hold_planes = 1'b1;
    requests_on = 1'b0;
    first_slot = next_rand() % JOB_SLOTS;
    tally_after_reset = 1'b0;
    tally_words = 0;
    tally_release = 0;
    foreach (tally_done[i]) tally_done[i] = 0;
    for (int unsigned r = 0; r < limit; r++) begin
      @(negedge i_clk);
      drive_request(0, (first_slot + r) % JOB_SLOTS);
    end
    while (outstanding.size() != limit) @(posedge i_clk);
    repeat (50) @(posedge i_clk);
    if (req_ready) fail("dead channel: request ready with every credit held");

    for (int unsigned r = 0; r < limit; r++) begin
      @(posedge i_clk);
      #1;
      inject_drop = 1'b1;
      inject_slot = (first_slot + r) % JOB_SLOTS;
    end
    repeat (20) @(posedge i_clk);
    if (tally_release != limit) begin
      fail($sformatf(
           "dead channel: %0d of %0d drop entries released before the channel reset",
           tally_release,
           limit
           ));
    end
    if (req_ready) fail("dead channel: request ready while the drop entries hold every credit");
    #1;
    inject_reset = 1'b1;
    @(posedge i_clk);
    #1;

    // the new requests are taken while the old planes are still being returned
    hold_planes = 1'b0;
    for (int unsigned r = 0; r < fresh; r++) begin
      @(negedge i_clk);
      drive_request(0, (first_slot + limit + r) % JOB_SLOTS);
    end
    drain(40000);
    if (tally_release != limit || tally_done[PLANE_OK] != fresh ||
        tally_done[PLANE_SKIPPED] != 0 || tally_done[PLANE_READ_ERR] != 0 ||
        tally_done[PLANE_LEN_ERR] != 0) begin
      fail($sformatf(
           "dead channel: releases %0d, reports ok %0d skipped %0d errors %0d; expected %0d, %0d 0 0",
           tally_release,
           tally_done[PLANE_OK],
           tally_done[PLANE_SKIPPED],
           tally_done[PLANE_READ_ERR] + tally_done[PLANE_LEN_ERR],
           limit,
           fresh
           ));
    end
    if (errors != errors_before) $display("%0t: dead channel failed", $time);
    dead_count++;
    credits = 6'd32;
  endtask

  // A request that the channel does not take is dropped, before or after a channel reset, or in
  // the cycle in which the channel takes it. Its job must end with one release within a few
  // cycles, while the request stays presented. Taken later, the request becomes a drop entry that
  // absorbs its planes and holds its credit until they have come. A read of the same slot then
  // completes. Without the drop, a channel reset leaves the held request live.
  localparam int unsigned HELD_RELEASE_CYCLES = 4;

  typedef enum int {
    HELD_DROP,
    HELD_DROP_RESET,
    HELD_RESET_DROP,
    HELD_DROP_ISSUE,
    HELD_RESET_LIVE
  } held_case_e;

  int held_count = 0;

  task automatic run_held_request(held_case_e kind, int unsigned planes);
    int unsigned slot;
    int errors_before;
    int unsigned waited;
    int unsigned dropped_releases;
    int          dropped_words;
    bit          dropped;
    $display("%0t: held request, %s, %0d planes", $time, kind.name(), planes);
    errors_before = errors;
    dropped = (kind != HELD_RESET_LIVE);
    dropped_releases = dropped ? 1 : 0;
    credits = 6'd1;
    hold_planes = 1'b1;
    requests_on = 1'b0;
    rreq_ready_pct = 0;
    slot = next_rand() % JOB_SLOTS;
    repeat (2) @(posedge i_clk);
    tally_after_reset = 1'b0;
    tally_words = 0;
    tally_release = 0;
    foreach (tally_done[i]) tally_done[i] = 0;
    @(negedge i_clk);
    drive_request(planes - 1, slot);
    repeat (20) @(posedge i_clk);
    #1;
    if (!rreq_valid || seq_queue.size() != 0) fail($sformatf("%s: request not held", kind.name()));

    if (kind == HELD_RESET_DROP || kind == HELD_RESET_LIVE) begin
      inject_reset = 1'b1;
      repeat (20) @(posedge i_clk);
      #1;
    end

    if (dropped) begin
      inject_drop = 1'b1;
      inject_slot = slot;
      if (kind == HELD_DROP_ISSUE) rreq_ready_pct = 100;
      @(posedge i_clk);
      #1;
      if (kind == HELD_DROP_ISSUE && !(drop && seq_queue.size() == 1)) begin
        fail($sformatf("%s: request not taken in the cycle of the drop", kind.name()));
      end
      waited = 0;
      while (tally_release == 0 && waited < 100) begin
        @(posedge i_clk);
        #1;
        waited++;
      end
      if (tally_release == 0 || waited > HELD_RELEASE_CYCLES) begin
        fail($sformatf(
             "%s: release %0d cycles after the drop of a held request, expected at most %0d",
             kind.name(),
             waited,
             HELD_RELEASE_CYCLES
             ));
      end
    end

    if (kind == HELD_DROP_RESET) begin
      inject_reset = 1'b1;
      @(posedge i_clk);
      #1;
    end

    // still presented, and nothing else has come out
    repeat (30) @(posedge i_clk);
    #1;
    if (kind != HELD_DROP_ISSUE && (!rreq_valid || seq_queue.size() != 0)) begin
      fail($sformatf("%s: request no longer held", kind.name()));
    end
    if (tally_release != dropped_releases || tally_words != 0 || tally_done.sum() != 0) begin
      fail($sformatf(
           "%s: before the handshake releases %0d words %0d reports %0d; expected %0d 0 0",
           kind.name(),
           tally_release,
           tally_words,
           tally_done.sum(),
           dropped_releases
           ));
    end

    // the late handshake; the entry holds the only credit until its planes have come
    rreq_ready_pct = 100;
    while (seq_queue.size() == 0) @(posedge i_clk);
    repeat (30) @(posedge i_clk);
    #1;
    if (req_ready) fail($sformatf("%s: credit free while the entry waits for its planes", kind.name()));
    hold_planes = 1'b0;
    while (seq_queue.size() != 0 || outstanding.size() != 0 || rd_tvalid) @(posedge i_clk);
    repeat (10) @(posedge i_clk);
    #1;
    if (!req_ready) fail($sformatf("%s: credit not returned after the planes", kind.name()));
    dropped_words = tally_words;
    if (tally_release != dropped_releases ||
        tally_done[PLANE_OK] != (dropped ? 0 : int'(planes)) ||
        tally_done.sum() != tally_done[PLANE_OK] || (dropped && tally_words != 0) ||
        (!dropped && tally_words == 0)) begin
      fail($sformatf(
           "%s: after the planes releases %0d words %0d reports ok %0d other %0d",
           kind.name(),
           tally_release,
           tally_words,
           tally_done[PLANE_OK],
           tally_done.sum() - tally_done[PLANE_OK]
           ));
    end

    // a new read of the same slot on the channel
    foreach (tally_done[i]) tally_done[i] = 0;
    @(negedge i_clk);
    drive_request(planes - 1, slot);
    drain(40000);
    if (tally_release != dropped_releases || tally_done[PLANE_OK] != int'(planes) ||
        tally_done.sum() != int'(planes) || tally_words == dropped_words) begin
      fail($sformatf(
           "%s: new read of the slot: releases %0d reports ok %0d other %0d words %0d",
           kind.name(),
           tally_release,
           tally_done[PLANE_OK],
           tally_done.sum() - tally_done[PLANE_OK],
           tally_words - dropped_words
           ));
    end
    if (errors != errors_before) $display("%0t: held request %s failed", $time, kind.name());
    held_count++;
    credits = 6'd32;
  endtask

  // A plane stops in the middle of its transfer and stays stopped while another job is dropped,
  // with its entry behind the plane's, its request held in the output register, or both. The
  // other job must end with its release within a few cycles. A drop of the plane's own job
  // instead releases its entry behind and its held request only after the plane's report. Then
  // the plane goes on and is reported with its words.
  localparam int unsigned STALL_CYCLES = 200;

  typedef enum int {
    STALL_BEHIND,
    STALL_HELD,
    STALL_BOTH,
    STALL_OWN,
    STALL_OWN_HELD,
    STALL_OWN_BOTH
  } stall_case_e;

  int stalled_count = 0;

  task automatic run_stalled_plane(stall_case_e kind, int unsigned planes);
    int unsigned plane_slot;
    int unsigned behind_slot;
    int unsigned held_slot;
    int unsigned drops;
    int unsigned early_releases;
    int unsigned late_releases;
    int unsigned waited;
    int unsigned beats;
    int unsigned stall_at;
    int unsigned reported_at;
    bit own;
    bit behind;
    bit held;
    int errors_before;
    seq_req_t s;
    $display("%0t: stalled plane, %s, %0d planes", $time, kind.name(), planes);
    own = (kind == STALL_OWN || kind == STALL_OWN_HELD || kind == STALL_OWN_BOTH);
    behind = (kind != STALL_HELD && kind != STALL_OWN_HELD);
    held = (kind != STALL_BEHIND && kind != STALL_OWN);
    errors_before = errors;
    credits = 6'd32;
    hold_planes = 1'b1;
    requests_on = 1'b0;
    rreq_ready_pct = 100;
    plane_slot = next_rand() % JOB_SLOTS;
    behind_slot = (plane_slot + 1 + next_rand() % (JOB_SLOTS - 2)) % JOB_SLOTS;
    held_slot = (behind_slot + 1) % JOB_SLOTS;
    if (own) begin
      behind_slot = plane_slot;
      held_slot   = plane_slot;
    end
    repeat (2) @(posedge i_clk);
    tally_after_reset = 1'b0;
    tally_words = 0;
    tally_release = 0;
    foreach (tally_done[i]) tally_done[i] = 0;

    // the plane's request, then the other job's
    @(negedge i_clk);
    drive_request(planes - 1, plane_slot);
    while (seq_queue.size() == 0) @(posedge i_clk);
    s = seq_queue.pop_front();
    if (behind) begin
      @(negedge i_clk);
      drive_request(next_rand() % 3, behind_slot);
      while (seq_queue.size() == 0) @(posedge i_clk);
    end
    if (held) begin
      rreq_ready_pct = 0;
      @(negedge i_clk);
      drive_request(next_rand() % 3, held_slot);
      repeat (5) @(posedge i_clk);
      #1;
      if (!rreq_valid) fail($sformatf("%s: request not held", kind.name()));
    end

    // at least two words out, then the stream stops
    @(negedge i_clk);
    beats = (s.td + 1) / 2;
    stall_at = 2 * COL_BEATS + 1 + next_rand() % (beats - 2 * COL_BEATS - 2);
    for (int unsigned b = 0; b < stall_at; b++) begin
      cel_rd_user_t user;
      user = '0;
      send_beat({next_rand(), next_rand()}, 1'b0, s.id, user);
    end
    repeat (10) @(posedge i_clk);
    #1;
    if (tally_words < 2 || tally_done.sum() != 0 || tally_release != 0) begin
      fail($sformatf("%s: before the drops words %0d reports %0d releases %0d", kind.name(),
                     tally_words, tally_done.sum(), tally_release));
    end

    // drops while the plane is stopped, one for the plane's own job
    drops = 0;
    if (behind) begin
      inject_drop = 1'b1;
      inject_slot = behind_slot;
      @(posedge i_clk);
      #1;
      drops++;
    end
    if (held && !(own && behind)) begin
      inject_drop = 1'b1;
      inject_slot = held_slot;
      @(posedge i_clk);
      #1;
      drops++;
    end

    // the drop must have found the plane's words unreported and the request held
    if (own && !(drop && owed && owed_slot == plane_slot)) begin
      fail($sformatf("%s: no word of the plane waits for its report at the drop", kind.name()));
    end
    if (held && !(drop && rreq_valid && !rreq_ready && pending_valid && pending.drop &&
                  pending.slot == held_slot && seq_queue.size() == int'(behind))) begin
      fail($sformatf("%s: request of slot %0d not held at the drop", kind.name(), held_slot));
    end

    early_releases = own ? 0 : drops;
    late_releases = own ? int'(behind) + int'(held) + int'(planes > 1) : 0;
    waited = 0;
    while (waited < STALL_CYCLES) begin
      @(posedge i_clk);
      #1;
      waited++;
      if (tally_release < early_releases && waited == HELD_RELEASE_CYCLES) begin
        fail($sformatf("%s: %0d of %0d releases %0d cycles after the last drop, plane stopped",
                       kind.name(), tally_release, early_releases, HELD_RELEASE_CYCLES));
      end
    end
    if (tally_release != early_releases || tally_done.sum() != 0 || rd_tvalid) begin
      fail($sformatf("%s: with the plane stopped releases %0d reports %0d; expected %0d 0",
                     kind.name(), tally_release, tally_done.sum(), early_releases));
    end

    // the rest of the plane, then its other planes
    @(negedge i_clk);
    for (int unsigned b = stall_at; b < beats; b++) begin
      cel_rd_user_t user;
      user = '0;
      send_beat({next_rand(), next_rand()}, b == beats - 1, s.id, user);
    end
    waited = 0;
    reported_at = 0;
    while ((tally_done.sum() == 0 || tally_release != early_releases + late_releases) &&
           waited < 100) begin
      @(posedge i_clk);
      #1;
      waited++;
      if (tally_done.sum() != 0 && reported_at == 0) reported_at = waited;
    end
    if (tally_done[PLANE_OK] != 1 || tally_release != early_releases + late_releases ||
        waited > 10) begin
      fail($sformatf("%s: %0d cycles after the plane reports ok %0d releases %0d; expected 1 %0d",
                     kind.name(), waited, tally_done[PLANE_OK], tally_release,
                     early_releases + late_releases));
    end
    if (own && waited - reported_at > HELD_RELEASE_CYCLES + late_releases) begin
      fail($sformatf("%s: last release %0d cycles after the report, expected at most %0d",
                     kind.name(), waited - reported_at, HELD_RELEASE_CYCLES + late_releases));
    end

    // a released request stays presented until the channel takes it
    if (held && (!rreq_valid || seq_queue.size() != int'(behind))) begin
      fail($sformatf("%s: request no longer held after its release", kind.name()));
    end
    for (int unsigned p = 1; p < planes; p++) send_plane(s.id, p, s.td, 0);

    // the dropped requests take their planes and retire
    rreq_ready_pct = 100;
    hold_planes = 1'b0;
    drain(40000);
    if (tally_release != early_releases + late_releases ||
        tally_done[PLANE_OK] != (own ? 1 : int'(planes)) ||
        tally_done.sum() != tally_done[PLANE_OK]) begin
      fail($sformatf("%s: at the end releases %0d reports ok %0d other %0d", kind.name(),
                     tally_release, tally_done[PLANE_OK], tally_done.sum() - tally_done[PLANE_OK]));
    end

    // every credit of the case has come back
    if (own) credit_probe(int'(behind) + int'(held) + 1);
    if (errors != errors_before) $display("%0t: stalled plane %s failed", $time, kind.name());
    stalled_count++;
  endtask

  task automatic run_phase(string name, int unsigned cycles);
    $display("%0t: phase %s", $time, name);
    requests_on = 1'b1;
    repeat (cycles) @(posedge i_clk);
    drain(400000);
    credit_probe(1 + next_rand() % 6);
  endtask

  initial begin
    int total_words;
    drop = 1'b0;
    drop_slot = '0;
    chan_reset = 1'b0;
    credits = 6'd32;
    rreq_ready = 1'b0;
    fb_ready = 1'b0;
    done_ready = 1'b0;
    wr_tready = 1'b0;
    model_block_reset();
    foreach (meta_seen[i]) meta_seen[i] = 0;
    foreach (count_status[i]) count_status[i] = 0;
    repeat (4) @(posedge i_clk);
    #1;
    i_rst_n = 1'b1;

    // clean planes, no backpressure
    run_phase("clean", 30000);

    // backpressure on every side
    fb_ready_pct = 70;
    done_ready_pct = 60;
    rreq_ready_pct = 40;
    tvalid_pct = 70;
    wr_ready_pct = 50;
    run_phase("backpressure", 30000);

    // faults and stray planes
    fault_pct = 30;
    stale_pct = 20;
    run_phase("faults", 40000);

    // drops
    drop_pct = 20;
    run_phase("drops", 40000);

    // channel resets under traffic
    reset_pct = 3;
    run_phase("channel reset", 60000);
    reset_pct = 0;
    drop_pct  = 0;

    credits   = 6'd63;
    run_phase("credits 63", 20000);

    // block reset under traffic, then a request in the first cycle after it
    requests_on = 1'b1;
    fault_pct   = 10;
    repeat (5000) @(posedge i_clk);
    requests_on = 1'b0;
    @(negedge i_clk);
    i_rst_n = 1'b0;
    req_valid = 1'b1;
    req = '0;
    req.payload_bits = 16'(8 * (FRAME_DATA_BYTES + CRC_BYTES));
    req.mb = MB_W'(MB_MIN);
    req.kb = COL_W'((8 * (FRAME_DATA_BYTES + CRC_BYTES) + Z - 1) / Z);
    req.slot = SLOT_W'(5);
    req_target = '0;
    repeat (3) @(posedge i_clk);
    #1;
    i_rst_n = 1'b1;
    @(posedge i_clk);
    if (!req_ready) fail("request not taken in the first cycle after reset");
    submitted.push_back('{req, req_target});
    meta_seen[0]++;
    #1;
    req_valid = 1'b0;
    run_phase("after block reset", 20000);

    // every plane with words sent is reported, before any release of its entry
    fb_ready_pct = 100;
    done_ready_pct = 100;
    rreq_ready_pct = 100;
    tvalid_pct = 100;
    fault_pct = 0;
    stale_pct = 0;
    drop_pct = 0;
    reset_pct = 0;
    run_directed(.name("drop, plane completes"), .planes(2), .cut_plane(0),
                 .drop_beat(2 * COL_BEATS), .drop_with(0), .reset_beat(NO_BEAT), .reset_with(0),
                 .hold_fb(0), .expect_ok(1), .expect_skipped(0), .expect_release(1));
    run_directed(.name("drop with the last beat"), .planes(1), .cut_plane(0), .drop_beat(LAST_BEAT),
                 .drop_with(1), .reset_beat(NO_BEAT), .reset_with(0), .hold_fb(0), .expect_ok(1),
                 .expect_skipped(0), .expect_release(0));
    run_directed(.name("drop in the last plane"), .planes(1), .cut_plane(0),
                 .drop_beat(2 * COL_BEATS), .drop_with(0), .reset_beat(NO_BEAT), .reset_with(0),
                 .hold_fb(0), .expect_ok(1), .expect_skipped(0), .expect_release(0));
    run_directed(.name("drop in plane 1 of 2"), .planes(2), .cut_plane(1),
                 .drop_beat(2 * COL_BEATS), .drop_with(1), .reset_beat(NO_BEAT), .reset_with(0),
                 .hold_fb(0), .expect_ok(2), .expect_skipped(0), .expect_release(0));
    run_directed(.name("channel reset mid-plane"), .planes(2), .cut_plane(0), .drop_beat(NO_BEAT),
                 .drop_with(0), .reset_beat(6 * COL_BEATS - 1), .reset_with(0), .hold_fb(1),
                 .expect_ok(0), .expect_skipped(2), .expect_release(0));
    run_directed(.name("drop, then channel reset mid-plane"), .planes(1), .cut_plane(0),
                 .drop_beat(2 * COL_BEATS), .drop_with(0), .reset_beat(6 * COL_BEATS - 1),
                 .reset_with(0), .hold_fb(1), .expect_ok(0), .expect_skipped(1),
                 .expect_release(0));
    run_directed(.name("drop, then channel reset in plane 1"), .planes(3), .cut_plane(1),
                 .drop_beat(2 * COL_BEATS), .drop_with(0), .reset_beat(6 * COL_BEATS - 1),
                 .reset_with(0), .hold_fb(1), .expect_ok(1), .expect_skipped(1),
                 .expect_release(1));
    run_directed(.name("drop and channel reset in one idle cycle"), .planes(2), .cut_plane(0),
                 .drop_beat(6 * COL_BEATS - 1), .drop_with(0), .reset_beat(6 * COL_BEATS - 1),
                 .reset_with(0), .hold_fb(1), .expect_ok(0), .expect_skipped(1),
                 .expect_release(1));
    run_directed(.name("drop and channel reset with a beat"), .planes(2), .cut_plane(0),
                 .drop_beat(3 * COL_BEATS + 1), .drop_with(1), .reset_beat(3 * COL_BEATS + 1),
                 .reset_with(1), .hold_fb(0), .expect_ok(0), .expect_skipped(1),
                 .expect_release(1));
    run_directed(.name("drop and channel reset with the last beat"), .planes(2), .cut_plane(0),
                 .drop_beat(LAST_BEAT), .drop_with(1), .reset_beat(LAST_BEAT), .reset_with(1),
                 .hold_fb(0), .expect_ok(1), .expect_skipped(0), .expect_release(1));
    run_directed(.name("channel reset with the last beat"), .planes(2), .cut_plane(0),
                 .drop_beat(NO_BEAT), .drop_with(0), .reset_beat(LAST_BEAT), .reset_with(1),
                 .hold_fb(0), .expect_ok(1), .expect_skipped(1), .expect_release(0));

    // reads on a channel reset after it held every credit with dropped requests
    run_dead_channel(6, 8);
    run_dead_channel(1 + next_rand() % 32, 1 + next_rand() % 40);

    // dropped requests the channel has not taken
    run_held_request(HELD_DROP, 1);
    run_held_request(HELD_DROP, 3);
    run_held_request(HELD_DROP_RESET, 2);
    run_held_request(HELD_RESET_DROP, 1);
    run_held_request(HELD_DROP_ISSUE, 2);
    run_held_request(HELD_RESET_LIVE, 2);

    // a plane of another job stopped in transfer
    run_stalled_plane(STALL_BEHIND, 1);
    run_stalled_plane(STALL_HELD, 2);
    run_stalled_plane(STALL_BOTH, 1 + next_rand() % 3);
    run_stalled_plane(STALL_OWN, 1);
    run_stalled_plane(STALL_OWN, 2);
    run_stalled_plane(STALL_OWN_HELD, 1);
    run_stalled_plane(STALL_OWN_HELD, 2);
    run_stalled_plane(STALL_OWN_BOTH, 2);

    repeat (20) @(posedge i_clk);
    total_words = count_words;
    $display("words %0d, done ok %0d read %0d len %0d skipped %0d, releases %0d, orphans %0d",
             total_words, count_status[PLANE_OK], count_status[PLANE_READ_ERR],
             count_status[PLANE_LEN_ERR], count_status[PLANE_SKIPPED], count_release, count_orphan);
    $display("newer-id skips %0d, channel resets %0d (%0d mid-plane), drops %0d, encoded beats %0d",
             count_skip_newer, count_resets, count_resets_mid, count_drops, cw_checked);
    $display("encoded packets %0d, %0d cycles with a packet start held back", cw_starts,
             cw_starts_waited);
    $display("drops at the end of a plane of the job %0d", count_drop_at_end);
    foreach (meta_seen[i]) if (meta_seen[i] == 0) fail($sformatf("meta length %0d unused", 8 * i));
    foreach (count_status[i]) if (count_status[i] < 3) fail($sformatf("status %0d rare", i));
    if (count_release < 3 || count_orphan < 3 || count_skip_newer < 3 || count_resets_mid < 3 ||
        count_drop_at_end < 1 || directed_count != 11 || dead_count != 2 || held_count != 6 ||
        stalled_count != 8 || cw_checked < 1000 || cw_starts < 100 || cw_starts_waited < 100) begin
      fail("a case was not reached");
    end
    if (errors != 0) begin
      $display("FAIL: %s: %0d errors", TEST_NAME, errors);
      $fatal(1);
    end
    $display("PASS: %s", TEST_NAME);
    $finish;
  end

  initial begin
    #100us;
    $display("FAIL: %s: watchdog, no end after 10 million cycles", TEST_NAME);
    $fatal(1);
  end

endmodule
