module tb_t2_engine;
  import cel_pkg::*;
  import cel_t2_pkg::*;

  localparam int unsigned NUM_TABLES = 8;
  localparam int STOP_NONE = 0;
  localparam int STOP_DECODE = 1;
  localparam int STOP_OTHER = 2;
  localparam int STOP_LOAD = 3;
  localparam int STOP_LATE = 4;
  localparam int FAULT_NONE = 0;
  localparam int FAULT_SINGLE = 1;
  localparam int FAULT_DOUBLE = 2;
  localparam int FAULT_HARD_SINGLE = 3;
  localparam int FAULT_HARD_DOUBLE = 4;
  localparam int FAULT_FIFO_SINGLE = 5;
  localparam int FAULT_FIFO_DOUBLE = 6;
  localparam int FAULT_LIST_SINGLE = 7;
  localparam int FAULT_LIST_DOUBLE = 8;
  localparam int FAULT_REPLAY_SINGLE = 9;
  localparam int FAULT_REPLAY_DOUBLE = 10;
  localparam int OP_BCAST = 0;
  localparam int OP_FRAME = 1;
  localparam int OP_BAD = 2;
  localparam int unsigned HARD_STORED_W = Z + Z / 64 * 8;

  class t2_code;
    int mb;
    int nb;
    int rows  [$];
    int cols  [$];
    int shifts[$];
  endclass

  class t2_frame;
    int tag;
    int slot;
    int code;
    int table_id;
    int payload_bits;
    bit relaxed;
    int limit;
    int m;
    int norm;
    int stop_kind;
    int stop_at;
    int fault;
    int fault_at;
    int rewrite_slot;
    int rewrite_table;
    int reset_at;
    bit isolated;
    int load_stall;
    int unload_stall;
    int load_ecc_col;
    int cols[$];
    logic [4*Z-1:0] llr[$];
    logic [Z-1:0] written[$];
    bit exp_converged;
    bit exp_stopped;
    bit exp_ecc;
    bit exp_load_ecc;
    int exp_iterations;
    int exp_0to1;
    int exp_1to0;
    int exp_weight;
    bit defined;
    logic [Z-1:0] exp_words[$];
    bit got_result;
    bit got_converged;
    bit got_last;
    int unloaded;
    logic [Z-1:0] got[$];
    longint load_done;
    int queue_at_load[4];
    longint result_at;
    bit forgotten;
    bit done;
  endclass

  class t2_mirror;
    int a;
    int b;
    logic [Z-1:0] word[$];
    logic [Z-1:0] zero[$];
  endclass

  logic                        clk;
  logic                        rst_n;
  logic           [ITER_W-1:0] iter_limit;
  logic           [RELAX_W-1:0] relax_m;
  logic           [NORM_W-1:0] norm;
  logic                        bcast_valid;
  cel_bcast_t                  bcast;
  logic                        bcast_ack;
  logic                        load_valid;
  logic                        load_ready;
  cel_t2_job_t                 load_job;
  cel_fb_llr_word_t            load_word;
  logic                        stop;
  logic           [SLOT_W-1:0] stop_slot;
  logic                        result_valid;
  logic                        result_ready;
  cel_t2_result_t              result;
  logic                        unload_valid;
  logic                        unload_ready;
  logic           [ COL_W-1:0] unload_col;
  logic           [     Z-1:0] unload_data;
  logic                        unload_last;
  logic           [SLOT_W-1:0] unload_slot;
  logic                        unload_ecc_fail;
  logic                        copy_corrected;
  logic                        copy_failed;
  logic           [NUM_CODES-1:0] copy_bad;
  logic           [       1:0] queue_corrected;
  logic           [       1:0] queue_failed;
  logic                        busy;

  cel_t2_engine dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_iter_limit     (iter_limit),
      .i_relax_m        (relax_m),
      .i_norm           (norm),
      .i_bcast_valid    (bcast_valid),
      .i_bcast          (bcast),
      .o_bcast_ack      (bcast_ack),
      .i_load_valid     (load_valid),
      .o_load_ready     (load_ready),
      .i_load_job       (load_job),
      .i_load_word      (load_word),
      .i_stop           (stop),
      .i_stop_slot      (stop_slot),
      .o_result_valid   (result_valid),
      .i_result_ready   (result_ready),
      .o_result         (result),
      .o_unload_valid   (unload_valid),
      .i_unload_ready   (unload_ready),
      .o_unload_col     (unload_col),
      .o_unload_data    (unload_data),
      .o_unload_last    (unload_last),
      .o_unload_slot    (unload_slot),
      .o_unload_ecc_fail(unload_ecc_fail),
      .o_copy_corrected (copy_corrected),
      .o_copy_failed    (copy_failed),
      .o_copy_bad       (copy_bad),
      .o_queue_corrected(queue_corrected),
      .o_queue_failed   (queue_failed),
      .o_busy           (busy)
  );

  t2_code   tables       [NUM_TABLES];
  int       op_kind      [$];
  int       op_a         [$];
  int       op_b         [$];
  int       op_c         [$];
  int       op_d         [$];
  t2_frame  frames       [$];
  t2_frame  by_tag       [int];
  t2_frame  by_slot      [int];
  t2_mirror mirrors      [$];
  int       ipair_a      [$];
  int       ipair_b      [$];
  int       ipair_iters  [$];
  int       ipair_edges  [$];
  int       ipair_cycles [$];
  int       slot_table   [int];
  int       errors = 0;
  int       checked_words = 0;
  int       frames_done = 0;
  int       stops_seen = 0;
  int       ecc_seen = 0;
  int       miscorrections = 0;
  int       copy_corrected_seen = 0;
  int       copy_failed_seen = 0;
  int       queue_seen[4] = '{0, 0, 0, 0};
  int       queue_checked = 0;
  int       bad_checks = 0;
  int       planted_miscorrections = 0;
  int       unload_stall_now = 0;
  longint   cycle = 0;
  longint   stop_cycle [$];
  int       stop_slots [$];
  int       timeout_cycles;
  bit       verbose;
  string    vectors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  int frame_errors[int];

  // pass-1 reads served by each bypass source (the write of the next cycle, the write port, the
  // writes of one and two cycles before) and pairs set aside
  longint bypass_reads[4];
  longint set_aside_moves = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < 2; s++) begin
        automatic int source = int'(dut.u_bypass.source_r[0][s]);
        if (source != 0) bypass_reads[source-1]++;
      end
      if (dut.u_sched.move) set_aside_moves++;
    end
  end

  function automatic void fail(string message, int tag = -1);
    errors++;
    frame_errors[tag] = frame_errors.exists(tag) ? frame_errors[tag] + 1 : 1;
    if (frame_errors[tag] <= 3) $display("error: %0d: %s", cycle, message);
  endfunction

  // vectors
  task automatic read_vectors();
    int fd;
    string key;
    int n;
    int count;
    int z;
    int index;
    t2_frame f;
    fd = $fopen(vectors, "r");
    if (fd == 0) $fatal(1, "FAIL: t2-engine: cannot open %s", vectors);
    forever begin
      n = $fscanf(fd, "%s", key);
      if (n != 1 || key == "end") break;
      if (key == "z") begin
        n = $fscanf(fd, "%d\n", z);
        if (z != Z) $fatal(1, "FAIL: t2-engine: vectors for Z = %0d, build has %0d", z, Z);
      end else if (key == "code") begin
        t2_code c = new();
        n = $fscanf(fd, "%d %d %d %d\n", index, c.mb, c.nb, count);
        for (int i = 0; i < count; i++) begin
          int r;
          int col;
          int s;
          n = $fscanf(fd, " e %d %d %d\n", r, col, s);
          c.rows.push_back(r);
          c.cols.push_back(col);
          c.shifts.push_back(s);
        end
        tables[index] = c;
      end else if (key == "bcast") begin
        int slot;
        int table_id;
        n = $fscanf(fd, "%d %d\n", slot, table_id);
        op_kind.push_back(OP_BCAST);
        op_a.push_back(slot);
        op_b.push_back(table_id);
        op_c.push_back(0);
        op_d.push_back(0);
      end else if (key == "bad") begin
        int mask;
        int corrected;
        int failed;
        n = $fscanf(fd, "%d %d %d\n", mask, corrected, failed);
        op_kind.push_back(OP_BAD);
        op_a.push_back(mask);
        op_b.push_back(corrected);
        op_c.push_back(failed);
        op_d.push_back(0);
      end else if (key == "frame") begin
        int unused_slot;
        f = new();
        n = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
            f.tag,
            unused_slot,
            f.code,
            f.payload_bits,
            f.relaxed,
            f.limit,
            f.m,
            f.norm,
            count,
            f.stop_kind,
            f.stop_at,
            f.fault,
            f.fault_at,
            f.rewrite_slot,
            f.rewrite_table,
            f.reset_at,
            f.isolated,
            f.load_stall,
            f.unload_stall,
            f.load_ecc_col
        );
        for (int i = 0; i < count; i++) begin
          int col;
          logic [4*Z-1:0] w;
          n = $fscanf(fd, " w %d %h\n", col, w);
          f.cols.push_back(col);
          f.llr.push_back(w);
        end
        for (int i = 0; i < count; i++) begin
          int col;
          logic [Z-1:0] w;
          n = $fscanf(fd, " c %d %h\n", col, w);
          if (col != f.cols[i]) $fatal(1, "FAIL: t2-engine: vector file out of order");
          f.written.push_back(w);
        end
        n = $fscanf(
            fd,
            " x %d %d %d %d %d %d %d %d %d\n",
            f.exp_converged,
            f.exp_stopped,
            f.exp_ecc,
            f.exp_load_ecc,
            f.exp_iterations,
            f.exp_0to1,
            f.exp_1to0,
            f.exp_weight,
            f.defined
        );
        for (int i = 0; i < count; i++) begin
          int col;
          logic [Z-1:0] w;
          n = $fscanf(fd, " d %d %h\n", col, w);
          if (col != f.cols[i]) $fatal(1, "FAIL: t2-engine: vector file out of order");
          f.exp_words.push_back(w);
        end
        f.slot = f.tag % JOB_SLOTS;
        frames.push_back(f);
        by_tag[f.tag] = f;
        op_kind.push_back(OP_FRAME);
        op_a.push_back(f.tag);
        op_b.push_back(0);
        op_c.push_back(0);
        op_d.push_back(0);
      end else if (key == "mirror") begin
        t2_mirror mr = new();
        n = $fscanf(fd, "%d %d %d\n", mr.a, mr.b, count);
        for (int i = 0; i < count; i++) begin
          int col;
          logic [Z-1:0] w;
          logic [Z-1:0] zero;
          n = $fscanf(fd, " m %d %h %h\n", col, w, zero);
          mr.word.push_back(w);
          mr.zero.push_back(zero);
        end
        mirrors.push_back(mr);
      end else if (key == "ipair") begin
        int a;
        int b;
        int iters;
        int edges;
        int cycles;
        n = $fscanf(fd, "%d %d %d %d %d\n", a, b, iters, edges, cycles);
        ipair_a.push_back(a);
        ipair_b.push_back(b);
        ipair_iters.push_back(iters);
        ipair_edges.push_back(edges);
        ipair_cycles.push_back(cycles);
      end else begin
        $fatal(1, "FAIL: t2-engine: bad vector line %s", key);
      end
    end
    $fclose(fd);
  endtask

  // code broadcast, one beat per cycle
  task automatic broadcast(int slot, int table_id);
    t2_code c = tables[table_id];
    bit acked = 0;
    cel_bcast_t beat;
    beat = '0;
    beat.code = CODE_W'(slot);
    beat.mb = MB_W'(c.mb);
    beat.nb = COL_W'(c.nb);
    beat.count = CIRC_W'(c.rows.size());
    beat.kind = BC_HEADER;
    bcast_valid = 1'b1;
    bcast = beat;
    for (int i = 0; i < c.rows.size(); i++) begin
      @(negedge clk);
      beat.kind = BC_ENTRY;
      beat.row = ROW_W'(c.rows[i]);
      beat.col = COL_W'(c.cols[i]);
      beat.shift = SHIFT_W'(c.shifts[i]);
      bcast = beat;
      #0.5 acked |= bcast_ack;
    end
    @(negedge clk);
    beat.kind = BC_COMMIT;
    beat.row = '0;
    beat.col = '0;
    beat.shift = '0;
    bcast = beat;
    for (int i = 0; i < 4000 && !acked; i++) begin
      @(negedge clk);
      bcast_valid = 1'b0;
      bcast = '0;
      #0.5 acked |= bcast_ack;
    end
    @(negedge clk);
    bcast_valid = 1'b0;
    if (!acked) fail($sformatf("no acknowledge of the broadcast of code %0d", slot));
    slot_table[slot] = table_id;
    if (verbose) $display("%0d: code %0d holds table %0d", cycle, slot, table_id);
  endtask

  function automatic bit all_done();
    foreach (frames[i]) if (frames[i].load_done > 0 && !frames[i].done) return 0;
    return 1;
  endfunction

  task automatic wait_idle();
    while (!all_done() || busy) @(negedge clk);
  endtask

  task automatic wait_cycles(longint target);
    while (cycle < target) @(negedge clk);
  endtask

  // mid-decode reset: every output quiet while it lasts, the frame is forgotten
  task automatic reset_engine(t2_frame f);
    @(negedge clk);
    rst_n = 1'b0;
    for (int i = 0; i < 6; i++) begin
      @(negedge clk);
      #0.5;
      if (result_valid || unload_valid || bcast_ack)
        fail("an output is asserted in reset", f.tag);
    end
    f.forgotten = 1;
    f.done = 1;
    by_slot.delete(f.slot);
    frames_done++;
    slot_table.delete();
    rst_n = 1'b1;
  endtask

  // settings of the next frame go on the ports while the previous frame still decodes
  task automatic apply_settings(t2_frame f, t2_frame previous);
    if (previous != null && !previous.done) wait_cycles(previous.load_done + 60);
    @(negedge clk);
    iter_limit = ITER_W'(f.limit);
    relax_m = RELAX_W'(f.m);
    norm = NORM_W'(f.norm);
  endtask

  task automatic load_frame(t2_frame f);
    by_slot[f.slot] = f;
    unload_stall_now = f.unload_stall;
    load_job = '0;
    load_job.slot = SLOT_W'(f.slot);
    load_job.code = CODE_W'(f.code);
    load_job.payload_bits = 16'(f.payload_bits);
    load_job.relaxed = f.relaxed;
    for (int i = 0; i < f.cols.size(); i++) begin
      bit sent = 0;
      while (!sent) begin
        @(negedge clk);
        load_valid = ($urandom_range(99) >= f.load_stall);
        load_word.col = COL_W'(f.cols[i]);
        load_word.last = (i == f.cols.size() - 1);
        load_word.ecc_fail = (f.cols[i] == f.load_ecc_col);
        load_word.llr = f.llr[i];
        #0.5;
        if (load_valid && load_ready) sent = 1;
      end

      // stop while the frame loads, after a few of its words
      if (f.stop_kind == STOP_LOAD && i == f.stop_at) begin
        stop_cycle.push_back(cycle);
        stop_slots.push_back(f.slot);
      end
    end
    f.load_done = cycle;
    f.queue_at_load = queue_seen;
    @(negedge clk);
    load_valid = 1'b0;
    load_word.last = 1'b0;
    if (verbose) $display("%0d: frame %0d loaded", cycle, f.tag);
  endtask

  // Bad codes of the copy once every frame is done, and the row-list reads reported since the last
  // check: expected 1 when some must have been reported, 0 when none may, -1 for either.
  task automatic check_copy(int mask, int corrected, int failed);
    wait_idle();
    repeat (4) @(negedge clk);
    bad_checks++;
    if (int'(copy_bad) != mask)
      fail($sformatf("code copy: bad codes %b, expected %b", copy_bad, NUM_CODES'(mask)));
    if ((corrected == 1 && copy_corrected_seen == 0) || (corrected == 0 && copy_corrected_seen != 0))
      fail($sformatf("code copy: %0d corrected row-list reads since the last check, expected %s",
                     copy_corrected_seen, corrected == 1 ? "some" : "none"));
    if ((failed == 1 && copy_failed_seen == 0) || (failed == 0 && copy_failed_seen != 0))
      fail($sformatf("code copy: %0d uncorrectable row-list reads since the last check, expected %s",
                     copy_failed_seen, failed == 1 ? "some" : "none"));
    if (verbose)
      $display("%0d: code copy bad %b, %0d corrected and %0d uncorrectable reads", cycle, copy_bad,
               copy_corrected_seen, copy_failed_seen);
    copy_corrected_seen = 0;
    copy_failed_seen = 0;
  endtask

  // Edge FIFO and replay queue reports of one frame, counted from the end of its load, when its
  // decode starts, to its result: [0] and [1] corrected and uncorrectable FIFO reads, [2] and [3]
  // those of the replay queue. A frame with a fault in one of them reports it there and nothing
  // in the other, and every other frame reports nothing.
  function automatic void check_queues(t2_frame f);
    int seen[4];
    int want[4] = '{0, 0, 0, 0};
    string names[4] = '{"corrected edge-FIFO", "uncorrectable edge-FIFO", "corrected replay",
                        "uncorrectable replay"};
    if (f.reset_at >= 0) return;
    foreach (seen[i]) seen[i] = queue_seen[i] - f.queue_at_load[i];
    case (f.fault)
      FAULT_FIFO_SINGLE: want[0] = 1;
      FAULT_FIFO_DOUBLE: want[1] = f.exp_ecc ? 1 : -1;
      FAULT_REPLAY_SINGLE: want[2] = 1;
      FAULT_REPLAY_DOUBLE: want[3] = f.exp_ecc ? 1 : -1;
      default: ;
    endcase
    if (f.fault == FAULT_FIFO_DOUBLE) want[0] = -1;
    if (f.fault == FAULT_REPLAY_DOUBLE) want[2] = -1;
    foreach (seen[i])
      if ((want[i] == 1 && seen[i] == 0) || (want[i] == 0 && seen[i] != 0))
        fail($sformatf("frame %0d: %0d %s reports, expected %s", f.tag, seen[i], names[i],
                       want[i] == 1 ? "some" : "none"), f.tag);
    if (f.fault >= FAULT_FIFO_SINGLE && f.fault != FAULT_LIST_SINGLE &&
        f.fault != FAULT_LIST_DOUBLE)
      queue_checked++;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      queue_seen[0] += int'(queue_corrected[0]);
      queue_seen[1] += int'(queue_failed[0]);
      queue_seen[2] += int'(queue_corrected[1]);
      queue_seen[3] += int'(queue_failed[1]);
      if (copy_corrected && copy_failed) fail("code copy: corrected and uncorrectable in one cycle");
      copy_corrected_seen += int'(copy_corrected);
      copy_failed_seen += int'(copy_failed);
    end
  end

  // the sequence of broadcasts and frames
  task automatic run_ops();
    t2_frame previous = null;
    for (int n = 0; n < op_kind.size(); n++) begin
      if (op_kind[n] == OP_BCAST) begin
        broadcast(op_a[n], op_b[n]);
        continue;
      end
      if (op_kind[n] == OP_BAD) begin
        check_copy(op_a[n], op_b[n], op_c[n]);
        continue;
      end
      begin
        t2_frame f = by_tag[op_a[n]];
        if (f.isolated) wait_idle();
        apply_settings(f, previous);
        f.table_id = slot_table.exists(f.code) ? slot_table[f.code] : -1;
        load_frame(f);
        previous = f;

        // actions in the frame's decode
        if (f.stop_kind == STOP_DECODE) begin
          stop_cycle.push_back(f.load_done + longint'(f.stop_at));
          stop_slots.push_back(f.slot);
        end else if (f.stop_kind == STOP_OTHER) begin
          stop_cycle.push_back(f.load_done + longint'(f.stop_at));
          stop_slots.push_back((f.slot + 1) % JOB_SLOTS);
        end
        if (f.fault != FAULT_NONE) begin
          wait_cycles(f.load_done + longint'(f.fault_at));
          if (f.fault >= FAULT_REPLAY_SINGLE) begin
            tb_t2_fault_pkg::depth = REPLAY_DEPTH;
            tb_t2_fault_pkg::width = 0;
          end else if (f.fault >= FAULT_LIST_SINGLE) begin
            tb_t2_fault_pkg::depth = MB_MAX * LIST_LEN;
            tb_t2_fault_pkg::width = 0;
          end else if (f.fault >= FAULT_FIFO_SINGLE) begin
            tb_t2_fault_pkg::depth = FIFO_DEPTH;
            tb_t2_fault_pkg::width = 0;
          end else if (f.fault >= FAULT_HARD_SINGLE) begin
            tb_t2_fault_pkg::depth = BANK_WORDS;
            tb_t2_fault_pkg::width = HARD_STORED_W;
          end else begin
            tb_t2_fault_pkg::depth = MSG_WORDS;
            tb_t2_fault_pkg::width = 0;
          end
          tb_t2_fault_pkg::double_bit = (f.fault == FAULT_DOUBLE || f.fault == FAULT_HARD_DOUBLE ||
                                         f.fault == FAULT_FIFO_DOUBLE ||
                                         f.fault == FAULT_LIST_DOUBLE ||
                                         f.fault == FAULT_REPLAY_DOUBLE);
          tb_t2_fault_pkg::request++;
          if (verbose) $display("%0d: faults placed, kind %0d", cycle, f.fault);
        end
        if (f.rewrite_slot >= 0) begin
          wait_cycles(f.load_done + 50);
          if (!busy) fail("rewrite test: the frame is not decoding any more", f.tag);
          broadcast(f.rewrite_slot, f.rewrite_table);
        end
        if (f.reset_at >= 0) begin
          wait_cycles(f.load_done + longint'(f.reset_at));
          if (!busy) fail("reset test: the frame is not decoding any more", f.tag);
          reset_engine(f);
          previous = null;
        end
      end
    end
  endtask

  // stop requests, one cycle each
  always @(negedge clk) begin
    stop = 1'b0;
    stop_slot = '0;
    if (stop_cycle.size() > 0 && cycle >= stop_cycle[0]) begin
      void'(stop_cycle.pop_front());
      stop = 1'b1;
      stop_slot = SLOT_W'(stop_slots.pop_front());
    end
  end

  // independent syndrome of the unloaded decisions
  function automatic int syndrome_weight(t2_frame f, logic [Z-1:0] words[$]);
    t2_code c = tables[f.table_id];
    logic [Z-1:0] x[int];
    logic [Z-1:0] s[int];
    int weight = 0;
    foreach (f.cols[i]) x[f.cols[i]] = (i < words.size()) ? words[i] : '0;
    for (int r = 0; r < c.mb; r++) s[r] = '0;
    foreach (c.rows[i]) begin
      int sh = c.shifts[i] % Z;
      logic [Z-1:0] v = x.exists(c.cols[i]) ? x[c.cols[i]] : '0;
      logic [2*Z-1:0] both = {v, v};
      s[c.rows[i]] ^= both[sh+:Z];
    end
    for (int r = 0; r < c.mb; r++) weight += $countones(s[r]);
    return weight;
  endfunction

  function automatic bit differs(logic [Z-1:0] a[$], logic [Z-1:0] b[$]);
    foreach (a[i]) if (a[i] !== b[i]) return 1;
    return 0;
  endfunction

  function automatic void finish_frame(t2_frame f);
    if (f.done || !f.got_result || !f.got_last) return;
    f.done = 1;
    frames_done++;
    by_slot.delete(f.slot);
    if (!f.defined) return;
    begin
      int weight = syndrome_weight(f, f.got);
      bit expect_wrong = f.exp_converged && differs(f.exp_words, f.written);
      bit wrong = f.got_converged && differs(f.got, f.written);
      if (weight != f.exp_weight)
        fail($sformatf("frame %0d: H*x has weight %0d, model %0d", f.tag, weight, f.exp_weight),
             f.tag);
      if (f.got_converged && weight != 0)
        fail($sformatf("frame %0d: converged with H*x of weight %0d", f.tag, weight), f.tag);
      planted_miscorrections += expect_wrong;
      if (wrong) begin
        miscorrections++;
        $display("frame %0d: converged to a codeword other than the one written", f.tag);
      end
      if (wrong != expect_wrong) fail($sformatf("frame %0d: miscorrection %0d, model %0d", f.tag,
                                                wrong, expect_wrong), f.tag);
    end
  endfunction

  always @(negedge clk) begin
    result_ready = ($urandom_range(99) >= unload_stall_now);
    unload_ready = ($urandom_range(99) >= unload_stall_now);
    #0.5;
    if (rst_n && result_valid && result_ready) begin
      if (!by_slot.exists(int'(result.slot))) begin
        fail($sformatf("result for unknown slot %0d", result.slot));
      end else begin
        automatic t2_frame f = by_slot[int'(result.slot)];
        if (f.got_result) fail($sformatf("frame %0d: second result", f.tag), f.tag);
        f.got_result = 1;
        f.got_converged = result.converged;
        if (f.stop_kind == STOP_LATE) begin
          stop_cycle.push_back(cycle);
          stop_slots.push_back(f.slot);
        end
        if (verbose)
          $display(
              "%0d: frame %0d result converged %0d stopped %0d ecc %0d/%0d iterations %0d",
              cycle,
              f.tag,
              result.converged,
              result.stopped,
              result.ecc_fail,
              result.load_ecc_fail,
              result.iterations
          );
        stops_seen += result.stopped;
        ecc_seen += result.ecc_fail;
        check_queues(f);
        if (result.converged != f.exp_converged || result.stopped != f.exp_stopped
            || result.ecc_fail != f.exp_ecc || result.load_ecc_fail != f.exp_load_ecc
            || int'(result.corrected_0to1) != f.exp_0to1
            || int'(result.corrected_1to0) != f.exp_1to0
            || ((f.defined || f.exp_load_ecc) && int'(result.iterations) != f.exp_iterations))
          fail($sformatf(
               "frame %0d: result converged %0d stopped %0d ecc %0d load ecc %0d iterations %0d 0to1 %0d 1to0 %0d, expected %0d %0d %0d %0d %0d %0d %0d",
               f.tag,
               result.converged,
               result.stopped,
               result.ecc_fail,
               result.load_ecc_fail,
               result.iterations,
               result.corrected_0to1,
               result.corrected_1to0,
               f.exp_converged,
               f.exp_stopped,
               f.exp_ecc,
               f.exp_load_ecc,
               f.exp_iterations,
               f.exp_0to1,
               f.exp_1to0
               ), f.tag);
        finish_frame(f);
      end
    end
    if (rst_n && unload_valid && unload_ready) begin
      if (!by_slot.exists(int'(unload_slot))) begin
        fail($sformatf("unload for unknown slot %0d", unload_slot));
      end else begin
        automatic t2_frame f = by_slot[int'(unload_slot)];
        automatic int pos = f.unloaded;
        if (!f.got_result) fail($sformatf("frame %0d: unload before the result", f.tag), f.tag);
        if (pos >= f.cols.size()) begin
          fail($sformatf("frame %0d: unload past the last column", f.tag), f.tag);
        end else begin
          if (int'(unload_col) != f.cols[pos])
            fail($sformatf("frame %0d: unload column %0d, expected %0d", f.tag, unload_col,
                           f.cols[pos]), f.tag);
          if (unload_last != (pos == f.cols.size() - 1))
            fail($sformatf("frame %0d: last flag on column %0d of %0d", f.tag, pos,
                           f.cols.size()), f.tag);
          if (unload_ecc_fail) fail($sformatf("frame %0d: unload ECC failure", f.tag), f.tag);
          f.got.push_back(unload_data);
          f.unloaded++;
          if (f.defined) begin
            checked_words++;
            if (unload_data !== f.exp_words[pos])
              fail($sformatf(
                   "frame %0d (limit %0d, relaxed %0d m %0d n %0d): column %0d decisions differ in %0d lanes",
                   f.tag,
                   f.limit,
                   f.relaxed,
                   f.m,
                   f.norm,
                   unload_col,
                   $countones(
                       unload_data ^ f.exp_words[pos]
                   )
                   ), f.tag);
          end
        end
        if (unload_last) f.got_last = 1;
        finish_frame(f);
      end
    end
  end

  // latency to the first cycle that shows the result, whatever the ready stalls
  always @(negedge clk) begin
    #0.5;
    if (rst_n && result_valid && by_slot.exists(int'(result.slot))) begin
      automatic t2_frame f = by_slot[int'(result.slot)];
      if (f.result_at == 0) f.result_at = cycle;
    end
  end

  function automatic void final_checks();
    foreach (frames[i]) begin
      t2_frame f = frames[i];
      if (!f.done) fail($sformatf("frame %0d never completed", f.tag), f.tag);
    end
    foreach (mirrors[i]) begin
      t2_frame a = by_tag[mirrors[i].a];
      t2_frame b = by_tag[mirrors[i].b];
      int bad = 0;
      foreach (a.got[k]) begin
        if (k < b.got.size()) bad += $countones((a.got[k] ^ b.got[k] ^ mirrors[i].word[k])
                                                & ~mirrors[i].zero[k]);
      end
      if (a.got.size() != b.got.size() || bad != 0)
        fail($sformatf("frames %0d and %0d: mirrored inputs give %0d unmirrored decisions", a.tag,
                       b.tag, bad));
      else
        $display("frames %0d and %0d (relaxed m %0d): mirrored inputs give mirrored decisions",
                 a.tag, b.tag, a.m);
    end
    foreach (ipair_a[i]) begin
      t2_frame a = by_tag[ipair_a[i]];
      t2_frame b = by_tag[ipair_b[i]];
      longint delta = (b.result_at - b.load_done) - (a.result_at - a.load_done);
      $display("cycles per iteration: %0.1f on a code of %0d circulants, plan %0d (two circulants per cycle)",
               real'(delta) / real'(ipair_iters[i]), ipair_edges[i], ipair_edges[i] / 2);
      if (delta != longint'(ipair_cycles[i]))
        fail($sformatf("frames %0d and %0d: %0d more iterations took %0d cycles, hazard rules give %0d",
                       a.tag, b.tag, ipair_iters[i], delta, ipair_cycles[i]));
    end
    if (tb_t2_fault_pkg::placed == 0) fail("no fault reached a message memory");
    if (planted_miscorrections == 0) fail("no frame converges to a wrong codeword");
    if (bad_checks == 0) fail("the bad codes of the copy were never checked");
    if (queue_checked != 4) fail($sformatf("%0d frames with an edge-FIFO or replay fault, expected 4",
                                           queue_checked));
    foreach (bypass_reads[k])
      if (bypass_reads[k] == 0) fail($sformatf("no pass-1 read took bypass source %0d", k + 1));
    if (set_aside_moves == 0) fail("no pass-1 pair was set aside");
    $display("pass-1 reads from the bypass: %0d, %0d, %0d and %0d; pairs set aside: %0d",
             bypass_reads[0], bypass_reads[1], bypass_reads[2], bypass_reads[3], set_aside_moves);
    if (busy) fail("busy after the last frame");
    foreach (frame_errors[tag]) if (tag >= 0) $display("frame %0d: %0d errors", tag, frame_errors[tag]);
  endfunction

  initial begin
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "FAIL: t2-engine: no +vectors");
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 600_000;
    read_vectors();
    rst_n = 1'b0;
    iter_limit = 8'd20;
    relax_m = 2'd1;
    norm = 4'd4;
    bcast_valid = 1'b0;
    bcast = '0;
    load_valid = 1'b0;
    load_job = '0;
    load_word = '0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        run_ops();
        wait_idle();
      end
      begin
        repeat (timeout_cycles) @(negedge clk);
        fail($sformatf("watchdog: %0d of %0d frames done", frames_done, frames.size()));
      end
    join_any
    repeat (20) @(negedge clk);
    final_checks();
    $display("%0d frames, %0d decision words checked, %0d stops, %0d ECC failures, %0d faulty memory reads, %0d miscorrections caught by the bench",
             frames.size(), checked_words, stops_seen, ecc_seen, tb_t2_fault_pkg::read_faulty,
             miscorrections);
    if (errors == 0) begin
      $display("PASS: t2-engine");
      $finish;
    end else begin
      $display("FAIL: t2-engine: %0d errors", errors);
      $fatal(1);
    end
  end

endmodule
