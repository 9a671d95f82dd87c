module tb_precheck;

  import cel_pkg::*;

  localparam int unsigned MAX_CODES = 8;
  localparam int unsigned MAX_ENTRIES = 704;

  typedef struct {
    int code;
    int payload_bits;
    int erased_threshold;
    int skip_threshold;
    int ecc_word;
    int ones;
    int weight;
    int verdict;
    int words;
    int first_word;
  } frame_t;

  typedef struct {
    int frame;
    int slot;
  } job_t;

  // dut ports
  logic                   clk = 1'b0;
  logic                   rst_n = 1'b0;
  logic                   bcast_valid;
  cel_bcast_t             bcast;
  logic                   bcast_ack;
  logic           [ 15:0] erased_threshold;
  logic           [ 15:0] skip_threshold;
  logic                   job_valid;
  logic                   job_ready;
  cel_pc_job_t            job;
  logic                   fb_req_valid;
  logic                   fb_req_ready;
  cel_fb_rd_req_t         fb_req;
  logic                   fb_valid;
  logic                   fb_ready;
  cel_fb_word_t           fb_word;
  logic                   result_valid;
  logic                   result_ready;
  cel_pc_result_t         result;

  // vectors
  int                     code_mb          [MAX_CODES];
  int                     code_nb          [MAX_CODES];
  int                     code_count       [MAX_CODES];
  int                     entry_row        [MAX_CODES] [MAX_ENTRIES];
  int                     entry_col        [MAX_CODES] [MAX_ENTRIES];
  int                     entry_shift      [MAX_CODES] [MAX_ENTRIES];
  int                     num_codes;
  frame_t                 frames           [        $];
  int                     word_col         [        $];
  logic           [Z-1:0] word_data        [        $];

  // testbench state
  int                     cycle;
  int                     errors;
  int                     checked;
  bit                     stalls;
  int                     next_job;
  int                     last_job;
  job_t                   issued           [        $];
  job_t                   requested        [        $];
  job_t                   expected         [        $];
  int                     serve_word;
  int                     verdict_seen     [        4];
  int                     edge_erased_on;
  int                     edge_erased_off;
  int                     edge_skip_on;
  int                     edge_skip_off;
  int                     ecc_seen;
  int                     words_taken;
  int                     first_take_cycle;
  int                     last_take_cycle;
  int unsigned            rng;
  bit                     job_fire;
  bit                     fb_fire;

  // faults placed in the code copy through the bench only
  localparam int unsigned WORD_W = $bits(cel_col_word_t);
  localparam int unsigned STORED_W = WORD_W + 16;
  int                  bad_code;
  int                  code_failed;
  int                  corrected_words;
  bit                  copy_faults = 1'b0;
  logic [STORED_W-1:0] saved_word;

  always #5 clk = ~clk;

  cel_precheck dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_bcast_valid     (bcast_valid),
      .i_bcast           (bcast),
      .o_bcast_ack       (bcast_ack),
      .i_erased_threshold(erased_threshold),
      .i_skip_threshold  (skip_threshold),
      .i_job_valid       (job_valid),
      .o_job_ready       (job_ready),
      .i_job             (job),
      .o_fb_req_valid    (fb_req_valid),
      .i_fb_req_ready    (fb_req_ready),
      .o_fb_req          (fb_req),
      .i_fb_valid        (fb_valid),
      .o_fb_ready        (fb_ready),
      .i_fb              (fb_word),
      .o_result_valid    (result_valid),
      .i_result_ready    (result_ready),
      .o_result          (result)
  );

  function automatic bit chance(int percent);
    rng = rng * 1103515245 + 12345;
    return ((rng >> 8) % 100) < percent;
  endfunction

  task automatic fail(string message);
    if (errors < 10) $display("error at cycle %0d: %s", cycle, message);
    errors++;
  endtask

  task automatic load_vectors(string path);
    int fd;
    int count;
    string key;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: precheck: cannot open %s", path);
      $fatal(1);
    end
    void'($fscanf(fd, "%s %d", key, num_codes));
    for (int c = 0; c < num_codes; c++) begin
      int id;
      void'($fscanf(fd, "%s %d %d %d %d", key, id, code_mb[c], code_nb[c], code_count[c]));
      for (int e = 0; e < code_count[c]; e++) begin
        void'($fscanf(fd, "%d %d %d", entry_row[c][e], entry_col[c][e], entry_shift[c][e]));
      end
    end
    void'($fscanf(fd, "%s %d", key, count));
    for (int f = 0; f < count; f++) begin
      frame_t fr;
      void'($fscanf(
          fd,
          "%s %d %d %d %d %d %d %d %d %d",
          key,
          fr.code,
          fr.payload_bits,
          fr.erased_threshold,
          fr.skip_threshold,
          fr.ecc_word,
          fr.ones,
          fr.weight,
          fr.verdict,
          fr.words
      ));
      fr.first_word = word_col.size();
      for (int w = 0; w < fr.words; w++) begin
        int col;
        logic [Z-1:0] data;
        void'($fscanf(fd, "%d %h", col, data));
        word_col.push_back(col);
        word_data.push_back(data);
      end
      frames.push_back(fr);
    end
    $fclose(fd);
    if (frames.size() == 0 || num_codes == 0) begin
      $display("FAIL: precheck: no vectors in %s", path);
      $fatal(1);
    end
  endtask

  // broadcast every code, one beat a cycle, and wait for each acknowledge
  // with now set, the first beat goes out in the current cycle
  task automatic broadcast_codes(bit now);
    for (int c = 0; c < num_codes; c++) begin
      int waited;
      if (!(now && c == 0)) @(negedge clk);
      bcast_valid = 1'b1;
      bcast = '0;
      bcast.kind = BC_HEADER;
      bcast.code = CODE_W'(c);
      bcast.mb = MB_W'(code_mb[c]);
      bcast.nb = COL_W'(code_nb[c]);
      bcast.count = CIRC_W'(code_count[c]);
      for (int e = 0; e < code_count[c]; e++) begin
        @(negedge clk);
        bcast = '0;
        bcast.kind = BC_ENTRY;
        bcast.code = CODE_W'(c);
        bcast.row = ROW_W'(entry_row[c][e]);
        bcast.col = COL_W'(entry_col[c][e]);
        bcast.shift = SHIFT_W'(entry_shift[c][e]);
      end
      @(negedge clk);
      bcast = '0;
      bcast.kind = BC_COMMIT;
      bcast.code = CODE_W'(c);
      @(negedge clk);
      bcast_valid = 1'b0;
      waited = 0;
      while (!bcast_ack && waited < 10) begin
        @(negedge clk);
        waited++;
      end
      if (!bcast_ack) fail($sformatf("no acknowledge for code %0d", c));
    end
  endtask

  task automatic clear_models();
    issued.delete();
    requested.delete();
    expected.delete();
    serve_word = 0;
  endtask

  // drive on the falling edge, then take the handshakes that the rising edge will see
  always @(negedge clk) begin
    cycle++;
    if (!rst_n) begin
      job_fire = 1'b0;
      fb_fire = 1'b0;
      job_valid = 1'b0;
      fb_req_ready = 1'b0;
      fb_valid = 1'b0;
      result_ready = 1'b0;
    end else begin
      // transfers taken at the last rising edge
      if (job_fire) job_valid = 1'b0;
      if (fb_fire) fb_valid = 1'b0;
      job_fire = 1'b0;
      fb_fire  = 1'b0;

      // job source
      if (!job_valid && next_job < last_job && (!stalls || chance(60))) begin
        frame_t fr;
        fr = frames[next_job];
        job_valid = 1'b1;
        job = '0;
        job.slot = SLOT_W'(next_job * 7 + 3);
        job.code = CODE_W'(fr.code);
        job.buffer.recovery = next_job[0];
        job.buffer.index = FB_SLOT_W'(next_job % (next_job[0] ? RECOVERY_SLOTS : HARD_SLOTS));
        job.plane = next_job[0] ? PLANE_W'(next_job % 3) : '0;
        job.payload_bits = 16'(fr.payload_bits);
        erased_threshold = 16'(fr.erased_threshold);
        skip_threshold = 16'(fr.skip_threshold);
      end

      // frame buffer model
      fb_req_ready = !stalls || chance(70);
      if (requested.size() != 0 && (!fb_valid) && (!stalls || chance(75))) begin
        frame_t fr;
        int w;
        fr = frames[requested[0].frame];
        w = fr.first_word + serve_word;
        fb_valid = 1'b1;
        fb_word = '0;
        fb_word.col = COL_W'(word_col[w]);
        fb_word.last = (serve_word == fr.words - 1);
        fb_word.ecc_fail = (serve_word == fr.ecc_word);
        fb_word.data = word_data[w];
      end

      result_ready = !stalls || chance(60);

      #1;

      if (job_valid && job_ready) begin
        issued.push_back('{next_job, int'(job.slot)});
        if (!fb_req_valid || !fb_req_ready) fail("job taken without a frame buffer request");
        next_job++;
        job_fire = 1'b1;
      end

      if (fb_req_valid && fb_req_ready) begin
        frame_t fr;
        job_t   j;
        if (issued.size() == 0) begin
          fail("frame buffer request without a job");
        end else begin
          j  = issued.pop_front();
          fr = frames[j.frame];
          if (int'(fb_req.payload_bits) != fr.payload_bits ||
              int'(fb_req.mb) != code_mb[fr.code] ||
              int'(fb_req.kb) != code_nb[fr.code] - code_mb[fr.code] ||
              fb_req.free_at_end || fb_req.buffer != job.buffer || fb_req.plane != job.plane)
            fail($sformatf("frame %0d: wrong frame buffer request", j.frame));
          requested.push_back(j);
          expected.push_back(j);
        end
      end

      if (fb_valid && fb_ready) begin
        frame_t fr;
        fr = frames[requested[0].frame];
        if (words_taken == 0) first_take_cycle = cycle;
        last_take_cycle = cycle;
        words_taken++;
        fb_fire = 1'b1;
        serve_word++;
        if (serve_word == fr.words) begin
          void'(requested.pop_front());
          serve_word = 0;
        end
      end

      if (result_valid && result_ready) begin
        if (expected.size() == 0) begin
          fail("result without a job");
        end else begin
          job_t   j;
          frame_t fr;
          j  = expected.pop_front();
          fr = frames[j.frame];
          checked++;
          // an uncorrectable code word leaves only the failure to check
          if (fr.code == bad_code) begin
            if (!result.ecc_fail)
              fail($sformatf("frame %0d: code copy fault not flagged", j.frame));
            code_failed++;
          end else if (int'(result.ones) != fr.ones || int'(result.weight) != fr.weight ||
              int'(result.verdict) != fr.verdict || result.slot != SLOT_W'(j.slot) ||
              result.ecc_fail != (fr.ecc_word >= 0))
            fail($sformatf(
                 "frame %0d code %0d: ones %0d weight %0d verdict %0d ecc %0b, expected %0d %0d %0d %0b",
                 j.frame,
                 fr.code,
                 result.ones,
                 result.weight,
                 result.verdict,
                 result.ecc_fail,
                 fr.ones,
                 fr.weight,
                 fr.verdict,
                 fr.ecc_word >= 0
                 ));
          verdict_seen[result.verdict]++;
          if (fr.erased_threshold == fr.ones) edge_erased_on++;
          if (fr.erased_threshold == fr.ones + 1) edge_erased_off++;
          if (fr.skip_threshold == fr.weight && fr.weight > 0) edge_skip_on++;
          if (fr.skip_threshold == fr.weight + 1) edge_skip_off++;
          if (result.ecc_fail) ecc_seen++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && dut.o_copy_corrected) corrected_words++;
    if (rst_n && !copy_faults && (dut.o_copy_corrected || dut.o_copy_failed))
      fail("code-copy report with no flipped bit in the copy");
  end

  // the stored word is 65 data bits, then the check bits of bits 0 to 63 and of bit 64
  function automatic int unsigned copy_addr(int code, int col);
    return code * NB_MAX + col;
  endfunction

  function automatic int unsigned group0_bit();
    int unsigned b;
    b   = (rng >> 8) % 72;
    rng = rng * 1103515245 + 12345;
    return (b < 64) ? b : b + 1;
  endfunction

  task automatic flip_copy(int code, int col, int unsigned bit_index);
    @(negedge clk);
    dut.u_code.u_ram.u_ram.g_flops.mem_r[copy_addr(code, col)][bit_index] ^= 1'b1;
  endtask

  task automatic run_frames(int first, int last, bit with_stalls, int limit);
    int start;
    stalls = with_stalls;
    next_job = first;
    last_job = last;
    start = cycle;
    while ((next_job < last_job || expected.size() != 0 || issued.size() != 0)
           && cycle - start < limit) begin
      @(negedge clk);
    end
    if (next_job < last_job || expected.size() != 0)
      fail($sformatf("frames %0d to %0d did not finish", first, last - 1));
  endtask

  initial begin
    string path;
    int total_words;
    int span;
    rng = 1;
    cycle = 0;
    errors = 0;
    checked = 0;
    bcast_valid = 1'b0;
    bcast = '0;
    job_valid = 1'b0;
    job = '0;
    erased_threshold = '0;
    skip_threshold = '0;
    fb_req_ready = 1'b0;
    fb_valid = 1'b0;
    fb_word = '0;
    result_ready = 1'b0;
    next_job = 0;
    last_job = 0;
    words_taken = 0;
    bad_code = -1;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL: precheck: no +vectors= file");
      $fatal(1);
    end
    load_vectors(path);
    clear_models();

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    broadcast_codes(1'b0);

    // every frame with random stalls everywhere
    run_frames(0, frames.size(), 1'b1, 400000);

    // every frame back to back, codes alternating, at one column a cycle
    words_taken = 0;
    total_words = 0;
    foreach (frames[f]) total_words += frames[f].words;
    run_frames(0, frames.size(), 1'b0, 400000);
    span = last_take_cycle - first_take_cycle + 1;
    $display("back to back: %0d words in %0d cycles", words_taken, span);
    if (words_taken != total_words || span != total_words)
      fail($sformatf("back to back: %0d words took %0d cycles", total_words, span));

    // reset in mid-traffic, then a broadcast beat in the first cycle after it
    stalls   = 1'b0;
    next_job = 0;
    last_job = 6;
    repeat (300) @(negedge clk);
    rst_n = 1'b0;
    clear_models();
    fb_valid  = 1'b0;
    job_valid = 1'b0;
    repeat (3) @(negedge clk);
    last_job = 0;
    next_job = 0;
    rst_n = 1'b1;
    broadcast_codes(1'b1);
    run_frames(10, 20, 1'b1, 100000);

    // a single flipped bit in every column of every code changes no result
    copy_faults = 1'b1;
    corrected_words = 0;
    for (int c = 0; c < num_codes; c++) begin
      for (int col = 0; col < code_nb[c]; col++) begin
        int unsigned b;
        b   = (rng >> 8) % STORED_W;
        rng = rng * 1103515245 + 12345;
        flip_copy(c, col, b);
      end
    end
    run_frames(0, frames.size(), 1'b1, 400000);
    $display("single flips: %0d corrected words", corrected_words);
    if (corrected_words < total_words) fail($sformatf("%0d corrected words", corrected_words));

    // Two flipped bits in one column fail every frame of that code, also after the word is
    // repaired, until the code is broadcast again. The broadcast first clears the single flips,
    // because a third flip in the word could be miscorrected.
    broadcast_codes(1'b0);
    bad_code = frames[0].code;
    code_failed = 0;
    saved_word = dut.u_code.u_ram.u_ram.g_flops.mem_r[copy_addr(bad_code, code_nb[bad_code]-1)];
    begin
      int unsigned first;
      int unsigned second;
      first  = group0_bit();
      second = group0_bit();
      while (second == first) second = group0_bit();
      flip_copy(bad_code, code_nb[bad_code] - 1, first);
      flip_copy(bad_code, code_nb[bad_code] - 1, second);
    end
    run_frames(0, frames.size(), 1'b1, 400000);
    if (dut.u_code.o_bad != (NUM_CODES'(1) << bad_code)) fail("bad code not marked");
    @(negedge clk);
    dut.u_code.u_ram.u_ram.g_flops.mem_r[copy_addr(bad_code, code_nb[bad_code]-1)] = saved_word;
    run_frames(0, frames.size(), 1'b0, 400000);
    if (code_failed < 4) fail($sformatf("only %0d frames failed on the bad code", code_failed));
    $display("double flip: %0d frames of code %0d failed", code_failed, bad_code);
    bad_code = -1;
    broadcast_codes(1'b0);
    if (dut.u_code.o_bad != '0) fail("bad code kept after its broadcast");
    run_frames(0, frames.size(), 1'b1, 400000);

    if (verdict_seen[0] == 0 || verdict_seen[1] == 0 || verdict_seen[2] == 0 ||
        verdict_seen[3] == 0)
      fail($sformatf(
           "verdicts not all seen: %0d %0d %0d %0d",
           verdict_seen[0],
           verdict_seen[1],
           verdict_seen[2],
           verdict_seen[3]
           ));
    if (edge_erased_on == 0 || edge_erased_off == 0 || edge_skip_on == 0 || edge_skip_off == 0)
      fail("threshold edges not all met");
    if (ecc_seen == 0) fail("no ecc failure seen");
    if (checked < 6 * frames.size() + 10) fail($sformatf("only %0d results checked", checked));

    if (errors != 0) begin
      $display("FAIL: precheck: %0d errors in %0d results", errors, checked);
      $fatal(1);
    end
    $display("verdicts: decode %0d bypass %0d skip %0d erased %0d", verdict_seen[0],
             verdict_seen[1], verdict_seen[2], verdict_seen[3]);
    $display("PASS: precheck (%0d frames checked)", checked);
    $finish;
  end

endmodule
