module tb_cel_encoder;
  import cel_pkg::*;

  localparam int BEAT_BYTES = Z / 8;
  localparam int FRAMES = FRAMES_PER_SECTOR;
  localparam int DATA_BEATS = FRAME_DATA_BYTES / BEAT_BYTES;
  localparam int NUM_FILES = 5;
  localparam int NUM_CTX = 2 * NUM_CHANNELS;
  localparam longint MEM_BASE = 64'h0000_0123_4500_0000;
  localparam longint REGION = 16384;
  localparam longint META_OFFSET = 8192;

  // stage of a drop as seen from outside
  localparam int DROP_QUEUE = 0;
  localparam int DROP_READ = 1;
  localparam int DROP_ENCODE = 2;
  localparam int DROP_BUFFER = 3;
  localparam int DROP_SENT = 4;
  localparam int DROP_STAGES = 5;
  localparam int DROP_AT = 5;

  // planted storage faults and the outcome each one expects
  localparam int ECC_NONE = 0;
  localparam int ECC_SINGLE = 1;
  localparam int ECC_COPY_DOUBLE = 2;
  localparam int ECC_BUF_DOUBLE = 3;
  localparam int BUF_FAULT_WORD = 5;

  class CodeFile;
    string name;
    int mb;
    int nb;
    int count;
    int rows[$];
    int cols[$];
    int shifts[$];
  endclass

  class Job;
    int id;
    int slot;
    int code_slot;
    string code_name;
    int mb;
    int chan;
    int die;
    logic [31:0] page;
    int meta;
    longint data_addr;
    longint meta_addr;
    byte unsigned data[];
    byte unsigned meta_area[];
    longint err_addr = -1;
    int drop_plan = -1;
    int drop_delay;
    int ecc_plan = ECC_NONE;
    // observed
    bit accepted;
    longint accept_at = -1;
    longint drop_at = -1;
    int drop_stage = -1;
    longint first_taken_at = -1;
    longint done_valid_at = -1;
    longint last_sent_at = -1;
    bit withdrawn;
    longint last_ret_at = -1;
    longint first_ret_at = -1;
    longint data_done_at = -1;
    int beats_requested;
    int beats_returned;
    bit err_returned;
    bit passed_over;
    bit data_read[];
    int frames_sent;
    int poisoned;
    bit [63:0] tx_data[FRAMES][$];
    bit [7:0] tx_keep[FRAMES][$];
  endclass

  typedef struct {
    longint addr;
    int beats;
    longint due;
    int job;
  } read_req_t;

  // dut ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic job_valid;
  logic job_ready;
  cel_enc_job_t job_in;
  logic drop;
  logic [SLOT_W-1:0] drop_slot;
  logic done_valid;
  logic done_ready;
  cel_enc_done_t done;
  logic rd_req_valid;
  logic rd_req_ready;
  cel_axi_req_t rd_req;
  logic rd_valid;
  logic [AXI_DATA_W-1:0] rd_data;
  logic rd_last;
  logic rd_err;
  logic bcast_valid;
  cel_bcast_t bcast;
  logic bcast_ack;
  logic [NUM_CHANNELS-1:0] cw_valid;
  logic [NUM_CHANNELS-1:0] cw_ready;
  cel_cw_beat_t [NUM_CHANNELS-1:0] cw;
  logic [NUM_CHANNELS-1:0] cw_sent;
  logic ecc_corrected;
  logic ecc_uncorrectable;

  cel_encoder u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_job_valid        (job_valid),
      .o_job_ready        (job_ready),
      .i_job              (job_in),
      .i_drop             (drop),
      .i_drop_slot        (drop_slot),
      .o_done_valid       (done_valid),
      .i_done_ready       (done_ready),
      .o_done             (done),
      .o_rd_req_valid     (rd_req_valid),
      .i_rd_req_ready     (rd_req_ready),
      .o_rd_req           (rd_req),
      .i_rd_valid         (rd_valid),
      .i_rd_data          (rd_data),
      .i_rd_last          (rd_last),
      .i_rd_err           (rd_err),
      .i_bcast_valid      (bcast_valid),
      .i_bcast            (bcast),
      .o_bcast_ack        (bcast_ack),
      .o_cw_valid         (cw_valid),
      .i_cw_ready         (cw_ready),
      .o_cw               (cw),
      .i_cw_sent          (cw_sent),
      .o_ecc_corrected    (ecc_corrected),
      .o_ecc_uncorrectable(ecc_uncorrectable)
  );

  always #1 clk = ~clk;

  // bench state
  longint cycle = 0;
  int errors = 0;
  string build_name;
  string cases_dir;
  string log_dir;
  CodeFile files[NUM_FILES];
  CodeFile loaded[NUM_CODES];
  int log_fd[string];
  Job jobs[int];
  Job by_slot[int];
  Job by_page[int];
  Job pending[$];
  Job cur_job;
  int next_id = 0;
  int chan_order[NUM_CHANNELS][$];
  read_req_t read_q[$];
  int read_beat;
  bit pkt_active[NUM_CHANNELS];
  int pkt_job[NUM_CHANNELS];
  int pkt_frame[NUM_CHANNELS];
  int pkt_beats[NUM_CHANNELS];
  cel_wr_user_t pkt_user[NUM_CHANNELS];
  // the channel port behind the encoder: the last beat it holds and when it leaves
  bit tail_held[NUM_CHANNELS];
  int tail_job[NUM_CHANNELS];
  longint tail_due[NUM_CHANNELS];
  bit beat_shown[NUM_CHANNELS];
  cel_cw_beat_t beat_last_shown[NUM_CHANNELS];
  int withdrawals = 0;
  int completed = 0;
  int logged = 0;
  int status_count[4];
  int corrected_events = 0;
  int uncorrectable_events = 0;
  int buf_flip_chan = -1;
  int buf_flip_bits = 0;
  int buf_flips_done = 0;
  int drop_cover[DROP_STAGES];
  int drops_ignored = 0;
  int drops_honoured = 0;
  int skipped_reads = 0;
  int junk_drops = 0;

  // knobs
  int req_ready_pct = 100;
  int gap_pct = 0;
  int lat_min = 8;
  int lat_max = 8;
  int chan_ready_pct[NUM_CHANNELS];
  int tail_delay_min = 0;
  int done_ready_pct = 100;
  int job_gap_pct = 0;
  int junk_drop_pct = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string what);
    errors++;
    $display("error: cycle %0d: %s", cycle, what);
  endfunction

  function automatic int pct(int percent);
    return ($urandom_range(99) < percent) ? 1 : 0;
  endfunction

  // codec geometry, written from the codec chapter
  function automatic int frame_meta(int meta);
    return meta / FRAMES;
  endfunction

  function automatic int tx_bits(int meta, int mb);
    return 8 * (FRAME_DATA_BYTES + frame_meta(meta) + 4) + mb * Z;
  endfunction

  function automatic int tx_beats(int meta, int mb);
    return (tx_bits(meta, mb) + 63) / 64;
  endfunction

  function automatic int payload_cols(int meta);
    return (8 * (FRAME_DATA_BYTES + frame_meta(meta) + 4) + Z - 1) / Z;
  endfunction

  // code files
  function automatic string file_name(int index);
    case (index)
      0: return "mb9";
      1: return "mb8";
      2: return "mb16";
      3: return "w5";
      default: return "twin";
    endcase
  endfunction

  function automatic CodeFile load_code(string name);
    CodeFile code;
    int fd;
    int a;
    int b;
    int c;
    string line;
    bit header;
    code = new;
    code.name = name;
    fd = $fopen({cases_dir, "/code_", name, ".txt"}, "r");
    if (fd == 0) begin
      $display("FAIL: enc_unit_%s: cannot open code file %s", build_name, name);
      $fatal(1);
    end
    header = 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %d", a, b, c) != 3) continue;
      if (!header) begin
        code.mb = a;
        code.nb = b;
        code.count = c;
        header = 1;
      end else begin
        code.rows.push_back(a);
        code.cols.push_back(b);
        code.shifts.push_back(c);
      end
    end
    $fclose(fd);
    if (code.rows.size() != code.count) fail($sformatf("code %s: entry count", name));
    return code;
  endfunction

  // broadcast a code into a slot, one beat per cycle, as the code table does
  task automatic broadcast(int slot, CodeFile code, bit commit);
    int waited;
    bcast_valid <= 1'b1;
    bcast <= '0;
    bcast.kind <= BC_HEADER;
    bcast.code <= CODE_W'(slot);
    bcast.mb <= MB_W'(code.mb);
    bcast.nb <= COL_W'(code.nb);
    bcast.count <= CIRC_W'(code.count);
    @(posedge clk);
    for (int e = 0; e < code.count; e++) begin
      // the code table leaves gaps when an APB access takes its RAM
      if (pct(10)) begin
        bcast_valid <= 1'b0;
        @(posedge clk);
        bcast_valid <= 1'b1;
      end
      bcast <= '0;
      bcast.kind <= BC_ENTRY;
      bcast.code <= CODE_W'(slot);
      bcast.row <= ROW_W'(code.rows[e]);
      bcast.col <= COL_W'(code.cols[e]);
      bcast.shift <= SHIFT_W'(code.shifts[e]);
      @(posedge clk);
    end
    bcast <= '0;
    bcast.kind <= commit ? BC_COMMIT : BC_CANCEL;
    bcast.code <= CODE_W'(slot);
    @(posedge clk);
    bcast_valid <= 1'b0;
    if (commit) begin
      waited = 0;
      while (!bcast_ack && waited < 20) begin
        @(posedge clk);
        waited++;
      end
      if (!bcast_ack) fail($sformatf("no broadcast ack for code %0d", slot));
      loaded[slot] = code;
    end else begin
      for (int i = 0; i < 20; i++) begin
        @(posedge clk);
        if (bcast_ack) fail("broadcast ack after a cancel");
      end
    end
  endtask

  // jobs
  function automatic Job make_job(int code_slot, int meta, int chan);
    Job j;
    int data_offset;
    int slot;
    j = new;
    j.id = next_id++;
    do slot = $urandom_range(JOB_SLOTS - 1); while (by_slot.exists(slot));
    j.slot = slot;
    j.code_slot = code_slot;
    j.code_name = loaded[code_slot].name;
    j.mb = loaded[code_slot].mb;
    j.chan = chan;
    j.die = $urandom_range(DIES_PER_CHANNEL - 1);
    j.page = {1'b0, 3'($urandom_range(7)), 2'($urandom_range(2)), 10'($urandom), 16'(j.id)};
    j.meta = meta;
    data_offset = 32 * $urandom_range(127);
    j.data_addr = MEM_BASE + longint'(j.id) * REGION + longint'(data_offset);
    j.meta_addr = MEM_BASE + longint'(j.id) * REGION + META_OFFSET + 32 * $urandom_range(31);
    j.data = new[SECTOR_BYTES];
    foreach (j.data[i]) j.data[i] = 8'($urandom);
    // the metadata area runs to the end of its last bus word, with junk past meta_len
    j.meta_area = new[((meta + BEAT_BYTES - 1) / BEAT_BYTES) * BEAT_BYTES];
    foreach (j.meta_area[i]) j.meta_area[i] = 8'($urandom);
    j.data_read = new[SECTOR_BYTES / BEAT_BYTES];
    by_slot[slot] = j;
    by_page[j.id&16'hFFFF] = j;
    jobs[j.id] = j;
    return j;
  endfunction

  function automatic void submit(Job j);
    pending.push_back(j);
  endfunction

  function automatic int in_flight();
    return by_slot.size();
  endfunction

  task automatic wait_idle(int limit);
    int waited;
    waited = 0;
    while (in_flight() != 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (in_flight() != 0) begin
      fail($sformatf("%0d jobs still in flight after %0d cycles", in_flight(), limit));
      foreach (by_slot[s]) begin
        $display("  job %0d slot %0d chan %0d accepted %0d requested %0d returned %0d sent %0d",
                 by_slot[s].id, s, by_slot[s].chan, by_slot[s].accepted,
                 by_slot[s].beats_requested, by_slot[s].beats_returned, by_slot[s].frames_sent);
      end
    end
  endtask

  // job port
  always @(posedge clk) begin
    if (!rst_n) begin
      job_valid <= 1'b0;
    end else begin
      if (job_valid && job_ready) begin
        cur_job.accepted  = 1;
        cur_job.accept_at = cycle - 1;
        chan_order[cur_job.chan].push_back(cur_job.id);
      end
      if (!job_valid || job_ready) begin
        job_valid <= 1'b0;
        if (pending.size() != 0 && !pct(job_gap_pct)) begin
          cur_job = pending.pop_front();
          job_valid <= 1'b1;
          job_in <= '0;
          job_in.slot <= SLOT_W'(cur_job.slot);
          job_in.code <= CODE_W'(cur_job.code_slot);
          job_in.channel <= CHAN_W'(cur_job.chan);
          job_in.die <= DIE_W'(cur_job.die);
          job_in.page <= cur_job.page;
          job_in.meta_len <= 7'(cur_job.meta);
          job_in.data_addr <= cur_job.data_addr;
          job_in.meta_addr <= cur_job.meta_addr;
        end
      end
    end
  end

  // payload memory behind the axi read client
  function automatic Job region_job(longint addr, output bit is_meta, output int offset);
    longint rel;
    int id;
    Job j;
    rel = addr - MEM_BASE;
    id = int'(rel / REGION);
    is_meta = 0;
    offset = -1;
    if (addr < MEM_BASE || !jobs.exists(id)) return null;
    j = jobs[id];
    if (addr >= j.data_addr && addr < j.data_addr + SECTOR_BYTES) begin
      offset = int'(addr - j.data_addr);
    end else if (addr >= j.meta_addr && addr < j.meta_addr + j.meta_area.size()) begin
      is_meta = 1;
      offset  = int'(addr - j.meta_addr);
    end
    return j;
  endfunction

  function automatic logic [AXI_DATA_W-1:0] memory_word(Job j, bit is_meta, int offset);
    logic [AXI_DATA_W-1:0] word;
    for (int b = 0; b < BEAT_BYTES; b++) begin
      word[8*b+:8] = is_meta ? j.meta_area[offset+b] : j.data[offset+b];
    end
    return word;
  endfunction

  always @(posedge clk) begin
    bit is_meta;
    int offset;
    bit is_meta_end;
    int offset_end;
    Job j;
    Job j_end;
    read_req_t req;
    if (!rst_n) begin
      rd_req_ready <= 1'b0;
      rd_valid <= 1'b0;
      rd_err <= 1'b0;
      rd_last <= 1'b0;
      read_q.delete();
      read_beat = 0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        j = region_job(rd_req.addr, is_meta, offset);
        j_end = region_job(rd_req.addr + longint'(rd_req.beats) * BEAT_BYTES - 1, is_meta_end,
                           offset_end);
        if (j == null || offset < 0 || j_end != j || offset_end < 0 || is_meta_end != is_meta ||
            rd_req.beats == 0 || (rd_req.addr % BEAT_BYTES) != 0) begin
          fail($sformatf(
               "read request %x, %0d beats, outside every buffer", rd_req.addr, rd_req.beats));
        end else begin
          if (!by_slot.exists(j.slot) || by_slot[j.slot] != j || !j.accepted) begin
            fail($sformatf("read for job %0d, which is not in flight", j.id));
          end
          j.beats_requested += int'(rd_req.beats);
          req.addr  = rd_req.addr;
          req.beats = int'(rd_req.beats);
          req.due   = cycle + longint'($urandom_range(lat_max, lat_min));
          req.job   = j.id;
          read_q.push_back(req);
        end
      end
      rd_req_ready <= 1'(pct(req_ready_pct));

      rd_valid <= 1'b0;
      rd_err <= 1'b0;
      rd_last <= 1'b0;
      if (read_q.size() != 0 && read_q[0].due <= cycle && !pct(gap_pct)) begin
        longint addr;
        addr = read_q[0].addr + longint'(read_beat) * BEAT_BYTES;
        j = region_job(addr, is_meta, offset);
        rd_valid <= 1'b1;
        rd_data  <= memory_word(j, is_meta, offset);
        rd_last  <= (read_beat == read_q[0].beats - 1);
        rd_err   <= (addr == j.err_addr);
        if (addr == j.err_addr) j.err_returned = 1;
        if (!is_meta) j.data_read[offset/BEAT_BYTES] = 1;
        j.beats_returned++;
        j.last_ret_at = cycle;
        if (j.first_ret_at < 0) j.first_ret_at = cycle;
        if (!is_meta && offset / BEAT_BYTES == SECTOR_BYTES / BEAT_BYTES - 1)
          j.data_done_at = cycle;
        read_beat++;
        if (read_beat == read_q[0].beats) begin
          void'(read_q.pop_front());
          read_beat = 0;
        end
      end
    end
  end

  // Channel sinks, each standing in for a channel port: a beat that starts a packet is taken
  // only once the last beat of the previous packet has left the port, which is reported on
  // cw_sent one or more cycles after that beat was taken.
  function automatic Job packet_job(int c, cel_cw_beat_t beat, output int f);
    f = int'(beat.user.page.frame);
    if (!by_page.exists(int'(beat.user.page.block))) begin
      fail($sformatf("channel %0d: packet for unknown page %x", c, beat.user.page));
      return null;
    end
    return by_page[int'(beat.user.page.block)];
  endfunction

  always @(posedge clk) begin
    Job j;
    int f;
    int expected;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (!rst_n) begin
        cw_ready[c] <= 1'b0;
        cw_sent[c]  <= 1'b0;
        pkt_active[c] = 0;
        tail_held[c]  = 0;
        beat_shown[c] = 0;
      end else begin
        // a beat shown and not taken stays, except a first beat withdrawn by its drop
        if (beat_shown[c]) begin
          if (!cw_valid[c]) begin
            j = packet_job(c, beat_last_shown[c], f);
            if (j == null || pkt_active[c] || f != 0) begin
              fail($sformatf("channel %0d: beat withdrawn inside a packet", c));
            end else if (j.drop_at != cycle - 1) begin
              fail($sformatf("job %0d: first beat withdrawn without a drop in that cycle", j.id));
            end else begin
              j.withdrawn = 1;
              withdrawals++;
            end
          end else if (cw[c] != beat_last_shown[c]) begin
            fail($sformatf("channel %0d: beat changed while waiting", c));
          end
        end
        beat_shown[c] = cw_valid[c] && !cw_ready[c];
        beat_last_shown[c] = cw[c];

        if (cw_valid[c] && cw_ready[c]) begin
          if (!pkt_active[c]) begin
            j = packet_job(c, cw[c], f);
            if (j == null) continue;
            if (j.chan != c) fail($sformatf("job %0d on channel %0d, not %0d", j.id, c, j.chan));
            if (f >= FRAMES) fail($sformatf("job %0d: frame %0d", j.id, f));
            if (cw[c].user.die != DIE_W'(j.die) || (cw[c].user.page & 32'h7FFF_FFFF) != j.page) begin
              fail($sformatf("job %0d: tuser %x", j.id, cw[c].user));
            end
            if (j.passed_over) fail($sformatf("job %0d sent after a younger job", j.id));
            if (tail_held[c]) fail($sformatf("channel %0d: packet taken before the last left", c));
            if (f == 0) begin
              j.first_taken_at = cycle - 1;
              if (pkt_job[c] >= 0 && FRAMES > 1 && jobs[pkt_job[c]].frames_sent != FRAMES) begin
                fail($sformatf("channel %0d: sector %0d cut short", c, pkt_job[c]));
              end
              // every older job on the channel must be one that never sends
              while (chan_order[c].size() != 0 && chan_order[c][0] != j.id) begin
                Job older;
                older = jobs[chan_order[c].pop_front()];
                if (older.first_taken_at >= 0) fail($sformatf("job %0d reordered", older.id));
                older.passed_over = 1;
              end
              if (chan_order[c].size() == 0) fail($sformatf("job %0d not in channel order", j.id));
              else void'(chan_order[c].pop_front());
              // a drop in the cycle of the first beat or before it must have been honoured
              if (j.drop_at >= 0 && j.drop_at <= cycle - 1 && j.done_valid_at < 0) begin
                fail($sformatf("job %0d presented after its drop at %0d", j.id, j.drop_at));
              end
            end else if (pkt_job[c] != j.id || j.frames_sent != f) begin
              fail($sformatf("channel %0d: frame %0d of job %0d out of order", c, f, j.id));
            end
            pkt_active[c] = 1;
            pkt_job[c] = j.id;
            pkt_frame[c] = f;
            pkt_beats[c] = 0;
            pkt_user[c] = cw[c].user;
          end else if (cw[c].user.die != pkt_user[c].die || cw[c].user.page != pkt_user[c].page) begin
            fail($sformatf("channel %0d: tuser changed inside a packet", c));
          end
          j = jobs[pkt_job[c]];
          f = pkt_frame[c];
          expected = tx_beats(j.meta, j.mb);
          pkt_beats[c]++;
          j.tx_data[f].push_back(cw[c].data);
          j.tx_keep[f].push_back(cw[c].keep);
          if (cw[c].last != (pkt_beats[c] == expected)) begin
            fail($sformatf(
                 "job %0d frame %0d: tlast at beat %0d of %0d", j.id, f, pkt_beats[c], expected));
          end
          if (!cw[c].last && cw[c].keep != 8'hFF) fail("partial tkeep inside a packet");
          if (cw[c].user.poison) begin
            if (!cw[c].last) fail($sformatf("job %0d: poison before the last beat", j.id));
            j.poisoned++;
          end
          if (cw[c].last || pkt_beats[c] >= expected) begin
            pkt_active[c] = 0;
            j.frames_sent++;
            tail_held[c] = 1;
            tail_job[c]  = j.id;
            tail_due[c]  = cycle + longint'(tail_delay_min);
            for (int k = 0; k < 1000 && !pct(chan_ready_pct[c]); k++) tail_due[c]++;
          end
        end

        // the port takes a first beat only while it is empty
        cw_ready[c] <= 1'(pct(chan_ready_pct[c]) && (pkt_active[c] || !tail_held[c]));
        cw_sent[c]  <= 1'b0;
        if (tail_held[c] && cycle >= tail_due[c]) begin
          cw_sent[c] <= 1'b1;
          tail_held[c] = 0;
          j = jobs[tail_job[c]];
          if (j.frames_sent == FRAMES) j.last_sent_at = cycle;
        end
      end
    end
  end

  // completions
  function automatic void write_log(Job j);
    int fd;
    if (!log_fd.exists(j.code_name)) begin
      fd = $fopen({log_dir, "/enc_", build_name, "_", j.code_name, ".log"}, "w");
      $fdisplay(fd, "# encoder unit test, %s build, code %s", build_name, j.code_name);
      $fdisplay(fd, "codefile %s code_%s.txt", j.code_name, j.code_name);
      log_fd[j.code_name] = fd;
    end
    fd = log_fd[j.code_name];
    for (int f = 0; f < FRAMES; f++) begin
      int meta_f;
      meta_f = frame_meta(j.meta);
      $fdisplay(fd, "job %0d.%0d code %s die %0d page %08x meta %0d z %0d", j.id, f, j.code_name,
                j.die, j.page | (f << 31), j.meta, Z);
      $fwrite(fd, "payload ");
      for (int b = 0; b < FRAME_DATA_BYTES; b++) $fwrite(fd, "%02x", j.data[f*FRAME_DATA_BYTES+b]);
      for (int b = 0; b < meta_f; b++) $fwrite(fd, "%02x", j.meta_area[f*meta_f+b]);
      $fwrite(fd, "\n");
      $fdisplay(fd, "beats %0d", j.tx_data[f].size());
      foreach (j.tx_data[f][k]) $fdisplay(fd, "%016x %02x", j.tx_data[f][k], j.tx_keep[f][k]);
      $fdisplay(fd, "end");
    end
    logged++;
  endfunction

  function automatic void check_done(Job j, cel_enc_done_t d);
    bit honoured;
    honoured = (j.drop_at >= 0) && (j.first_taken_at < 0 || j.first_taken_at >= j.drop_at) &&
               (j.done_valid_at > j.drop_at);
    if (j.beats_returned != j.beats_requested || j.last_ret_at >= j.done_valid_at) begin
      fail($sformatf("job %0d done with reads outstanding", j.id));
    end
    if (honoured) begin
      drops_honoured++;
      if (j.beats_requested == 0) skipped_reads++;
      if (!d.dropped || d.status != ST_ABORTED) begin
        fail($sformatf("job %0d: dropped at %0d, done %0d/%0d", j.id, j.drop_at, d.status, d.dropped
             ));
      end
      if (j.first_taken_at >= 0) fail($sformatf("job %0d: beats after its drop", j.id));
      status_count[2]++;
      return;
    end
    if (j.drop_at >= 0) drops_ignored++;
    for (int b = 0; b < j.data_read.size(); b++) begin
      if (!j.data_read[b]) begin
        fail($sformatf("job %0d: data beat %0d never read", j.id, b));
        break;
      end
    end
    if (j.ecc_plan == ECC_COPY_DOUBLE || j.ecc_plan == ECC_BUF_DOUBLE) begin
      if (d.dropped || d.status != ST_ECC_ERROR) begin
        fail($sformatf("job %0d: storage double error, done %0d/%0d", j.id, d.status, d.dropped));
      end
      if (j.ecc_plan == ECC_COPY_DOUBLE && j.first_taken_at >= 0) begin
        fail($sformatf("job %0d: beats sent after a code-copy double error", j.id));
      end
      if (j.ecc_plan == ECC_BUF_DOUBLE && (j.frames_sent != FRAMES || j.poisoned != FRAMES)) begin
        fail($sformatf(
             "job %0d: %0d packets sent, %0d poisoned after a buffer double error",
             j.id,
             j.frames_sent,
             j.poisoned
             ));
      end
      status_count[3]++;
      return;
    end
    if (j.poisoned != 0) fail($sformatf("job %0d: packet poisoned without a fault", j.id));
    if (j.err_addr >= 0) begin
      if (!j.err_returned) fail($sformatf("job %0d: error beat never read", j.id));
      if (d.dropped || d.status != ST_BUS_ERROR) begin
        fail($sformatf("job %0d: read error, done %0d/%0d", j.id, d.status, d.dropped));
      end
      if (j.first_taken_at >= 0) fail($sformatf("job %0d: beats after a read error", j.id));
      status_count[1]++;
      return;
    end
    if (d.dropped || d.status != ST_OK) begin
      fail($sformatf("job %0d: done %0d/%0d, expected OK", j.id, d.status, d.dropped));
    end
    if (j.withdrawn) fail($sformatf("job %0d: first beat withdrawn, done OK", j.id));
    if (j.frames_sent != FRAMES || j.last_sent_at < 0 || j.last_sent_at >= j.done_valid_at) begin
      fail($sformatf(
           "job %0d: done before its packets left the port (%0d frames sent)", j.id, j.frames_sent
           ));
    end else begin
      write_log(j);
    end
    status_count[0]++;
  endfunction

  always @(posedge clk) begin
    Job j;
    if (!rst_n) begin
      done_ready <= 1'b0;
    end else begin
      if (done_valid) begin
        if (!by_slot.exists(int'(done.slot)) || !by_slot[int'(done.slot)].accepted) begin
          fail($sformatf("done for slot %0d, which has no job", done.slot));
        end else begin
          j = by_slot[int'(done.slot)];
          if (j.done_valid_at < 0) j.done_valid_at = cycle - 1;
          if (done_ready) begin
            check_done(j, done);
            by_slot.delete(j.slot);
            by_page.delete(j.id & 16'hFFFF);
            completed++;
          end
        end
      end
      done_ready <= 1'(pct(done_ready_pct));
    end
  end

  // drops: planned per job, at a stage judged from the outside, and junk ones
  function automatic int drop_stage_now(Job j);
    if (j.first_taken_at >= 0 && j.first_taken_at < cycle) return DROP_SENT;
    if (j.beats_requested == 0) return DROP_QUEUE;
    if (j.beats_returned < j.beats_requested) return DROP_READ;
    if (cycle - j.last_ret_at < 24) return DROP_ENCODE;
    return DROP_BUFFER;
  endfunction

  function automatic bit drop_due(Job j);
    if (!j.accepted || j.drop_at >= 0 || j.drop_plan < 0) return 0;
    case (j.drop_plan)
      DROP_QUEUE: return 1;
      DROP_READ:
      return j.beats_returned > 0 && j.beats_returned < j.beats_requested &&
                        j.beats_returned >= j.drop_delay;
      DROP_ENCODE:
      return j.data_done_at >= 0 && j.beats_returned == j.beats_requested &&
          cycle - j.last_ret_at >= j.drop_delay % 8;
      DROP_BUFFER:
      return j.data_done_at >= 0 && j.beats_returned == j.beats_requested &&
          cycle - j.last_ret_at >= 40 + j.drop_delay;
      DROP_SENT: return j.first_taken_at >= 0 && cycle - j.first_taken_at >= j.drop_delay;
      default: return cycle >= j.accept_at + j.drop_delay;
    endcase
  endfunction

  always @(posedge clk) begin
    int slot;
    bit sent;
    drop <= 1'b0;
    if (rst_n) begin
      sent = 0;
      foreach (by_slot[s]) begin
        if (!sent && drop_due(by_slot[s])) begin
          Job j;
          j = by_slot[s];
          j.drop_at = cycle;
          j.drop_stage = drop_stage_now(j);
          drop_cover[j.drop_stage]++;
          drop <= 1'b1;
          drop_slot <= SLOT_W'(s);
          sent = 1;
        end
      end
      if (!sent && pct(junk_drop_pct)) begin
        slot = $urandom_range(JOB_SLOTS - 1);
        if (!by_slot.exists(slot)) begin
          drop <= 1'b1;
          drop_slot <= SLOT_W'(slot);
          junk_drops++;
        end
      end
    end
  end

  // outputs stay quiet from the first reset edge on
  int reset_edges = 0;

  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    if (!rst_n && reset_edges >= 1) begin
      if (done_valid || rd_req_valid || cw_valid != '0 || bcast_ack) begin
        fail("an output is active during reset");
      end
    end
  end

  // storage faults, placed in the flop model of each RAM
  always @(posedge clk) begin
    if (rst_n) begin
      if (ecc_corrected) corrected_events++;
      if (ecc_uncorrectable) uncorrectable_events++;
    end
  end

  task automatic flip_copy(int code, int col, int bits);
    int addr;
    addr = code * NB_MAX + col;
    @(negedge clk);
    u_dut.u_colmem.u_ram.u_ram.g_flops.mem_r[addr][3] ^= 1'b1;
    if (bits == 2) u_dut.u_colmem.u_ram.u_ram.g_flops.mem_r[addr][17] ^= 1'b1;
  endtask

  // a waiting sector's word is flipped in both buffer slots of its channel, frame 0
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_buf_fault
    for (genvar s = 0; s < 2; s++) begin : g_slot
      always @(negedge clk) begin
        if (buf_flip_chan == c) begin
          u_dut.g_chan[c].u_outbuf.g_slot[s].g_frame[0].u_ram.u_ram.g_flops.mem_r[BUF_FAULT_WORD][11] ^= 1'b1;
          if (buf_flip_bits == 2)
            u_dut.g_chan[c].u_outbuf.g_slot[s].g_frame[0].u_ram.u_ram.g_flops.mem_r[BUF_FAULT_WORD][40] ^= 1'b1;
          buf_flips_done++;
        end
      end
    end
  end

  // one job alone on its channel, held in the output buffer while a word of it is flipped
  task automatic buffer_fault(int code, int chan, int bits);
    Job j;
    j = make_job(code, 8 * $urandom_range(8), chan);
    j.ecc_plan = (bits == 2) ? ECC_BUF_DOUBLE : ECC_SINGLE;
    chan_ready_pct[chan] = 0;
    submit(j);
    while (j.data_done_at < 0 || cycle - j.last_ret_at < 300) @(posedge clk);
    if (j.first_taken_at >= 0) fail("buffer fault: sector left before the flip");
    buf_flip_bits = bits;
    buf_flip_chan = chan;
    @(posedge clk);
    buf_flip_chan = -1;
    @(posedge clk);
    chan_ready_pct[chan] = 100;
    wait_idle(20000);
  endtask

  // Single flips are corrected and the codeword is exact. A double flip in the code copy fails
  // every job on that code until it is broadcast again, and one in the output buffer poisons the
  // packet.
  task automatic phase_ecc();
    Job j;
    Job other;
    int corrected;
    int uncorrectable;
    int done;
    full_rate();
    corrected = corrected_events;
    for (int k = 0; k < 4; k++) begin
      flip_copy(k, 0, 1);
      j = make_job(k, 8 * $urandom_range(8), k % NUM_CHANNELS);
      j.ecc_plan = ECC_SINGLE;
      submit(j);
      wait_idle(20000);
      flip_copy(k, 0, 1);
    end
    if (corrected_events - corrected < 4) fail("code copy: single flips not reported corrected");

    uncorrectable = uncorrectable_events;
    flip_copy(2, 1, 2);
    j = make_job(2, 16, 0);
    j.ecc_plan = ECC_COPY_DOUBLE;
    other = make_job(1, 16, 1 % NUM_CHANNELS);
    submit(j);
    submit(other);
    wait_idle(20000);
    j = make_job(2, 40, 1 % NUM_CHANNELS);
    j.ecc_plan = ECC_COPY_DOUBLE;
    submit(j);
    wait_idle(20000);
    if (uncorrectable_events == uncorrectable) fail("code copy: double flip not reported");
    broadcast(2, files[2], 1);
    submit(make_job(2, 24, 0));
    wait_idle(20000);

    corrected = corrected_events;
    uncorrectable = uncorrectable_events;
    done = status_count[3];
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      buffer_fault(c % NUM_FILES, c, 1);
      buffer_fault((c + 1) % NUM_FILES, c, 2);
    end
    if (corrected_events - corrected < NUM_CHANNELS) fail("buffer: single flips not reported");
    if (uncorrectable_events - uncorrectable < NUM_CHANNELS)
      fail("buffer: double flips not reported");
    if (status_count[3] - done != NUM_CHANNELS)
      fail("buffer: double flips did not fail their jobs");
    if (buf_flips_done != 4 * NUM_CHANNELS) fail("buffer: flips not applied");
  endtask

  // phases
  task automatic set_chan_ready(int percent);
    for (int c = 0; c < NUM_CHANNELS; c++) chan_ready_pct[c] = percent;
  endtask

  task automatic random_knobs();
    req_ready_pct = 40 + $urandom_range(60);
    gap_pct = $urandom_range(30);
    lat_min = 2 + $urandom_range(10);
    lat_max = lat_min + $urandom_range(40);
    for (int c = 0; c < NUM_CHANNELS; c++) chan_ready_pct[c] = 20 + $urandom_range(80);
    done_ready_pct = 30 + $urandom_range(70);
    job_gap_pct = $urandom_range(60);
  endtask

  task automatic full_rate();
    req_ready_pct = 100;
    gap_pct = 0;
    lat_min = 20;
    lat_max = 20;
    set_chan_ready(100);
    done_ready_pct = 100;
    job_gap_pct = 0;
    junk_drop_pct = 0;
  endtask

  task automatic load_all_codes();
    for (int i = 0; i < NUM_FILES; i++) broadcast(i, files[i], 1);
  endtask

  // The generated codes all have a = 1 and r_mid = mb/2. A variant moves both, and is written
  // next to the logs for the checker.
  function automatic CodeFile code_variant(CodeFile base, string name, int shift_a, int row_mid);
    CodeFile code;
    int fd;
    int kb;
    code = new;
    code.name = name;
    code.mb = base.mb;
    code.nb = base.nb;
    code.count = base.count;
    kb = base.nb - base.mb;
    for (int e = 0; e < base.count; e++) begin
      code.rows.push_back(base.rows[e]);
      code.cols.push_back(base.cols[e]);
      code.shifts.push_back(base.shifts[e]);
      if (base.cols[e] == kb) begin
        if (base.rows[e] == 0 || base.rows[e] == base.mb - 1) code.shifts[e] = shift_a;
        else code.rows[e] = row_mid;
      end
    end
    fd = $fopen({log_dir, "/code_", name, ".txt"}, "w");
    $fdisplay(fd, "# %s with a = %0d and r_mid = %0d, written by the encoder unit test", base.name,
              shift_a, row_mid);
    $fdisplay(fd, "%0d %0d %0d", code.mb, code.nb, code.count);
    foreach (code.rows[e]) $fdisplay(fd, "%0d %0d %0d", code.rows[e], code.cols[e], code.shifts[e]);
    $fclose(fd);
    return code;
  endfunction

  task automatic phase_variants();
    random_knobs();
    broadcast(5, code_variant(files[2], "v16", 200, 3), 1);
    broadcast(6, code_variant(files[0], "v9", 77, 7), 1);
    for (int m = 0; m <= META_MAX_BYTES; m += 8) begin
      submit(make_job(5, m, $urandom_range(NUM_CHANNELS - 1)));
      submit(make_job(6, m, $urandom_range(NUM_CHANNELS - 1)));
      while (pending.size() > 4) @(posedge clk);
    end
    wait_idle(200000);
  endtask

  // every code with every metadata length, random everything else
  task automatic phase_random();
    int combos[$];
    for (int i = 0; i < NUM_FILES; i++) begin
      for (int m = 0; m <= META_MAX_BYTES; m += 8) combos.push_back(i * 100 + m);
    end
    combos.shuffle();
    foreach (combos[k]) begin
      if (k % 9 == 0) random_knobs();
      submit(make_job(combos[k] / 100, combos[k] % 100, $urandom_range(NUM_CHANNELS - 1)));
      while (pending.size() > 4) @(posedge clk);
    end
    wait_idle(400000);
  endtask

  // back to back on alternating codes at full rate, with the rate measured
  task automatic phase_throughput();
    Job burst[$];
    longint start;
    longint intake;
    longint total;
    real enc_rate;
    real sustained;
    real chan_limit;
    int count;
    full_rate();
    count = 6 * NUM_CTX;
    for (int k = 0; k < count; k++) begin
      burst.push_back(make_job(k % 2, META_MAX_BYTES, k % NUM_CHANNELS));
      submit(burst[k]);
    end
    start = cycle;
    wait_idle(100000);
    intake = burst[NUM_CTX-1].last_ret_at - burst[0].first_ret_at + 1;
    total = burst[count-1].done_valid_at - burst[NUM_CTX-1].done_valid_at;
    enc_rate = real'(intake) / real'(NUM_CTX * FRAMES);
    sustained = real'(total) / real'((count - NUM_CTX) * FRAMES);
    chan_limit = 0.0;
    foreach (burst[k]) chan_limit += real'(FRAMES * tx_beats(burst[k].meta, burst[k].mb));
    chan_limit = chan_limit / real'(count * FRAMES * NUM_CHANNELS);
    $display(
        "throughput: encoder %.2f cycles per codeword over %0d codewords (%0d payload columns)",
        enc_rate, NUM_CTX * FRAMES, payload_cols(META_MAX_BYTES));
    $display("throughput: sustained %.2f cycles per codeword over %0d codewords on %0d channels",
             sustained, (count - NUM_CTX) * FRAMES, NUM_CHANNELS);
    $display("throughput: channel limit %.2f cycles per codeword", chan_limit);
    if (enc_rate > real'(payload_cols(META_MAX_BYTES)) + 0.5) begin
      fail($sformatf("encoder rate %.2f cycles per codeword", enc_rate));
    end
    if (sustained > 1.03 * chan_limit) fail($sformatf("sustained rate %.2f", sustained));
    if (start < 0) fail("start");
  endtask

  // a code broadcast, and a cancelled one, while jobs on other codes are encoded
  task automatic phase_broadcast();
    random_knobs();
    for (int k = 0; k < 12; k++) submit(make_job(k % 4, 8 * $urandom_range(8), k % NUM_CHANNELS));
    repeat (200) @(posedge clk);
    broadcast(5, files[0], 1);
    broadcast(6, files[3], 0);
    for (int k = 0; k < 8; k++) begin
      submit(make_job(k % 2 == 0 ? 5 : 1 + k % 3, 8 * $urandom_range(8), k % NUM_CHANNELS));
    end
    repeat (300) @(posedge clk);
    broadcast(6, files[2], 1);
    for (int k = 0; k < 6; k++) submit(make_job(6, 8 * $urandom_range(8), k % NUM_CHANNELS));
    wait_idle(200000);
  endtask

  // payload read errors on data, metadata and the first data beat
  task automatic phase_errors();
    Job j;
    random_knobs();
    for (int k = 0; k < 15; k++) begin
      j = make_job($urandom_range(NUM_FILES - 1), 8 * $urandom_range(8),
                   $urandom_range(NUM_CHANNELS - 1));
      case (k % 4)
        0: j.err_addr = j.data_addr + BEAT_BYTES * $urandom_range(SECTOR_BYTES / BEAT_BYTES - 1);
        1:
        j.err_addr = (j.meta != 0) ?
            j.meta_addr + BEAT_BYTES * $urandom_range((j.meta - 1) / BEAT_BYTES) : j.data_addr;
        2: j.err_addr = j.data_addr + (SECTOR_BYTES - BEAT_BYTES);
        default: j.err_addr = -1;
      endcase
      submit(j);
      while (pending.size() > 3) @(posedge clk);
    end
    wait_idle(200000);
  endtask

  // drops at every stage, on slow channels so that sectors wait in the output buffer
  task automatic phase_drops();
    Job j;
    int chan;
    random_knobs();
    set_chan_ready(15);
    junk_drop_pct = 2;
    chan = 0;
    for (int k = 0; k < 60; k++) begin
      if (k % 10 == 0) begin
        req_ready_pct = (k % 20 == 0) ? 5 : 80;
      end
      // a buffer drop follows a job on the same channel, so that it waits behind that packet
      if (k % 6 != DROP_BUFFER) chan = $urandom_range(NUM_CHANNELS - 1);
      j = make_job($urandom_range(NUM_FILES - 1), 8 * $urandom_range(8), chan);
      j.drop_plan = (k % 6 == 5) ? -1 : k % 6;
      j.drop_delay = $urandom_range(30);
      if (k % 7 == 3) j.err_addr = j.data_addr + BEAT_BYTES * $urandom_range(20);
      submit(j);
      while (pending.size() > 2) @(posedge clk);
    end
    wait_idle(400000);
    junk_drop_pct = 0;
  endtask

  // Single jobs at full rate take the same number of cycles every time, so a drop can be put
  // in every cycle around the first beat of a packet, or around the completion of a job that
  // had a read error. A drop in the cycle in which the first beat would be taken still counts.
  task automatic drop_sweep(bit with_error);
    Job j;
    longint reference;
    int honoured;
    int ignored;
    full_rate();
    j = make_job(0, META_MAX_BYTES, 1 % NUM_CHANNELS);
    if (with_error) j.err_addr = j.data_addr + 5 * BEAT_BYTES;
    submit(j);
    wait_idle(20000);
    reference = with_error ? j.done_valid_at - j.accept_at : j.first_taken_at - j.accept_at;
    honoured  = drops_honoured;
    ignored   = drops_ignored;
    // a completed job takes no drop, so the error sweep ends with the completion
    for (longint d = reference - 3; d <= reference + 1; d++) begin
      if (with_error && d > reference) break;
      j = make_job(0, META_MAX_BYTES, 1 % NUM_CHANNELS);
      if (with_error) j.err_addr = j.data_addr + 5 * BEAT_BYTES;
      j.drop_plan  = DROP_AT;
      j.drop_delay = int'(d);
      submit(j);
      wait_idle(20000);
    end
    if (drops_honoured - honoured != (with_error ? 3 : 4) || drops_ignored - ignored != 1) begin
      fail($sformatf(
           "drop sweep: %0d honoured, %0d ignored",
           drops_honoured - honoured,
           drops_ignored - ignored
           ));
    end
  endtask

  // A sector whose first beat waits on o_cw while the channel port still holds the last beat of
  // the sector before it can be dropped until that beat has been taken, and the beat is then
  // withdrawn. The port is held for a fixed time, so the take of the waiting beat is known.
  task automatic drop_sweep_waiting();
    Job first;
    Job second;
    longint reference;
    int honoured;
    int ignored;
    int withdrawn;
    full_rate();
    tail_delay_min = 300;
    first = make_job(0, META_MAX_BYTES, 0);
    second = make_job(1, META_MAX_BYTES, 0);
    submit(first);
    submit(second);
    wait_idle(20000);
    reference = second.first_taken_at - second.accept_at;
    if (second.first_taken_at != first.last_sent_at + 1) begin
      fail("waiting sector: not taken in the cycle after the port emptied");
    end
    honoured  = drops_honoured;
    ignored   = drops_ignored;
    withdrawn = withdrawals;
    for (longint d = reference - 40; d <= reference + 1; d++) begin
      if (d > reference - 40 && d < reference - 2) continue;
      first = make_job(0, META_MAX_BYTES, 0);
      second = make_job(1, META_MAX_BYTES, 0);
      second.drop_plan = DROP_AT;
      second.drop_delay = int'(d);
      submit(first);
      submit(second);
      wait_idle(20000);
    end
    if (drops_honoured - honoured != 4 || drops_ignored - ignored != 1 ||
        withdrawals - withdrawn != 4) begin
      fail($sformatf(
           "waiting drop sweep: %0d honoured, %0d ignored, %0d withdrawn",
           drops_honoured - honoured,
           drops_ignored - ignored,
           withdrawals - withdrawn
           ));
    end
    tail_delay_min = 0;
  endtask

  // completions held back: a job that failed its reads can still be dropped while its
  // completion waits behind another one
  task automatic phase_held_done();
    Job first;
    Job second;
    full_rate();
    done_ready_pct = 0;
    first = make_job(1, 16, 0);
    first.err_addr = first.data_addr;
    second = make_job(2, 40, 1 % NUM_CHANNELS);
    second.err_addr = second.data_addr + BEAT_BYTES;
    second.drop_plan = DROP_AT;
    first.drop_plan = DROP_AT;
    first.drop_delay = 2000;
    second.drop_delay = 2000;
    submit(first);
    submit(second);
    repeat (2500) @(posedge clk);
    done_ready_pct = 100;
    wait_idle(20000);
    if (first.drop_at < 0 || first.done_valid_at > first.drop_at || second.drop_at < 0 ||
        second.done_valid_at <= second.drop_at) begin
      fail("held completions: the drops did not meet the intended states");
    end
  endtask

  // reset with traffic in flight, then a broadcast from the first cycle after it
  task automatic phase_reset();
    random_knobs();
    for (int k = 0; k < 10; k++) submit(make_job(k % 3, 8 * $urandom_range(8), k % NUM_CHANNELS));
    repeat (900) @(posedge clk);
    rst_n <= 1'b0;
    repeat (6) @(posedge clk);
    pending.delete();
    foreach (by_slot[s]) begin
      by_page.delete(by_slot[s].id & 16'hFFFF);
    end
    by_slot.delete();
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      chan_order[c].delete();
      pkt_job[c] = -1;
    end
    rst_n <= 1'b1;
    for (int i = 0; i < NUM_CODES; i++) loaded[i] = null;
    broadcast(0, files[4], 1);
    broadcast(1, files[1], 1);
    random_knobs();
    for (int k = 0; k < 10; k++) submit(make_job(k % 2, 8 * $urandom_range(8), k % NUM_CHANNELS));
    wait_idle(200000);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("build=%s", build_name)) build_name = (Z == 256) ? "large" : "small";
    if (!$value$plusargs("cases=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if (!$value$plusargs("logdir=%s", log_dir)) log_dir = ".";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < NUM_FILES; i++) files[i] = load_code(file_name(i));
    for (int c = 0; c < NUM_CHANNELS; c++) pkt_job[c] = -1;
    bcast_valid = 1'b0;
    bcast = '0;
    job_in = '0;
    drop_slot = '0;
    full_rate();
    rst_n = 1'b0;
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;

    load_all_codes();
    phase_random();
    $display("phase random: %0d jobs done", completed);
    load_all_codes();
    phase_variants();
    $display("phase variants: %0d jobs done", completed);
    phase_throughput();
    phase_broadcast();
    $display("phase broadcast: %0d jobs done", completed);
    load_all_codes();
    phase_errors();
    $display("phase errors: %0d jobs done", completed);
    phase_ecc();
    $display("phase ecc: %0d jobs done, %0d corrected and %0d uncorrectable events", completed,
             corrected_events, uncorrectable_events);
    phase_drops();
    $display("phase drops: %0d jobs done", completed);
    drop_sweep(0);
    drop_sweep(1);
    drop_sweep_waiting();
    phase_held_done();
    $display("phase drop timing: %0d jobs done", completed);
    phase_reset();
    $display("phase reset: %0d jobs done", completed);

    $display(
        "outcomes: %0d ok, %0d bus error, %0d dropped, %0d ecc error; %0d drops ignored, %0d junk drops",
        status_count[0], status_count[1], status_count[2], status_count[3], drops_ignored,
        junk_drops);
    $display("first beats withdrawn by their drop: %0d", withdrawals);
    $display(
        "drops by stage: queue %0d, read %0d, encode %0d, buffer %0d, sent %0d; %0d without reads",
        drop_cover[DROP_QUEUE], drop_cover[DROP_READ], drop_cover[DROP_ENCODE],
        drop_cover[DROP_BUFFER], drop_cover[DROP_SENT], skipped_reads);
    for (int s = 0; s < DROP_STAGES; s++) begin
      if (drop_cover[s] == 0) fail($sformatf("no drop at stage %0d", s));
    end
    if (skipped_reads == 0) fail("no drop before the job's reads");
    if (withdrawals == 0) fail("no first beat withdrawn");
    if (status_count[1] == 0 || status_count[2] == 0 || status_count[3] == 0)
      fail("an outcome never happened");
    foreach (log_fd[name]) $fclose(log_fd[name]);
    if (errors != 0) begin
      $display("FAIL: enc_unit_%s: %0d errors", build_name, errors);
      $fatal(1);
    end
    $display("PASS: enc_unit_%s (%0d jobs, %0d codewords logged)", build_name, completed,
             logged * FRAMES);
    $finish;
  end

  initial begin
    #50000000;
    $display("FAIL: enc_unit_%s: timeout", build_name);
    $fatal(1);
  end

endmodule
