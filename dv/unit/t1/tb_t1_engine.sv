module tb_t1_engine;
  import cel_pkg::*;

  localparam int unsigned NUM_TB_CODES = 5;

  class t1_code;
    int mb;
    int nb;
    int rows  [$];
    int cols  [$];
    int shifts[$];
  endclass

  class t1_frame;
    int tag;
    int code;
    int k;
    int beta;
    int alpha;
    int cap;
    longint seed;
    int slot;
    int die;
    longint page;
    int attempt;
    int payload_bits;
    int stop_at;
    bit isolated;
    int load_stall;
    int unload_stall;
    int write_at;
    int cols[$];
    logic [Z-1:0] words[$];
    bit exp_converged;
    bit exp_stopped;
    int exp_passes;
    int exp_0to1;
    int exp_1to0;
    int exp_cycles;
    int exp_weight;
    int pass_cycles;
    logic [Z-1:0] exp_words[$];
    bit got_result;
    bit got_stopped;
    bit got_last;
    int unloaded;
    bit seen[int];
    logic [Z-1:0] got[int];
    longint load_done;
    longint result_at;
    longint stop_at_cycle;
    bit done;
  endclass

  logic                        clk;
  logic                        rst_n;
  logic           [       2:0] k;
  logic           [       1:0] beta;
  logic           [       2:0] alpha;
  logic           [       7:0] iter_cap;
  logic           [      31:0] seed;
  logic                        bcast_valid;
  cel_bcast_t                  bcast;
  logic                        bcast_ack;
  logic                        load_valid;
  logic                        load_ready;
  cel_t1_job_t                 load_job;
  logic           [       7:0] load_col;
  logic           [     Z-1:0] load_data;
  logic                        load_last;
  logic                        stop;
  logic           [SLOT_W-1:0] stop_slot;
  logic                        result_valid;
  logic                        result_ready;
  cel_t1_result_t              result;
  logic                        unload_valid;
  logic                        unload_ready;
  logic           [       7:0] unload_col;
  logic           [     Z-1:0] unload_data;
  logic                        unload_last;
  logic           [SLOT_W-1:0] unload_slot;
  logic                        busy;

  cel_t1_engine dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_k           (k),
      .i_beta        (beta),
      .i_alpha       (alpha),
      .i_iter_cap    (iter_cap),
      .i_seed        (seed),
      .i_bcast_valid (bcast_valid),
      .i_bcast       (bcast),
      .o_bcast_ack   (bcast_ack),
      .i_load_valid  (load_valid),
      .o_load_ready  (load_ready),
      .i_load_job    (load_job),
      .i_load_col    (load_col),
      .i_load_data   (load_data),
      .i_load_last   (load_last),
      .i_stop        (stop),
      .i_stop_slot   (stop_slot),
      .o_result_valid(result_valid),
      .i_result_ready(result_ready),
      .o_result      (result),
      .o_unload_valid(unload_valid),
      .i_unload_ready(unload_ready),
      .o_unload_col  (unload_col),
      .o_unload_data (unload_data),
      .o_unload_last (unload_last),
      .o_unload_slot (unload_slot),
      .o_busy        (busy)
  );

  t1_code  codes                [NUM_TB_CODES];
  t1_frame frames               [           $];
  t1_frame by_slot              [int];
  t1_frame stop_queue           [           $];
  int      pairs_a              [           $];
  int      pairs_b              [           $];
  int      pairs_delta          [           $];
  int      errors = 0;
  int      checked_words = 0;
  int      frames_done = 0;
  int      stopped_seen = 0;
  int      register_writes = 0;
  bit      write_pending = 0;
  int      load_stall_now = 0;
  int      unload_stall_now = 0;
  int      result_stall_now = 0;
  longint  cycle = 0;
  longint  first_load = -1;
  longint  last_done = 0;
  string   suite;
  bit      verbose;
  int      timeout_cycles;
  string   vectors;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  int frame_errors[int];

  // three messages per frame at most, so that one bad frame does not hide the others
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
    int index;
    int count;
    int z;
    t1_frame f;
    fd = $fopen(vectors, "r");
    if (fd == 0) $fatal(1, "FAIL: t1-engine: cannot open %s", vectors);
    forever begin
      n = $fscanf(fd, "%s", key);
      if (n != 1 || key == "end") break;
      if (key == "z") begin
        n = $fscanf(fd, "%d\n", z);
        if (z != Z) $fatal(1, "FAIL: t1-engine: vectors for Z = %0d, build has %0d", z, Z);
      end else if (key == "code") begin
        t1_code c = new();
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
        codes[index] = c;
      end else if (key == "frame") begin
        f = new();
        n = $fscanf(
            fd,
            "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
            f.tag,
            f.code,
            f.k,
            f.beta,
            f.alpha,
            f.cap,
            f.seed,
            f.slot,
            f.die,
            f.page,
            f.attempt,
            f.payload_bits,
            count,
            f.stop_at,
            f.isolated,
            f.load_stall,
            f.unload_stall,
            f.write_at
        );
        for (int i = 0; i < count; i++) begin
          int col;
          logic [Z-1:0] w;
          n = $fscanf(fd, " w %d %h\n", col, w);
          f.cols.push_back(col);
          f.words.push_back(w);
        end
        n = $fscanf(
            fd,
            " x %d %d %d %d %d %d %d %d\n",
            f.exp_converged,
            f.exp_stopped,
            f.exp_passes,
            f.exp_0to1,
            f.exp_1to0,
            f.exp_cycles,
            f.exp_weight,
            f.pass_cycles
        );
        for (int i = 0; i < count; i++) begin
          int col;
          logic [Z-1:0] w;
          n = $fscanf(fd, " d %d %h\n", col, w);
          if (col != f.cols[i]) $fatal(1, "FAIL: t1-engine: vector file out of order");
          f.exp_words.push_back(w);
        end
        f.slot = f.tag % JOB_SLOTS;
        frames.push_back(f);
      end else if (key == "pair") begin
        int a;
        int b;
        int d;
        n = $fscanf(fd, "%d %d %d\n", a, b, d);
        pairs_a.push_back(a);
        pairs_b.push_back(b);
        pairs_delta.push_back(d);
      end else begin
        $fatal(1, "FAIL: t1-engine: bad vector line %s", key);
      end
    end
    $fclose(fd);
  endtask

  // code broadcast, one beat per cycle as the code table sends it
  task automatic broadcast(int index);
    t1_code c = codes[index];
    bit acked = 0;
    cel_bcast_t beat;
    beat = '0;
    beat.code = CODE_W'(index);
    beat.mb = MB_W'(c.mb);
    beat.nb = COL_W'(c.nb);
    beat.count = CIRC_W'(c.rows.size());
    @(negedge clk);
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
    if (!acked) fail($sformatf("no acknowledge of the broadcast of code %0d", index));
    if (verbose) $display("%0d: code %0d broadcast", cycle, index);
  endtask

  function automatic bit all_done(int upto);
    for (int i = 0; i < upto; i++) if (!frames[i].done) return 0;
    return 1;
  endfunction

  task automatic wait_idle(int upto);
    while (!all_done(upto) || busy) @(negedge clk);
  endtask

  // settings of a frame, written while the frame before it decodes
  task automatic write_registers(t1_frame f, t1_frame prior);
    while (cycle < prior.load_done + longint'(f.write_at)) @(negedge clk);
    if (prior.result_at != 0)
      fail($sformatf(
           "frame %0d: register write at cycle %0d came after frame %0d ended",
           f.tag,
           cycle,
           prior.tag
           ), f.tag);
    k = 3'(f.k);
    beta = 2'(f.beta);
    alpha = 3'(f.alpha);
    iter_cap = 8'(f.cap);
    seed = 32'(f.seed);
    register_writes++;
    write_pending = 0;
  endtask

  // loader
  task automatic load_all();
    for (int n = 0; n < frames.size(); n++) begin
      t1_frame f = frames[n];
      bit same = (k == 3'(f.k)) && (beta == 2'(f.beta)) && (alpha == 3'(f.alpha))
          && (iter_cap == 8'(f.cap)) && (seed == 32'(f.seed));
      if (f.write_at >= 0 && n > 0) begin
        automatic t1_frame prior = frames[n-1];
        write_pending = 1;
        fork
          write_registers(f, prior);
        join_none
      end else begin
        if (f.isolated || !same) wait_idle(n);
        if (!same) begin
          @(negedge clk);
          k = 3'(f.k);
          beta = 2'(f.beta);
          alpha = 3'(f.alpha);
          iter_cap = 8'(f.cap);
          seed = 32'(f.seed);
        end
      end
      by_slot[f.slot] = f;
      load_stall_now = f.load_stall;
      unload_stall_now = f.unload_stall;
      result_stall_now = f.unload_stall;
      load_job = '0;
      load_job.slot = SLOT_W'(f.slot);
      load_job.code = CODE_W'(f.code);
      load_job.die = DIE_W'(f.die);
      load_job.page = cel_page_t'(32'(f.page));
      load_job.attempt = 8'(f.attempt);
      load_job.payload_bits = 16'(f.payload_bits);
      for (int i = 0; i < f.cols.size(); i++) begin
        bit sent = 0;
        while (!sent) begin
          @(negedge clk);
          load_valid = ($urandom_range(99) >= f.load_stall);
          load_col   = 8'(f.cols[i]);
          load_data  = f.words[i];
          load_last  = (i == f.cols.size() - 1);
          #0.5;
          if (load_valid && load_ready) begin
            sent = 1;
            if (first_load < 0) first_load = cycle;
          end
        end
      end
      f.load_done = cycle;
      if (verbose) $display("%0d: frame %0d loaded", cycle, f.tag);
      @(negedge clk);
      load_valid = 1'b0;
      load_last  = 1'b0;
      if (f.stop_at >= 0) begin
        f.stop_at_cycle = cycle + longint'(f.stop_at);
        stop_queue.push_back(f);
      end
      wait (!write_pending);
    end
  endtask

  // result and unload monitors
  function automatic int syndrome_weight(t1_frame f);
    t1_code c = codes[f.code];
    logic [Z-1:0] x[int];
    logic [Z-1:0] s[int];
    int weight = 0;
    foreach (f.cols[i]) x[f.cols[i]] = f.got.exists(f.cols[i]) ? f.got[f.cols[i]] : '0;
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

  function automatic void try_finish(t1_frame f);
    if (f.done || !f.got_result) return;
    if (!f.got_last) return;
    f.done = 1;
    frames_done++;
    last_done = cycle;
    if (!f.exp_stopped) begin
      int weight = syndrome_weight(f);
      if (weight != f.exp_weight)
        fail($sformatf(
             "frame %0d: syndrome weight of the decisions %0d, expected %0d",
             f.tag,
             weight,
             f.exp_weight
             ), f.tag);
    end
  endfunction

  // stop requests, one cycle each
  always @(negedge clk) begin
    stop = 1'b0;
    stop_slot = '0;
    if (stop_queue.size() > 0 && cycle >= stop_queue[0].stop_at_cycle) begin
      automatic t1_frame f = stop_queue.pop_front();
      stop = 1'b1;
      stop_slot = SLOT_W'(f.slot);
    end
  end

  // latency runs to the first cycle that shows the result, whatever the ready stalls
  always @(negedge clk) begin
    #0.5;
    if (rst_n && result_valid && by_slot.exists(int'(result.slot))) begin
      automatic t1_frame f = by_slot[int'(result.slot)];
      if (!f.got_result && f.result_at == 0) f.result_at = cycle;
    end
  end

  always @(negedge clk) begin
    result_ready = ($urandom_range(99) >= result_stall_now);
    unload_ready = ($urandom_range(99) >= unload_stall_now);
    #0.5;
    if (rst_n && result_valid && result_ready) begin
      if (!by_slot.exists(int'(result.slot))) begin
        fail($sformatf("result for unknown slot %0d", result.slot));
      end else begin
        automatic t1_frame f = by_slot[int'(result.slot)];
        if (f.got_result) fail($sformatf("frame %0d: second result", f.tag), f.tag);
        if (f.result_at == 0) f.result_at = cycle;
        f.got_result  = 1;
        f.got_stopped = result.stopped;
        if (verbose)
          $display(
              "%0d: frame %0d result converged %0d stopped %0d passes %0d",
              cycle,
              f.tag,
              result.converged,
              result.stopped,
              result.passes
          );
        if (f.exp_stopped) begin
          if (!result.stopped)
            fail($sformatf("frame %0d: stop request not honoured", f.tag), f.tag);
          else stopped_seen++;
        end else if (result.stopped || result.converged != f.exp_converged
                     || int'(result.passes) != f.exp_passes
                     || int'(result.corrected_0to1) != f.exp_0to1
                     || int'(result.corrected_1to0) != f.exp_1to0) begin
          fail($sformatf(
               "frame %0d: result stopped %0d converged %0d passes %0d 0to1 %0d 1to0 %0d, expected converged %0d passes %0d 0to1 %0d 1to0 %0d",
               f.tag,
               result.stopped,
               result.converged,
               result.passes,
               result.corrected_0to1,
               result.corrected_1to0,
               f.exp_converged,
               f.exp_passes,
               f.exp_0to1,
               f.exp_1to0
               ), f.tag);
        end
        try_finish(f);
      end
    end
    if (rst_n && unload_valid && unload_ready) begin
      if (!by_slot.exists(int'(unload_slot))) begin
        fail($sformatf("unload for unknown slot %0d", unload_slot));
      end else begin
        automatic t1_frame f = by_slot[int'(unload_slot)];
        automatic int pos = -1;
        foreach (f.cols[i]) if (f.cols[i] == int'(unload_col)) pos = i;
        if (pos < 0) begin
          fail($sformatf("frame %0d: unload of inactive column %0d", f.tag, unload_col), f.tag);
        end else begin
          if (f.seen.exists(pos))
            fail($sformatf("frame %0d: column %0d twice", f.tag, unload_col), f.tag);
          f.seen[pos] = 1;
          f.got[int'(unload_col)] = unload_data;
          f.unloaded++;
          checked_words += !f.exp_stopped;
          if (!f.exp_stopped && unload_data !== f.exp_words[pos])
            fail($sformatf(
                 "frame %0d (pass limit %0d): column %0d decisions differ in %0d lanes",
                 f.tag,
                 f.cap,
                 unload_col,
                 $countones(
                     unload_data ^ f.exp_words[pos]
                 )
                 ), f.tag);
        end
        if (unload_last) begin
          if (f.unloaded != f.cols.size())
            fail($sformatf(
                 "frame %0d: last after %0d of %0d columns", f.tag, f.unloaded, f.cols.size()),
                 f.tag);
          f.got_last = 1;
        end
        if (f.got_result) try_finish(f);
      end
    end
  end

  // checks at the end
  function automatic void final_checks();
    int overhead[int];
    bit shown[int];
    for (int i = 0; i < frames.size(); i++) begin
      t1_frame f = frames[i];
      if (!f.done) fail($sformatf("frame %0d never completed", f.tag), f.tag);
      if (f.isolated && !f.exp_stopped && f.done) begin
        int latency = int'(f.result_at - f.load_done) - f.exp_cycles;
        if (!overhead.exists(f.code)) overhead[f.code] = latency;
        else if (latency != overhead[f.code])
          fail($sformatf(
               "frame %0d: latency is %0d cycles past the model's count, others %0d",
               f.tag,
               latency,
               overhead[f.code]
               ), f.tag);
      end
    end
    foreach (frame_errors[tag]) begin
      if (tag >= 0) $display("frame %0d: %0d errors", tag, frame_errors[tag]);
    end
    foreach (overhead[code])
    $display(
        "code %0d: last load word to result is the model's cycle count + %0d", code, overhead[code]
    );
    foreach (pairs_a[i]) begin
      t1_frame a = frames[pairs_a[i]];
      t1_frame b = frames[pairs_b[i]];
      int delta = int'(b.result_at - b.load_done) - int'(a.result_at - a.load_done);
      if (delta != pairs_delta[i])
        fail($sformatf(
             "frames %0d and %0d: one more pass took %0d cycles, expected %0d",
             a.tag,
             b.tag,
             delta,
             pairs_delta[i]
             ), b.tag);
      else if (!shown.exists(a.code)) $display("code %0d: %0d cycles per pass", a.code, delta);
      shown[a.code] = 1;
    end
  endfunction

  initial begin
    longint total;
    int expected_writes = 0;
    if (!$value$plusargs("vectors=%s", vectors)) $fatal(1, "FAIL: t1-engine: no +vectors");
    if (!$value$plusargs("suite=%s", suite)) suite = "func";
    verbose = $test$plusargs("verbose");
    if (!$value$plusargs("timeout=%d", timeout_cycles)) timeout_cycles = 2_000_000;
    read_vectors();
    rst_n = 1'b0;
    k = 3'd4;
    beta = '0;
    alpha = 3'd5;
    iter_cap = 8'd16;
    seed = 32'd1;
    bcast_valid = 1'b0;
    bcast = '0;
    load_valid = 1'b0;
    load_job = '0;
    load_col = '0;
    load_data = '0;
    load_last = 1'b0;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < NUM_TB_CODES; i++) broadcast(i);
    fork
      begin
        load_all();
        wait (frames_done == frames.size());
      end
      begin
        repeat (timeout_cycles) @(negedge clk);
        fail($sformatf("timeout with %0d of %0d frames done", frames_done, frames.size()));
      end
    join_any
    repeat (20) @(negedge clk);
    final_checks();
    total = last_done - first_load;
    $display("%0d frames, %0d decision words checked, %0d stops, %0d cycles from first load",
             frames.size(), checked_words, stopped_seen, total);
    foreach (frames[i]) begin
      if (frames[i].write_at >= 0) expected_writes++;
    end
    if (register_writes != expected_writes)
      fail($sformatf("%0d of %0d register writes made", register_writes, expected_writes));
    else if (expected_writes > 0)
      $display(
          "%0d register writes during a decode, each taking effect from the next frame",
          register_writes
      );
    if (suite == "perf") begin
      automatic real average = real'(total) / real'(frames.size());
      $display("tier-1 target: %0.1f cycles per codeword over %0d codewords, budget 600", average,
               frames.size());
      if (average > 600.0) fail("average cycles per codeword above 600");
    end
    if (errors == 0) begin
      $display("PASS: t1-engine-%s", suite);
      $finish;
    end else begin
      $display("FAIL: t1-engine-%s: %0d errors", suite, errors);
      $fatal(1);
    end
  end

endmodule
