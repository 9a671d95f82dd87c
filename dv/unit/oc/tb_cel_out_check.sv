module tb_cel_out_check;
  import cel_pkg::*;
  import cel_oc_pkg::*;

  localparam int BEAT_BYTES = Z / 8;
  localparam int FRAMES = FRAMES_PER_SECTOR;
  localparam int REQ_BEATS = 16;
  localparam int DATA_REQS = FRAME_DATA_BYTES / (REQ_BEATS * BEAT_BYTES);
  localparam int NUM_FILE_CODES = 5;
  localparam longint MEM_BASE = 64'h0000_0042_0000_0000;
  localparam longint REGION = 16384;
  localparam longint META_AREA = 8192;
  localparam longint SOFT_BASE = 64'h0000_0043_0000_0000;
  localparam longint SOFT_REGION = 65536;
  localparam int FRAME_SLOTS = JOB_SLOTS / 2;
  localparam int RESULT_AFTER_WORD = 8;
  localparam int RESULT_AFTER_RESPONSE = 2;
  localparam int DROP_WITH_FIRST = -1;
  localparam int DROP_AFTER_RESPONSES = -2;

  class CodeFile;
    string name;
    int mb;
    int nb;
    int rows[$];
    int cols[$];
    int shifts[$];
  endclass

  class Frame;
    int id;
    int sector;
    int code;
    int die;
    logic [31:0] page;
    int meta;
    bit converged;
    string kind;
    bit syn_ok;
    bit crc_ok;
    bit ecc;
    int drop_at;
    bit bus_error;
    byte unsigned body[];
    byte unsigned original[];
    logic [Z-1:0] words[$];
    bit dump;
    logic [FB_LLR_W*Z-1:0] llr_words[$];
    longint soft_addr;
    bit ecc_flag[$];
    bit last_flag[$];
    int slot;
    logic [7:0] attempt;
    int index;
    longint data_addr;
    longint meta_addr;
    longint req_addr[$];
    int req_beats[$];
    int err_req = -1;
    bit code_fault;
    // observed
    longint t_first = -1;
    longint t_last_word = -1;
    longint t_present = -1;
    int accepted;
    int req_next;
    int resp_count;
    longint t_last_resp = -1;
    bit err_sent;
    bit decerr_sent;
  endclass

  class Owed;
    Frame frame;
    int   req;
    int   beats;
    int   done;
    bit   err;
  endclass

  class Resp;
    Frame frame;
    longint due;
    bit err;
    bit last;
  endclass

  class Drop;
    longint cycle;
    int slot;
  endclass

  // dut ports
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic word_valid;
  logic word_ready;
  cel_oc_word_t word;
  cel_oc_job_t job;
  cel_oc_dump_job_t dump_job;
  cel_fb_llr_word_t dump_word;
  logic drop;
  logic [SLOT_W-1:0] drop_slot;
  logic result_valid;
  logic result_ready;
  cel_oc_result_t result;
  logic bcast_valid;
  cel_bcast_t bcast;
  logic bcast_ack;
  logic wr_req_valid;
  logic wr_req_ready;
  cel_axi_req_t wr_req;
  logic wr_dvalid;
  logic wr_dready;
  logic [AXI_DATA_W-1:0] wr_data;
  logic [AXI_STRB_W-1:0] wr_strb;
  logic wr_dlast;
  logic wr_resp_valid;
  logic wr_resp_ready;
  logic wr_resp_err;
  logic wr_resp_decerr;

  cel_out_check u_dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_word_valid   (word_valid),
      .o_word_ready   (word_ready),
      .i_word         (word),
      .i_job          (job),
      .i_dump_job     (dump_job),
      .i_dump         (dump_word),
      .i_drop         (drop),
      .i_drop_slot    (drop_slot),
      .o_result_valid (result_valid),
      .i_result_ready (result_ready),
      .o_result       (result),
      .i_bcast_valid  (bcast_valid),
      .i_bcast        (bcast),
      .o_bcast_ack    (bcast_ack),
      .o_wr_req_valid (wr_req_valid),
      .i_wr_req_ready (wr_req_ready),
      .o_wr_req       (wr_req),
      .o_wr_dvalid    (wr_dvalid),
      .i_wr_dready    (wr_dready),
      .o_wr_data      (wr_data),
      .o_wr_strb      (wr_strb),
      .o_wr_dlast     (wr_dlast),
      .i_wr_resp_valid(wr_resp_valid),
      .o_wr_resp_ready(wr_resp_ready),
      .i_wr_resp_err  (wr_resp_err),
      .i_wr_resp_decerr(wr_resp_decerr)
  );

  always #1 clk = ~clk;

  // bench state
  longint cycle = 0;
  int errors = 0;
  string test_name;
  CodeFile codes[NUM_FILE_CODES];
  Frame phase_frames[string][$];
  string phase_order[$];
  Frame source_q[$];
  Frame inflight[$];
  Owed owed[$];
  Resp resp_q[$];
  Drop drops[$];
  Drop drop_plan[$];
  byte unsigned mem[longint];
  int word_index;
  longint beat_first = -1;
  longint resp_last_due = 0;
  int reported = 0;
  int stall_cycles = 0;
  bit measure = 0;
  bit source_hold = 0;
  logic rst_q = 1'b1;

  // outcome counts
  int n_success = 0;
  int n_meta_unaligned = 0;
  int n_syndrome = 0;
  int n_crc = 0;
  int n_miscorrection = 0;
  int n_ecc = 0;
  int n_bus = 0;
  int n_dropped = 0;
  int n_drop_outstanding = 0;
  int n_zero_strobe = 0;
  int n_junk_drops = 0;
  int n_resets = 0;
  int n_drop_first = 0;
  int n_drop_load = 0;
  int n_dump_success = 0;
  int n_dump_bus = 0;
  int n_dump_ecc = 0;
  int n_dump_half = 0;
  int n_code_fault = 0;
  int n_corrected = 0;

  // job fields of the words accepted in the last cycles
  localparam int COPY_JOB_WINDOW = 8;
  typedef struct {
    longint cycle;
    int slot;
    bit frame;
    logic [7:0] rung;
  } accepted_job_t;
  accepted_job_t accepted_jobs[$];
  int copy_job_checks = 0;

  // faults placed in the checker's code copy through the bench only
  localparam int COPY_W = $bits(cel_col_word_t) + 16;

  // knobs
  int gap_pct = 0;
  int req_pct = 100;
  int dready_pct = 100;
  int lat_min = 4;
  int lat_max = 4;
  int result_pct = 100;
  int junk_drop_pct = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string what);
    errors++;
    if (errors < 30) $display("error: cycle %0d: %s", cycle, what);
  endfunction

  function automatic bit pct(int percent);
    return $urandom_range(99) < percent;
  endfunction

  // frame geometry, from the codec chapter
  function automatic int frame_meta(int meta);
    return meta / FRAMES;
  endfunction

  function automatic longint data_base(Frame f);
    return f.data_addr + longint'(f.index) * FRAME_DATA_BYTES;
  endfunction

  function automatic longint meta_start(Frame f);
    return f.meta_addr + longint'(f.index) * frame_meta(f.meta);
  endfunction

  // soft-data dump, from the interface chapter: n_tx/2 bytes a frame, frame 1 after frame 0
  function automatic int soft_size(Frame f);
    return 4 * (FRAME_DATA_BYTES + frame_meta(f.meta) + CRC_BYTES) + codes[f.code].mb * Z / 2;
  endfunction

  function automatic longint soft_base(Frame f);
    return f.soft_addr + longint'(f.index) * longint'(soft_size(f));
  endfunction

  function automatic void plan_requests(Frame f);
    longint start;
    longint aligned;
    int meta;
    if (f.dump) begin
      f.req_addr.push_back(soft_base(f));
      f.req_beats.push_back((soft_size(f) + BEAT_BYTES - 1) / BEAT_BYTES);
      return;
    end
    for (int r = 0; r < DATA_REQS; r++) begin
      f.req_addr.push_back(data_base(f) + longint'(r * REQ_BEATS * BEAT_BYTES));
      f.req_beats.push_back(REQ_BEATS);
    end
    meta = frame_meta(f.meta);
    if (meta != 0) begin
      start   = meta_start(f);
      aligned = start - (start % longint'(BEAT_BYTES));
      f.req_addr.push_back(aligned);
      f.req_beats.push_back((int'(start - aligned) + meta + BEAT_BYTES - 1) / BEAT_BYTES);
    end
  endfunction

  function automatic logic [AXI_STRB_W-1:0] expected_strb(Frame f, int req, int beat);
    logic [AXI_STRB_W-1:0] strb;
    longint lo;
    longint hi;
    longint at;
    if (f.dump) begin
      for (int p = 0; p < BEAT_BYTES; p++) strb[p] = beat * BEAT_BYTES + p < soft_size(f);
      return strb;
    end
    if (req < DATA_REQS) return '1;
    lo   = meta_start(f);
    hi   = lo + longint'(frame_meta(f.meta));
    strb = '0;
    for (int p = 0; p < BEAT_BYTES; p++) begin
      at = f.req_addr[req] + longint'(beat * BEAT_BYTES + p);
      strb[p] = (at >= lo) && (at < hi);
    end
    return strb;
  endfunction

  function automatic longint max_cycle(longint a, longint b);
    return (a > b) ? a : b;
  endfunction

  function automatic bit dropped_before(Frame f, longint at);
    foreach (drops[i]) begin
      if (drops[i].slot == f.slot && drops[i].cycle >= f.t_first && drops[i].cycle < at) return 1;
    end
    return 0;
  endfunction

  // vectors
  function automatic byte unsigned hex_byte(string s, int at);
    byte unsigned value;
    value = 0;
    for (int k = 0; k < 2; k++) begin
      byte c;
      c = s[at+k];
      value = value << 4;
      if (c >= "0" && c <= "9") value |= 8'(int'(c) - int'("0"));
      else value |= 8'(int'(c) - int'("a") + 10);
    end
    return value;
  endfunction

  function automatic void hex_bytes(string line, int skip, ref byte unsigned out[]);
    int n;
    n = (line.len() - skip) / 2;
    while (n > 0 && (line[skip+2*n-1] == "\n" || line[skip+2*n-1] == " ")) n--;
    out = new[n];
    foreach (out[i]) out[i] = hex_byte(line, skip + 2 * i);
  endfunction

  task automatic load_vectors(string path);
    int fd;
    string line;
    string word_s;
    string phase;
    string kind;
    int a;
    int b;
    int c;
    int d;
    int e;
    int g;
    Frame f;
    CodeFile code;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: %s: cannot open %s", test_name, path);
      $fatal(1);
    end
    phase = "";
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if (line.substr(0, 4) == "code ") begin
        code = new;
        void'($sscanf(line, "code %d %s %d %d %d", a, word_s, b, c, d));
        code.name = word_s;
        code.mb   = b;
        code.nb   = c;
        for (int i = 0; i < d; i++) begin
          void'($fgets(line, fd));
          void'($sscanf(line, "%d %d %d", a, b, c));
          code.rows.push_back(a);
          code.cols.push_back(b);
          code.shifts.push_back(c);
        end
        codes[codes_loaded()] = code;
      end else if (line.substr(0, 5) == "phase ") begin
        void'($sscanf(line, "phase %s %d", word_s, a));
        phase = word_s;
        phase_order.push_back(phase);
      end else if (line.substr(0, 5) == "frame ") begin
        f = new;
        void'($sscanf(
            line,
            "frame %d sector %d code %d die %d page %h meta %d conv %d kind %s",
            f.id,
            f.sector,
            f.code,
            f.die,
            f.page,
            f.meta,
            a,
            kind
        ));
        void'($fgets(line, fd));
        void'($sscanf(line, "expect syn %d crc %d ecc %d drop %d buserr %d", b, c, d, e, g));
        f.converged = a[0];
        f.bus_error = g[0];
        f.kind = kind;
        f.syn_ok = b[0];
        f.crc_ok = c[0];
        f.ecc = d[0];
        f.drop_at = e;
        f.index = FRAMES > 1 ? int'(f.page[31]) : 0;
        void'($fgets(line, fd));
        hex_bytes(line, 6, f.body);
        void'($fgets(line, fd));
        hex_bytes(line, 9, f.original);
        void'($fgets(line, fd));
        void'($sscanf(line, "words %d", a));
        f.dump = (kind.substr(0, 3) == "dump");
        for (int i = 0; i < a; i++) begin
          logic [Z-1:0] value;
          logic [FB_LLR_W*Z-1:0] llr;
          void'($fgets(line, fd));
          if (f.dump) begin
            void'($sscanf(line, "%h %d %d", llr, b, c));
            f.llr_words.push_back(llr);
            f.words.push_back('0);
          end else begin
            void'($sscanf(line, "%h %d %d", value, b, c));
            f.words.push_back(value);
          end
          f.ecc_flag.push_back(b[0]);
          f.last_flag.push_back(c[0]);
        end
        void'($fgets(line, fd));
        if (f.dump) begin
          if (f.body.size() != soft_size(f)) begin
            fail($sformatf("frame %0d: soft data of %0d bytes", f.id, f.body.size()));
          end
        end else if (f.body.size() != FRAME_DATA_BYTES + frame_meta(f.meta)) begin
          fail($sformatf("frame %0d: body of %0d bytes", f.id, f.body.size()));
        end
        phase_frames[phase].push_back(f);
      end
    end
    $fclose(fd);
  endtask

  function automatic int codes_loaded();
    int n;
    n = 0;
    foreach (codes[i]) if (codes[i] != null) n++;
    return n;
  endfunction

  // addresses and slots, shared by the frames of a sector
  function automatic void place_sectors(string phase);
    longint base;
    int slot;
    int sector;
    logic [7:0] attempt;
    sector = -1;
    foreach (phase_frames[phase][i]) begin
      Frame f;
      f = phase_frames[phase][i];
      if (f.sector != sector) begin
        sector = f.sector;
        base = MEM_BASE + longint'(sector) * REGION;
        slot = $urandom_range(FRAME_SLOTS - 1);
        attempt = 8'($urandom);
        f.data_addr = base + 32 * longint'($urandom_range(127));
        f.meta_addr = base + META_AREA + 32 * longint'($urandom_range(63));
        // meta_addr is ignored when meta_len is 0, so its alignment is free
        if (f.meta == 0) f.meta_addr += 8 * longint'(sector % 4);
        f.soft_addr = SOFT_BASE + longint'(sector) * SOFT_REGION +
            32 * longint'($urandom_range(511));
      end else begin
        f.data_addr = phase_frames[phase][i-1].data_addr;
        f.meta_addr = phase_frames[phase][i-1].meta_addr;
        f.soft_addr = phase_frames[phase][i-1].soft_addr;
      end
      f.slot = slot;
      f.attempt = attempt;
      plan_requests(f);
      if (f.bus_error) f.err_req = $urandom_range(f.req_addr.size() - 1);
    end
  endfunction

  // code broadcast, one beat per cycle with the gaps the code table leaves
  task automatic broadcast(int slot, CodeFile code);
    int waited;
    bcast_valid <= 1'b1;
    bcast <= '0;
    bcast.kind <= BC_HEADER;
    bcast.code <= CODE_W'(slot);
    bcast.mb <= MB_W'(code.mb);
    bcast.nb <= COL_W'(code.nb);
    bcast.count <= CIRC_W'(code.rows.size());
    @(posedge clk);
    for (int e = 0; e < code.rows.size(); e++) begin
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
    bcast.kind <= BC_COMMIT;
    bcast.code <= CODE_W'(slot);
    @(posedge clk);
    bcast_valid <= 1'b0;
    waited = 0;
    while (!bcast_ack && waited < 10) begin
      @(posedge clk);
      waited++;
    end
    if (!bcast_ack) fail($sformatf("no broadcast ack for code %0d", slot));
  endtask

  task automatic load_codes();
    for (int c = 0; c < NUM_FILE_CODES; c++) broadcast(c, codes[c]);
  endtask

  // codeword source; the context is junk except with the first word of a frame
  function automatic cel_oc_job_t junk_job();
    cel_oc_job_t j;
    j.slot = SLOT_W'($urandom);
    j.attempt = 8'($urandom);
    j.converged = 1'($urandom);
    j.code = CODE_W'($urandom);
    j.die = DIE_W'($urandom);
    j.page = 32'($urandom);
    j.meta_len = 7'($urandom);
    j.data_addr = {$urandom, $urandom};
    j.meta_addr = {$urandom, $urandom};
    return j;
  endfunction

  function automatic cel_oc_dump_job_t junk_dump_job();
    cel_oc_dump_job_t j;
    j.dump = 1'($urandom);
    j.soft_addr = {$urandom, $urandom};
    return j;
  endfunction

  function automatic cel_oc_word_t junk_word();
    cel_oc_word_t w;
    for (int k = 0; k < $bits(w) / 32 + 1; k++) w = {w, $urandom};
    return w;
  endfunction

  function automatic cel_fb_llr_word_t junk_dump_word();
    cel_fb_llr_word_t w;
    for (int k = 0; k < $bits(w) / 32 + 1; k++) w = {w, $urandom};
    return w;
  endfunction

  function automatic cel_oc_dump_job_t frame_dump_job(Frame f);
    cel_oc_dump_job_t j;
    j.dump = f.dump;
    j.soft_addr = f.dump ? f.soft_addr : {$urandom, $urandom};
    return j;
  endfunction

  function automatic cel_oc_job_t frame_job(Frame f);
    cel_oc_job_t j;
    j.slot = SLOT_W'(f.slot);
    j.attempt = f.attempt;
    j.converged = f.converged;
    j.code = CODE_W'(f.code);
    j.die = DIE_W'(f.die);
    j.page = f.page;
    j.meta_len = 7'(f.meta);
    j.data_addr = f.data_addr;
    j.meta_addr = f.meta_addr;
    return j;
  endfunction

  // the source also drives the drops, so that one can meet a first word exactly
  always @(posedge clk) begin
    bit first_next;
    if (!rst_n) begin
      word_valid <= 1'b0;
      drop <= 1'b0;
      drop_plan.delete();
      word_index = 0;
      if (source_q.size() != 0 && source_q[0].accepted != 0) void'(source_q.pop_front());
    end else begin
      first_next = word_valid && !word_ready && word_index == 0;
      if (word_valid && word_ready) begin
        Frame f;
        f = source_q[0];
        if (word_index == 0) begin
          f.t_first = cycle;
          inflight.push_back(f);
        end
        f.accepted++;
        f.t_last_word = cycle;
        accepted_jobs.push_back('{cycle, f.slot, f.page[31], f.attempt});
        if (accepted_jobs.size() > COPY_JOB_WINDOW) void'(accepted_jobs.pop_front());
        word_index++;
        if (f.drop_at > 0 && f.accepted == f.drop_at) schedule_drop(f.slot, 1);
        if (f.drop_at > f.words.size() && f.accepted == f.words.size()) begin
          schedule_drop(f.slot, f.drop_at - f.words.size());
        end
        if (word_index == f.words.size()) begin
          void'(source_q.pop_front());
          word_index = 0;
        end
      end else if (word_valid && measure) begin
        stall_cycles++;
      end
      if (!word_valid || word_ready) begin
        word_valid <= 1'b0;
        job <= junk_job();
        dump_job <= junk_dump_job();
        if (source_q.size() != 0 && !source_hold && !pct(gap_pct)) begin
          Frame f;
          f = source_q[0];
          word_valid <= 1'b1;
          word.data <= f.words[word_index];
          word.ecc_fail <= f.ecc_flag[word_index];
          word.last <= f.last_flag[word_index];
          dump_word <= junk_dump_word();
          if (f.dump) begin
            word <= junk_word();
            dump_word.llr <= f.llr_words[word_index];
            dump_word.ecc_fail <= f.ecc_flag[word_index];
            dump_word.last <= f.last_flag[word_index];
          end
          if (word_index == 0) begin
            job <= frame_job(f);
            dump_job <= frame_dump_job(f);
          end
          first_next = (word_index == 0);
        end
      end else if (word_index != 0) begin
        job <= junk_job();
        dump_job <= junk_dump_job();
      end
      drive_drop(first_next && source_q[0].drop_at == DROP_WITH_FIRST,
                 first_next ? source_q[0].slot : 0);
    end
  end

  function automatic void drive_drop(bit with_first, int first_slot);
    drop <= 1'b0;
    if (with_first) begin
      drop <= 1'b1;
      drop_slot <= SLOT_W'(first_slot);
      return;
    end
    foreach (drop_plan[i]) begin
      if (drop_plan[i].cycle <= cycle + 1) begin
        drop <= 1'b1;
        drop_slot <= SLOT_W'(drop_plan[i].slot);
        drop_plan.delete(i);
        return;
      end
    end
    if (pct(junk_drop_pct)) begin
      drop <= 1'b1;
      drop_slot <= SLOT_W'(FRAME_SLOTS + $urandom_range(JOB_SLOTS - FRAME_SLOTS - 1));
      n_junk_drops++;
    end
  endfunction

  // drops, seen by the dut in the cycle recorded
  function automatic void schedule_drop(int slot, int delay);
    Drop d;
    d = new;
    d.cycle = cycle + longint'(delay);
    d.slot = slot;
    drop_plan.push_back(d);
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      if (drop) begin
        Drop d;
        d = new;
        d.cycle = cycle;
        d.slot = int'(drop_slot);
        drops.push_back(d);
        foreach (inflight[i]) begin
          if (inflight[i].slot == d.slot && inflight[i].req_next > inflight[i].resp_count) begin
            n_drop_outstanding++;
          end
        end
      end
    end
  end

  // axi write client: requests, beats, one response per request in order
  function automatic void take_request(cel_axi_req_t req);
    Owed o;
    foreach (inflight[i]) begin
      Frame f;
      f = inflight[i];
      if (f.req_next >= f.req_addr.size()) continue;
      if (dropped_before(f, cycle)) continue;
      if (longint'(req.addr) != f.req_addr[f.req_next] ||
          int'(req.beats) != f.req_beats[f.req_next])
          begin
        fail($sformatf(
             "frame %0d: request %0d at %h, %0d beats; expected %h, %0d beats",
             f.id,
             f.req_next,
             req.addr,
             req.beats,
             f.req_addr[f.req_next],
             f.req_beats[f.req_next]
             ));
        return;
      end
      o = new;
      o.frame = f;
      o.req = f.req_next;
      o.beats = int'(req.beats);
      o.err = (f.req_next == f.err_req);
      f.req_next++;
      owed.push_back(o);
      return;
    end
    fail($sformatf("request at %h of no frame in flight", req.addr));
  endfunction

  function automatic void take_beat(longint presented);
    Owed o;
    Frame f;
    logic [AXI_STRB_W-1:0] want;
    longint addr;
    longint lo_data;
    longint lo_meta;
    if (owed.size() == 0) begin
      fail("write beat without a request");
      return;
    end
    o = owed[0];
    f = o.frame;
    addr = f.req_addr[o.req] + longint'(o.done * BEAT_BYTES);
    if (wr_dlast != (o.done == o.beats - 1)) fail($sformatf("frame %0d: dlast wrong", f.id));
    want = expected_strb(f, o.req, o.done);
    if (dropped_before(f, presented)) begin
      if (wr_strb != '0) fail($sformatf("frame %0d: beat with data after its drop", f.id));
      n_zero_strobe++;
    end else if (wr_strb != want) begin
      fail($sformatf(
           "frame %0d: request %0d beat %0d strobe %h, expected %h",
           f.id,
           o.req,
           o.done,
           wr_strb,
           want
           ));
    end
    lo_data = data_base(f);
    lo_meta = meta_start(f);
    for (int p = 0; p < BEAT_BYTES; p++) begin
      longint at;
      at = addr + longint'(p);
      if (!wr_strb[p]) continue;
      if (f.dump) begin
        if (at < soft_base(f) || at >= soft_base(f) + longint'(soft_size(f))) begin
          fail($sformatf("frame %0d: soft write at %h outside its soft data", f.id, at));
        end
      end else if (!((at >= lo_data && at < lo_data + FRAME_DATA_BYTES) ||
            (at >= lo_meta && at < lo_meta + longint'(frame_meta(
              f.meta
          ))))) begin
        fail($sformatf("frame %0d: write at %h outside its data and metadata", f.id, at));
      end
      mem[at] = wr_data[8*p+:8];
    end
    o.done++;
    if (o.done == o.beats) begin
      Resp r;
      longint due;
      void'(owed.pop_front());
      r = new;
      r.frame = f;
      r.err = o.err;
      r.last = (o.req == f.req_addr.size() - 1);
      due = cycle + longint'($urandom_range(lat_max, lat_min));
      if (due <= resp_last_due) due = resp_last_due + 1;
      resp_last_due = due;
      r.due = due;
      resp_q.push_back(r);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_req_ready <= 1'b0;
      wr_dready <= 1'b0;
      wr_resp_valid <= 1'b0;
      owed.delete();
      resp_q.delete();
      beat_first = -1;
      resp_last_due = 0;
    end else begin
      if (wr_req_valid) begin
        if (!wr_req_ready) fail("request presented while the client port is not ready");
        take_request(wr_req);
      end
      if (wr_dvalid) begin
        if (beat_first < 0) beat_first = cycle;
        if (wr_dready) begin
          take_beat(beat_first);
          beat_first = -1;
        end
      end
      if (wr_resp_valid) begin
        Resp r;
        if (!wr_resp_ready) fail("write response not taken");
        r = resp_q.pop_front();
        r.frame.resp_count++;
        r.frame.t_last_resp = cycle;
        if (r.err && !r.frame.err_sent) r.frame.decerr_sent = wr_resp_decerr;
        if (r.err) r.frame.err_sent = 1;
      end
      wr_req_ready <= pct(req_pct);
      wr_dready <= (owed.size() != 0) && pct(dready_pct);
      wr_resp_valid <= 1'b0;
      if (resp_q.size() != 0 && resp_q[0].due <= cycle + 1) begin
        wr_resp_valid <= 1'b1;
        wr_resp_err   <= resp_q[0].err;
        wr_resp_decerr <= resp_q[0].err && ($urandom_range(0, 1) == 1);
        if (resp_q[0].last && resp_q[0].frame.drop_at == DROP_AFTER_RESPONSES) begin
          schedule_drop(resp_q[0].frame.slot, 2);
        end
      end
    end
  end

  // results, in the order of the first words
  function automatic void check_memory(Frame f, byte unsigned want[], string what);
    longint lo_data;
    longint lo_meta;
    int bad;
    lo_data = data_base(f);
    lo_meta = meta_start(f);
    bad = 0;
    foreach (want[i]) begin
      longint at;
      at = (i < FRAME_DATA_BYTES) ? lo_data + longint'(i) :
          lo_meta + longint'(i - FRAME_DATA_BYTES);
      if (f.dump) at = soft_base(f) + longint'(i);
      if (!mem.exists(at) || mem[at] != want[i]) bad++;
    end
    if (bad != 0)
      fail($sformatf(
           "frame %0d (%s): %0d bytes in memory differ from the %s", f.id, f.kind, bad, what));
  endfunction

  function automatic void check_result(Frame f, cel_oc_result_t r);
    bit dropped;
    bit syndrome_fail;
    bit crc_fail;
    bit misc;
    bit success;
    dropped = dropped_before(f, f.t_present);
    if (int'(r.slot) != f.slot || int'(r.frame) != f.index || r.attempt != f.attempt) begin
      fail($sformatf(
           "frame %0d: result for slot %0d frame %0d attempt %0d", f.id, r.slot, r.frame, r.attempt
           ));
    end
    if (f.t_present <= f.t_last_word || f.accepted != f.words.size()) begin
      fail($sformatf("frame %0d: result before its last word", f.id));
    end
    if ((!f.dump && f.t_present < f.t_last_word + RESULT_AFTER_WORD) ||
        (f.t_last_resp >= 0 && f.t_present < f.t_last_resp + RESULT_AFTER_RESPONSE)) begin
      fail($sformatf(
           "frame %0d: result offered %0d cycles after its last word, %0d after its last response",
           f.id,
           f.t_present - f.t_last_word,
           f.t_present - f.t_last_resp
           ));
    end
    if (measure && f.t_present != max_cycle(
            f.t_last_word + RESULT_AFTER_WORD, f.t_last_resp + RESULT_AFTER_RESPONSE
        )) begin
      fail($sformatf(
           "frame %0d: back-to-back result %0d cycles after its last word",
           f.id,
           f.t_present - f.t_last_word
           ));
    end
    if (f.resp_count != f.req_next || (f.t_last_resp >= 0 && f.t_present <= f.t_last_resp)) begin
      fail($sformatf("frame %0d: result with %0d of %0d responses", f.id, f.resp_count, f.req_next
           ));
    end
    foreach (drops[i]) begin
      if (drops[i].slot == f.slot && drops[i].cycle == f.t_first) n_drop_first++;
      if (drops[i].slot == f.slot && drops[i].cycle == f.t_present - 1 && !dropped_before(
              f, f.t_present - 1
          )) begin
        n_drop_load++;
      end
    end
    // an uncorrectable code word leaves the syndrome open, but never a pass
    if (f.code_fault && !dropped) begin
      if (r.dropped || !r.ecc_fail || r.success || r.miscorrection || r.bus_error != f.err_sent) begin
        fail($sformatf("frame %0d (%s): code copy fault, result %p", f.id, f.kind, r));
      end
      check_memory(f, f.body, "checked bytes");
      n_code_fault++;
      return;
    end
    if (dropped) begin
      if (!r.dropped || r.success || r.syndrome_fail || r.crc_fail || r.miscorrection ||
          r.ecc_fail || r.bus_error) begin
        fail($sformatf("frame %0d: dropped, result %p", f.id, r));
      end
      n_dropped++;
      return;
    end
    syndrome_fail = !f.syn_ok || (f.kind == "bad_last") || (f.kind == "dump_bad_last");
    crc_fail = !f.crc_ok;
    misc = f.converged && !f.ecc && (syndrome_fail || crc_fail) && !f.dump;
    success = !syndrome_fail && !crc_fail && !f.ecc && !f.err_sent;
    if (r.dropped || r.syndrome_fail != syndrome_fail || r.crc_fail != crc_fail ||
        r.ecc_fail != f.ecc || r.bus_error != f.err_sent || r.miscorrection != misc ||
        r.success != success || r.bus_decerr != (f.err_sent && f.decerr_sent)) begin
      fail($sformatf(
           "frame %0d (%s): result %p, expected syndrome %0d crc %0d ecc %0d bus %0d",
           f.id,
           f.kind,
           r,
           syndrome_fail,
           crc_fail,
           f.ecc,
           f.err_sent
           ));
    end
    if (f.req_next != f.req_addr.size()) begin
      fail($sformatf("frame %0d: %0d of %0d requests", f.id, f.req_next, f.req_addr.size()));
    end
    if (f.bus_error && !f.err_sent) fail($sformatf("frame %0d: error not injected", f.id));
    if (f.dump) begin
      if (!f.err_sent) check_memory(f, f.body, "soft data");
      n_dump_success += success;
      n_dump_bus += f.err_sent;
      n_dump_ecc += f.ecc;
      n_dump_half += (soft_size(f) % BEAT_BYTES != 0);
    end else begin
      check_memory(f, f.body, "checked bytes");
      if (success) check_memory(f, f.original, "original");
      if (success && f.meta == 0 && f.meta_addr % 32 != 0) n_meta_unaligned++;
    end
    n_success += success;
    n_syndrome += syndrome_fail;
    n_crc += crc_fail;
    n_miscorrection += misc;
    n_ecc += f.ecc;
    n_bus += f.err_sent;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      result_ready <= 1'b0;
    end else begin
      if (result_valid) begin
        if (inflight.size() == 0) begin
          fail("result with no frame in flight");
        end else if (inflight[0].t_present < 0) begin
          inflight[0].t_present = cycle;
        end
        if (result_ready && inflight.size() != 0) begin
          check_result(inflight[0], result);
          void'(inflight.pop_front());
          reported++;
        end
      end
      result_ready <= pct(result_pct);
    end
  end

  // reset: nothing offered from the first edge in reset, ready in the first cycle after it
  always @(posedge clk) begin
    if (!rst_n) begin
      if (!rst_q && (result_valid || wr_req_valid || wr_dvalid)) begin
        fail("port active in reset");
      end
    end else if (!rst_q) begin
      if (!word_ready || !wr_resp_ready) fail("port not ready in the first cycle after reset");
      if (result_valid || wr_req_valid || wr_dvalid) fail("stale output after reset");
      if (!bcast_valid) fail("no broadcast beat in the first cycle after reset");
      n_resets++;
    end
    rst_q <= rst_n;
  end

  task automatic set_knobs(string phase);
    case (phase)
      "clean", "errors", "dump": begin
        gap_pct = 20;
        req_pct = 70;
        dready_pct = 70;
        lat_min = 5;
        lat_max = 40;
        result_pct = 70;
        junk_drop_pct = 0;
      end
      "drop": begin
        gap_pct = 10;
        req_pct = 60;
        dready_pct = 50;
        lat_min = 10;
        lat_max = 60;
        result_pct = 60;
        junk_drop_pct = 0;
      end
      "stress", "reset": begin
        gap_pct = 50;
        req_pct = 30;
        dready_pct = 30;
        lat_min = 1;
        lat_max = 120;
        result_pct = 30;
        junk_drop_pct = 2;
      end
      default: begin
        gap_pct = 0;
        req_pct = 100;
        dready_pct = 100;
        lat_min = 20;
        lat_max = 20;
        result_pct = 100;
        junk_drop_pct = 0;
      end
    endcase
  endtask

  task automatic wait_reported(int target, int limit);
    int waited;
    waited = 0;
    while (reported < target && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (reported < target) begin
      fail($sformatf("%0d of %0d results after %0d cycles", reported, target, limit));
      foreach (inflight[i]) begin
        $display("  frame %0d: words %0d/%0d requests %0d/%0d responses %0d", inflight[i].id,
                 inflight[i].accepted, inflight[i].words.size(), inflight[i].req_next,
                 inflight[i].req_addr.size(), inflight[i].resp_count);
      end
    end
  endtask

  // the codes are broadcast again from the first cycle after the reset
  task automatic do_reset(int cycles, output int lost);
    source_hold = 1;
    rst_n <= 1'b0;
    @(posedge clk);
    lost = inflight.size();
    repeat (cycles - 1) @(posedge clk);
    inflight.delete();
    drops.delete();
    rst_n <= 1'b1;
    load_codes();
    source_hold = 0;
  endtask

  task automatic run_phase(string phase);
    int target;
    longint start;
    int words;
    set_knobs(phase);
    place_sectors(phase);
    target = reported + phase_frames[phase].size();
    words  = 0;
    foreach (phase_frames[phase][i]) begin
      source_q.push_back(phase_frames[phase][i]);
      words += phase_frames[phase][i].words.size();
    end
    if (phase == "throughput") begin
      stall_cycles = 0;
      measure = 1;
      start = cycle;
      wait_reported(target, 20 * words);
      measure = 0;
      if (stall_cycles != 0) begin
        fail($sformatf(
             "throughput: %0d stall cycles over %0d back-to-back words", stall_cycles, words));
      end
      $display("throughput: %0d words of %0d frames with %0d stall cycles", words,
               phase_frames[phase].size(), stall_cycles);
    end else if (phase == "reset") begin
      int lost;
      // reset once the second frame is half way in
      while (phase_frames[phase][1].accepted <= 60) @(posedge clk);
      $display("reset at cycle %0d with %0d frames in flight", cycle, inflight.size());
      do_reset(4, lost);
      target -= lost;
      wait_reported(target, 400 * words);
    end else begin
      wait_reported(target, 200 * words);
    end
  endtask

  // A code-copy event names the frame of a word accepted shortly before it, which reads the
  // column it belongs to.
  always @(posedge clk) begin
    if (rst_n && u_dut.o_copy_corrected) n_corrected++;
    if (rst_n && (u_dut.o_copy_corrected || u_dut.o_copy_failed)) begin
      bit found = 0;
      foreach (accepted_jobs[i])
        if (accepted_jobs[i].cycle + COPY_JOB_WINDOW >= cycle &&
            accepted_jobs[i].slot == int'(u_dut.o_copy_slot) &&
            accepted_jobs[i].frame == u_dut.o_copy_frame &&
            accepted_jobs[i].rung == u_dut.o_copy_rung)
          found = 1;
      copy_job_checks++;
      if (!found)
        fail($sformatf("code-copy event names slot %0d frame %0d rung %0d, no word of that frame was accepted in the last %0d cycles",
                       u_dut.o_copy_slot, u_dut.o_copy_frame, u_dut.o_copy_rung,
                       COPY_JOB_WINDOW));
    end
  end

  function automatic int copy_addr(int code, int col);
    return code * NB_MAX + col;
  endfunction

  // data bits 0 to 63 and their check bits, above the 65 data bits
  function automatic int group0_bit();
    int b;
    b = $urandom_range(71);
    return (b < 64) ? b : b + 1;
  endfunction

  task automatic flip_copy(int code, int col, int bit_index);
    @(negedge clk);
    u_dut.u_syndrome.u_colmem.u_ram.u_ram.g_flops.mem_r[copy_addr(code, col)][bit_index] ^= 1'b1;
  endtask

  // the clean frames once more under a new phase name
  task automatic rerun_clean(string phase, int bad_code);
    phase_frames[phase] = {};
    foreach (phase_frames["clean"][i]) begin
      Frame f;
      f = new phase_frames["clean"][i];
      f.id = 100000 * (phase_order.size() + 1) + i;
      f.t_first = -1;
      f.t_last_word = -1;
      f.t_present = -1;
      f.accepted = 0;
      f.req_next = 0;
      f.resp_count = 0;
      f.t_last_resp = -1;
      f.err_sent = 0;
      f.code_fault = (f.code == bad_code);
      f.req_addr = {};
      f.req_beats = {};
      phase_frames[phase].push_back(f);
    end
    phase_order.push_back(phase);
    $display("phase %s: %0d frames", phase, phase_frames[phase].size());
    run_phase(phase);
  endtask

  task automatic code_faults();
    int bad_code;
    int col;
    int first;
    int second;
    int seen;
    logic [COPY_W-1:0] saved;

    // a single flipped bit in every column of every code changes no result
    for (int c = 0; c < NUM_FILE_CODES; c++) begin
      for (int k = 0; k < codes[c].nb; k++) flip_copy(c, k, $urandom_range(COPY_W - 1));
    end
    n_corrected = 0;
    rerun_clean("single_flip", -1);
    $display("single flips: %0d corrected code words", n_corrected);
    if (n_corrected == 0) fail("no corrected code word");
    $display("code-copy events checked against the frame that read the word: %0d", copy_job_checks);

    // Two flipped bits in a parity column fail every frame of the code, also once the word is
    // repaired, until the code is broadcast again. The broadcast first clears the single flips.
    load_codes();
    bad_code = phase_frames["clean"][0].code;
    col = codes[bad_code].nb - 1;
    saved = u_dut.u_syndrome.u_colmem.u_ram.u_ram.g_flops.mem_r[copy_addr(bad_code, col)];
    first = group0_bit();
    second = group0_bit();
    while (second == first) second = group0_bit();
    flip_copy(bad_code, col, first);
    flip_copy(bad_code, col, second);
    seen = n_code_fault;
    rerun_clean("double_flip", bad_code);
    if (u_dut.u_syndrome.u_colmem.o_bad != (NUM_CODES'(1) << bad_code)) fail("bad code not marked");
    @(negedge clk);
    u_dut.u_syndrome.u_colmem.u_ram.u_ram.g_flops.mem_r[copy_addr(bad_code, col)] = saved;
    rerun_clean("repaired", bad_code);
    $display("double flip: %0d frames of code %0d failed", n_code_fault - seen, bad_code);
    if (n_code_fault - seen < 2) fail("too few frames on the bad code");
    load_codes();
    if (u_dut.u_syndrome.u_colmem.o_bad != '0) fail("bad code kept after its broadcast");
    rerun_clean("rebroadcast", -1);
  endtask

  initial begin
    string path;
    string build;
    if (!$value$plusargs("build=%s", build)) build = "large";
    test_name = {"oc_unit_", build};
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL: %s: no +vectors", test_name);
      $fatal(1);
    end
    word_valid = 1'b0;
    bcast_valid = 1'b0;
    drop = 1'b0;
    job = '0;
    word = '0;
    dump_job = '0;
    dump_word = '0;
    load_vectors(path);
    if (codes_loaded() != NUM_FILE_CODES || phase_order.size() == 0) begin
      $display("FAIL: %s: vectors incomplete", test_name);
      $fatal(1);
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    load_codes();
    foreach (phase_order[i]) begin
      $display("phase %s: %0d frames", phase_order[i], phase_frames[phase_order[i]].size());
      run_phase(phase_order[i]);
      if (errors != 0) break;
    end
    if (errors == 0) code_faults();
    repeat (20) @(posedge clk);

    // every outcome must have been seen
    if (n_success == 0) fail("no successful frame");
    if (n_meta_unaligned == 0) fail("no frame without metadata at an unaligned meta_addr");
    if (n_syndrome == 0) fail("no syndrome failure");
    if (n_crc == 0) fail("no crc failure");
    if (n_miscorrection == 0) fail("no miscorrection");
    if (n_ecc == 0) fail("no ecc failure");
    if (n_bus == 0) fail("no bus error");
    if (n_dropped == 0) fail("no dropped frame");
    if (n_drop_outstanding == 0) fail("no drop with writes outstanding");
    if (n_zero_strobe == 0) fail("no beat after a drop");
    if (n_drop_first == 0) fail("no drop in the cycle of a first word");
    if (n_drop_load == 0) fail("no drop in the cycle a result is taken");
    if (n_resets != 2) fail($sformatf("%0d resets seen, expected 2", n_resets));
    if (n_dump_success == 0) fail("no soft-data dump written");
    if (n_dump_bus == 0) fail("no refused soft-data write");
    if (n_dump_ecc == 0) fail("no soft-data dump with ecc_fail");
    if (BEAT_BYTES == 32 && n_dump_half == 0) fail("no soft-data dump ending in half a beat");
    $display("results %0d: success %0d, syndrome %0d, crc %0d, miscorrection %0d", reported,
             n_success, n_syndrome, n_crc, n_miscorrection);
    $display("results: ecc %0d, bus error %0d, dropped %0d", n_ecc, n_bus, n_dropped);
    $display("drops with writes outstanding %0d, with a first word %0d, as a result is taken %0d",
             n_drop_outstanding, n_drop_first, n_drop_load);
    $display("zero-strobe beats %0d, junk drops %0d", n_zero_strobe, n_junk_drops);
    $display("dumps: written %0d, refused %0d, ecc %0d, ending in half a beat %0d", n_dump_success,
             n_dump_bus, n_dump_ecc, n_dump_half);
    if (errors == 0) begin
      $display("PASS: %s", test_name);
      $finish;
    end else begin
      $display("FAIL: %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

  initial begin
    #4000000;
    $display("FAIL: %s: timeout at cycle %0d", test_name, cycle);
    $fatal(1);
  end

endmodule
