module tb_frame_buf;

  import cel_pkg::*;

  localparam int unsigned NUM_PLAIN = 2 + NUM_T1;
  localparam int unsigned PLAIN_PC = 0;
  localparam int unsigned PLAIN_CHECK = 1;
  localparam int unsigned PLAIN_T1 = 2;
  localparam int unsigned SOFT_LANES = 3;
  localparam int unsigned NUM_REQ = NUM_CHANNELS + 2 + SOFT_LANES + NUM_T1;
  localparam int unsigned ROWS_PER_PLANE = (FB_PLANE_WORDS + FB_BANKS - 2) / FB_BANKS + 1;
  localparam int unsigned ECC_GROUPS = Z / 64;
  localparam int unsigned MAX_QUEUED = 2;
  localparam int FIRST_WORD_CYCLES = 5;

  typedef struct {
    int job;
    bit recovery;
    int rslot;
    int plane;
    int words;
    int sent;
    int payload_bits;
    int kb;
    int mb;
    cel_plane_status_e status;
    int data_base;
    int rjob;
    int channel;
    int die;
  } wplane_t;

  typedef struct {
    int wpi;
    int key;
    int words;
    int payload_cols;
    int kb;
    int follow;
    logic [255:0] single;
    logic [255:0] double;
    cel_fb_rd_req_t req;
  } rd_t;

  typedef struct {
    int wpi[SOFT_LANES];
    int key0;
    int planes;
    int words;
    int payload_cols;
    int kb;
    int follow;
    logic [31:0] table_value;
    logic [255:0] single;
    logic [255:0] double;
    logic [255:0] lane_double;
    bit ladder;
    cel_fb_soft_req_t req;
  } soft_t;

  typedef struct {
    int rslot;
    int planes;
    int reported;
    int held;
    int reads_left;
    int wpi[SOFT_LANES];
    bit ladder;
  } rjob_t;

  // what to do once a stream has been read
  localparam int FOLLOW_NONE = -1;
  localparam int FOLLOW_CONSUME = -2;

  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b0;

  logic             [  NUM_CHANNELS-1:0] wr_valid;
  logic             [  NUM_CHANNELS-1:0] wr_ready;
  cel_plane_word_t  [  NUM_CHANNELS-1:0] wr_word;
  cel_fb_target_t   [  NUM_CHANNELS-1:0] wr_target;
  logic             [  NUM_CHANNELS-1:0] done_valid;
  logic             [  NUM_CHANNELS-1:0] done_ready;
  cel_plane_done_t  [  NUM_CHANNELS-1:0] done_word;
  cel_fb_target_t   [  NUM_CHANNELS-1:0] done_target;
  logic                                  bind_valid;
  logic                                  bind_ready;
  cel_fb_bind_t                          bind_report;
  logic                                  plane_valid;
  logic                                  plane_ready;
  cel_fb_done_t                          plane_report;
  logic                                  free_valid;
  logic                                  free_ready;
  logic             [FB_HARD_SLOT_W-1:0] free_slot;
  logic             [     NUM_PLAIN-1:0] rq_valid;
  logic             [     NUM_PLAIN-1:0] rq_ready;
  cel_fb_rd_req_t   [     NUM_PLAIN-1:0] rq;
  logic             [     NUM_PLAIN-1:0] rd_valid;
  logic             [     NUM_PLAIN-1:0] rd_ready;
  cel_fb_word_t     [     NUM_PLAIN-1:0] rd_word;
  logic                                  soft_rq_valid;
  logic                                  soft_rq_ready;
  cel_fb_soft_req_t                      soft_rq;
  logic             [              31:0] llr_table         [NUM_CHANNELS][8];
  logic                                  soft_valid;
  logic                                  soft_ready;
  cel_fb_llr_word_t                      soft_word;
  logic             [    FB_STREAMS-1:0] ecc_corrected;
  logic             [    FB_STREAMS-1:0] ecc_uncorrectable;
  cel_fb_slot_t     [    FB_STREAMS-1:0] ecc_buffer;
  logic             [FB_HARD_COUNT_W-1:0] hard_share;

  cel_frame_buf dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_hard_share       (hard_share),
      .i_wr_valid         (wr_valid),
      .o_wr_ready         (wr_ready),
      .i_wr               (wr_word),
      .i_wr_target        (wr_target),
      .i_done_valid       (done_valid),
      .o_done_ready       (done_ready),
      .i_done             (done_word),
      .i_done_target      (done_target),
      .o_bind_valid       (bind_valid),
      .i_bind_ready       (bind_ready),
      .o_bind             (bind_report),
      .o_plane_valid      (plane_valid),
      .i_plane_ready      (plane_ready),
      .o_plane            (plane_report),
      .i_free_valid       (free_valid),
      .o_free_ready       (free_ready),
      .i_free_slot        (free_slot),
      .i_pc_req_valid     (rq_valid[PLAIN_PC]),
      .o_pc_req_ready     (rq_ready[PLAIN_PC]),
      .i_pc_req           (rq[PLAIN_PC]),
      .o_pc_valid         (rd_valid[PLAIN_PC]),
      .i_pc_ready         (rd_ready[PLAIN_PC]),
      .o_pc               (rd_word[PLAIN_PC]),
      .i_t1_req_valid     (rq_valid[PLAIN_T1+:NUM_T1]),
      .o_t1_req_ready     (rq_ready[PLAIN_T1+:NUM_T1]),
      .i_t1_req           (rq[PLAIN_T1+:NUM_T1]),
      .o_t1_valid         (rd_valid[PLAIN_T1+:NUM_T1]),
      .i_t1_ready         (rd_ready[PLAIN_T1+:NUM_T1]),
      .o_t1               (rd_word[PLAIN_T1+:NUM_T1]),
      .i_check_req_valid  (rq_valid[PLAIN_CHECK]),
      .o_check_req_ready  (rq_ready[PLAIN_CHECK]),
      .i_check_req        (rq[PLAIN_CHECK]),
      .o_check_valid      (rd_valid[PLAIN_CHECK]),
      .i_check_ready      (rd_ready[PLAIN_CHECK]),
      .o_check            (rd_word[PLAIN_CHECK]),
      .i_soft_req_valid   (soft_rq_valid),
      .o_soft_req_ready   (soft_rq_ready),
      .i_soft_req         (soft_rq),
      .i_llr_table        (llr_table),
      .o_soft_valid       (soft_valid),
      .i_soft_ready       (soft_ready),
      .o_soft             (soft_word),
      .o_ecc_corrected    (ecc_corrected),
      .o_ecc_uncorrectable(ecc_uncorrectable),
      .o_ecc_buffer       (ecc_buffer)
  );

  always #5 clk = ~clk;

  always @(posedge clk) cycle++;

  // state shared by the models

  int unsigned         rng;
  int                  cycle;
  int                  errors;
  bit                  stalls;
  bit                  hold_hard;
  bit                  make_jobs;
  int                  jobs_made;
  int                  jobs_target;

  wplane_t             wp                  [             $];
  logic        [Z-1:0] pool                [             $];
  rjob_t               rj                  [             $];
  int                  chan_q              [  NUM_CHANNELS] [$];
  int                  job_free            [             $];
  int                  job_plane           [int];
  int                  job_hslot           [int];
  int                  rslot_busy          [RECOVERY_SLOTS];
  int                  hs_state            [    HARD_SLOTS];
  int                  hs_channel          [    HARD_SLOTS];
  int                  key_wpi             [     FB_PLANES];
  logic        [255:0] key_single          [     FB_PLANES];
  logic        [255:0] key_double          [     FB_PLANES];
  int                  held_hard           [             $];
  int                  held_recovery       [             $];
  int                  free_q              [             $];

  rd_t                 rd_pending          [     NUM_PLAIN] [$];
  rd_t                 rd_expect           [     NUM_PLAIN] [$];
  int                  rd_word_index       [     NUM_PLAIN];
  soft_t               soft_pending        [             $];
  soft_t               soft_expect         [             $];
  int                  soft_word_index;

  // results
  int                  words_checked;
  int                  llr_checked;
  int                  streams_done        [   NUM_PLAIN+1];
  int                  exp_corrected       [    FB_STREAMS];
  int                  exp_uncorrectable   [    FB_STREAMS];
  int                  seen_corrected      [    FB_STREAMS];
  int                  seen_uncorrectable  [    FB_STREAMS];
  int                  singles_injected;
  int                  doubles_injected;
  int                  planes_reported;
  int                  binds_seen;
  int                  max_wait            [       NUM_REQ];
  int                  wait_now            [       NUM_REQ];
  int                  grants              [       NUM_REQ];
  int                  max_active;
  int                  stall_cycles;
  int                  job_kind;
  bit                  measure_on;
  int                  measure_words;
  int                  measure_request;
  int                  measure_first;
  int                  measure_last;
  int                  total_corrected;
  int                  total_uncorrectable;
  int                  turn;
  int                  all_busy_cycles;
  int                  ladder_hits         [  SOFT_LANES+1] [8];
  int                  ladder_streams;
  int                  ladder_plane_reads;
  int                  hard_llr_streams;
  int                  soft_lane_doubles;
  int                  soft_lane_singles;

  function automatic int random(int range);
    rng = rng * 1103515245 + 12345;
    return int'((rng >> 8) % range);
  endfunction

  function automatic bit chance(int percent);
    return random(100) < percent;
  endfunction

  function automatic logic [Z-1:0] random_word();
    logic [Z-1:0] value;
    for (int b = 0; b < Z; b += 16) value[b+:16] = 16'(random(65536));
    return value;
  endfunction

  task automatic fail(string message);
    if (errors < 12) $display("error at cycle %0d: %s", cycle, message);
    errors++;
  endtask

  function automatic int plane_key(bit recovery, int index, int plane);
    return recovery ? HARD_SLOTS + 3 * index + plane : index;
  endfunction

  function automatic int payload_cols_of(int payload_bits);
    return (payload_bits + Z - 1) / Z;
  endfunction

  function automatic int col_label(int word, int payload_cols, int kb);
    return word < payload_cols ? word : kb + word - payload_cols;
  endfunction

  // memory faults, placed by the documented bank mapping

  task automatic flip_bit(int key, int word, int bit_index);
    int position;
    int bank;
    int row;
    position = word + (key % FB_BANKS);
    bank = position % FB_BANKS;
    row = key * ROWS_PER_PLANE + position / FB_BANKS;
    case (bank)
      0: dut.g_bank[0].u_bank.u_ram.g_flops.mem_r[row][bit_index] ^= 1'b1;
      1: dut.g_bank[1].u_bank.u_ram.g_flops.mem_r[row][bit_index] ^= 1'b1;
      2: dut.g_bank[2].u_bank.u_ram.g_flops.mem_r[row][bit_index] ^= 1'b1;
      3: dut.g_bank[3].u_bank.u_ram.g_flops.mem_r[row][bit_index] ^= 1'b1;
      4: dut.g_bank[4].u_bank.u_ram.g_flops.mem_r[row][bit_index] ^= 1'b1;
      5: dut.g_bank[5].u_bank.u_ram.g_flops.mem_r[row][bit_index] ^= 1'b1;
      6: dut.g_bank[6].u_bank.u_ram.g_flops.mem_r[row][bit_index] ^= 1'b1;
      default: dut.g_bank[7].u_bank.u_ram.g_flops.mem_r[row][bit_index] ^= 1'b1;
    endcase
  endtask

  // a single error in data or check bits, or two in one 72-bit group
  task automatic inject(int key, int words);
    int faults;
    faults = random(3);
    for (int f = 0; f < faults; f++) begin
      int word;
      int group;
      word = random(words);
      if (key_single[key][word] || key_double[key][word]) continue;
      // the soft lanes of one slot report together, so one fault per word across its planes
      if (key >= HARD_SLOTS) begin
        int first_key;
        bit taken;
        first_key = key - (key - HARD_SLOTS) % 3;
        taken = 1'b0;
        for (int q = 0; q < 3; q++)
        taken |= key_single[first_key+q][word] | key_double[first_key+q][word];
        if (taken) continue;
      end
      group = random(ECC_GROUPS);
      if (chance(70)) begin
        flip_bit(key, word, chance(80) ? 64 * group + random(64) : Z + 8 * group + random(8));
        key_single[key][word] = 1'b1;
        singles_injected++;
      end else begin
        int first;
        int second;
        first  = random(72);
        second = (first + 1 + random(71)) % 72;
        flip_bit(key, word, first < 64 ? 64 * group + first : Z + 8 * group + first - 64);
        flip_bit(key, word, second < 64 ? 64 * group + second : Z + 8 * group + second - 64);
        key_double[key][word] = 1'b1;
        doubles_injected++;
      end
    end
  endtask

  // jobs

  // planes of one soft read share the layout of the first, and while hard planes are held
  // every plane arrives intact
  function automatic int new_plane(int job, bit recovery, int rslot, int plane, int channel,
                                   int rjob_index, int like);
    wplane_t p;
    int meta;
    p.job = job;
    p.recovery = recovery;
    p.rslot = rslot;
    p.plane = plane;
    p.mb = 8 + random(9);
    p.kb = 131 + random(NB_MAX - 131 - p.mb + 1);
    meta = 8 * random(9) / FRAMES_PER_SECTOR;
    p.payload_bits = 8 * (FRAME_DATA_BYTES + meta + 4);
    p.die = random(DIES_PER_CHANNEL);
    if (like >= 0) begin
      p.mb = wp[like].mb;
      p.kb = wp[like].kb;
      p.payload_bits = wp[like].payload_bits;
      p.die = wp[like].die;
    end
    p.words  = payload_cols_of(p.payload_bits) + p.mb;
    p.status = PLANE_OK;
    if (!hold_hard && chance(4)) p.status = PLANE_READ_ERR;
    if (!hold_hard && chance(2)) begin
      p.status = PLANE_LEN_ERR;
      p.words  = FB_PLANE_WORDS + 3;
    end
    p.sent = p.words;
    if (!hold_hard && chance(2)) begin
      p.status = PLANE_READ_ERR;
      p.sent   = 0;
    end
    if (!hold_hard && chance(3)) begin
      p.status = PLANE_LEN_ERR;
      p.sent   = 1 + random(p.words - 1);
    end
    p.data_base = pool.size();
    for (int w = 0; w < p.sent; w++) pool.push_back(random_word());
    p.rjob = rjob_index;
    p.channel = channel;
    wp.push_back(p);
    return wp.size() - 1;
  endfunction

  // kind: 0 either, 1 hard only, 2 recovery only
  task automatic make_job(int kind, int channel);
    int job;
    if (chan_q[channel].size() >= MAX_QUEUED || job_free.size() == 0) return;
    job = job_free.pop_front();
    if (kind == 2 || kind == 0 && chance(25)) begin
      int rslot;
      rslot = -1;
      for (int r = 0; r < RECOVERY_SLOTS; r++) if (rslot_busy[r] == 0 && rslot < 0) rslot = r;
      if (rslot >= 0) begin
        rjob_t r;
        r.rslot = rslot;
        r.ladder = 1'b0;
        r.planes = 1 + random(3);
        r.reported = 0;
        r.held = 0;
        r.reads_left = 0;
        rslot_busy[rslot] = 1;
        rj.push_back(r);
        for (int p = 0; p < r.planes; p++) begin
          int index;
          index = new_plane(job, 1'b1, rslot, p, channel, rj.size() - 1,
                            (p == 0) ? -1 : rj[rj.size()-1].wpi[0]);
          rj[rj.size()-1].wpi[p] = index;
          chan_q[channel].push_back(index);
        end
        job_plane[job] = -1;
        jobs_made++;
        return;
      end
    end
    if (kind == 2) begin
      job_free.push_back(job);
      return;
    end
    job_plane[job] = new_plane(job, 1'b0, 0, 0, channel, -1, -1);
    chan_q[channel].push_back(job_plane[job]);
    jobs_made++;
  endtask

  // channel writers

  int w_word[NUM_CHANNELS];
  int w_delay[NUM_CHANNELS];
  bit w_word_fire[NUM_CHANNELS];
  bit w_done_fire[NUM_CHANNELS];
  bit w_sending[NUM_CHANNELS];
  bit w_done_due[NUM_CHANNELS];
  int w_current[NUM_CHANNELS];
  int w_stuck[NUM_CHANNELS];
  bit w_cut[NUM_CHANNELS];
  int w_cut_slot[NUM_CHANNELS];
  bit port_bound[NUM_CHANNELS];
  int port_slot[NUM_CHANNELS];

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_writer
    assign port_bound[c] = dut.g_chan[c].u_port.bound_r;
    assign port_slot[c]  = int'(dut.g_chan[c].u_port.hard_slot_r);

    always @(negedge clk) begin
      if (!rst_n) begin
        wr_valid[c]    = 1'b0;
        done_valid[c]  = 1'b0;
        w_word_fire[c] = 1'b0;
        w_done_fire[c] = 1'b0;
        w_sending[c]   = 1'b0;
        w_done_due[c]  = 1'b0;
        w_stuck[c]     = 0;
        w_cut[c]       = 1'b0;
      end else begin
        if (w_word_fire[c]) begin
          wr_valid[c] = 1'b0;
          w_word[c]++;
          if (w_word[c] == wp[w_current[c]].sent) begin
            w_sending[c]  = 1'b0;
            w_done_due[c] = 1'b1;
            w_delay[c]    = 1 + random(4);
          end
        end
        if (w_done_fire[c]) begin
          done_valid[c] = 1'b0;
          w_done_due[c] = 1'b0;
          void'(chan_q[c].pop_front());
        end
        w_word_fire[c] = 1'b0;
        w_done_fire[c] = 1'b0;

        // a channel reset cuts the plane: two queued words still follow, then a skipped done
        if (w_cut[c]) begin
          w_cut[c] = 1'b0;
          w_cut_slot[c] = port_slot[c];
          wp[w_current[c]].status = PLANE_SKIPPED;
          wp[w_current[c]].sent = w_word[c] + 2;
        end

        if (!w_sending[c] && !w_done_due[c] && !done_valid[c] && chan_q[c].size() != 0) begin
          w_current[c] = chan_q[c][0];
          w_word[c] = 0;
          if (wp[w_current[c]].sent == 0) begin
            w_done_due[c] = 1'b1;
            w_delay[c] = random(3);
          end else begin
            w_sending[c] = 1'b1;
          end
        end

        if (w_sending[c] && !wr_valid[c] && (!stalls || chance(60))) begin
          wplane_t p;
          p = wp[w_current[c]];
          wr_valid[c] = 1'b1;
          wr_word[c] = '0;
          wr_word[c].slot = SLOT_W'(p.job);
          wr_word[c].plane = PLANE_W'(p.plane);
          wr_word[c].col = COL_W'(col_label(w_word[c], payload_cols_of(p.payload_bits), p.kb));
          wr_word[c].last = (w_word[c] == p.words - 1);
          wr_word[c].data = pool[p.data_base+w_word[c]];
          wr_target[c].recovery = p.recovery;
          wr_target[c].slot = FB_RECOVERY_SLOT_W'(p.rslot);
        end

        if (w_done_due[c] && !done_valid[c]) begin
          if (w_delay[c] == 0) begin
            wplane_t p;
            p = wp[w_current[c]];
            done_valid[c] = 1'b1;
            done_word[c].slot = SLOT_W'(p.job);
            done_word[c].plane = PLANE_W'(p.plane);
            done_word[c].status = p.status;
            done_target[c].recovery = p.recovery;
            done_target[c].slot = FB_RECOVERY_SLOT_W'(p.rslot);
          end else begin
            w_delay[c]--;
          end
        end

        #1;
        if (wr_valid[c] && wr_ready[c]) w_word_fire[c] = 1'b1;
        if (done_valid[c] && done_ready[c]) begin
          wplane_t p;
          p = wp[w_current[c]];
          w_done_fire[c] = 1'b1;
          // a failed hard plane gives its slot back at once, ahead of its report
          if (!p.recovery && p.status != PLANE_OK && p.sent != 0 && job_hslot.exists(p.job))
            hs_state[job_hslot[p.job]] = 0;
        end
        w_stuck[c] = (wr_valid[c] && !wr_ready[c]) ? w_stuck[c] + 1 : 0;
      end
    end
  end

  // sequencer: reports, slot frees and read dispatch

  task automatic queue_read(int stream, int wpi, int key, bit free_at_end, int follow);
    rd_t r;
    wplane_t p;
    p = wp[wpi];
    r.wpi = wpi;
    r.key = key;
    r.payload_cols = payload_cols_of(p.payload_bits);
    r.words = r.payload_cols + p.mb;
    r.kb = p.kb;
    r.follow = follow;
    r.single = key_single[key];
    r.double = key_double[key];
    r.req = '0;
    r.req.buffer.recovery = p.recovery;
    r.req.buffer.index = FB_SLOT_W'(p.recovery ? p.rslot : key);
    r.req.plane = PLANE_W'(p.plane);
    r.req.payload_bits = 16'(p.payload_bits);
    r.req.kb = COL_W'(p.kb);
    r.req.mb = MB_W'(p.mb);
    r.req.free_at_end = free_at_end;
    rd_pending[stream].push_back(r);
  endtask

  task automatic queue_soft(int wpi[SOFT_LANES], int planes, int hard_slot, bit free_at_end,
                            int follow);
    soft_t   s;
    wplane_t p;
    p = wp[wpi[0]];
    s.wpi = wpi;
    s.planes = planes;
    s.key0 = plane_key(p.recovery, p.recovery ? p.rslot : hard_slot, 0);
    s.payload_cols = payload_cols_of(p.payload_bits);
    s.words = s.payload_cols + p.mb;
    s.kb = p.kb;
    s.follow = follow;
    s.table_value = llr_table[p.channel][p.die];
    s.single = '0;
    s.double = '0;
    for (int q = 0; q < planes; q++) begin
      s.single |= key_single[s.key0+q];
      s.double |= key_double[s.key0+q];
    end
    s.lane_double = s.double & ~key_double[s.key0];
    s.ladder = (follow >= 0) && rj[follow].ladder;
    s.req = '0;
    s.req.buffer.recovery = p.recovery;
    s.req.buffer.index = FB_SLOT_W'(p.recovery ? p.rslot : hard_slot);
    s.req.planes = 2'(planes);
    s.req.payload_bits = 16'(p.payload_bits);
    s.req.kb = COL_W'(p.kb);
    s.req.mb = MB_W'(p.mb);
    s.req.channel = CHAN_W'(p.channel);
    s.req.die = DIE_W'(p.die);
    s.req.free_at_end = free_at_end;
    soft_pending.push_back(s);
  endtask

  // after the precheck read: engine load, checker bypass, tier-2 skip or erased (free only)
  task automatic consume_hard(int wpi, bit in_turn);
    int key;
    int h;
    int choice;
    int engine;
    h   = job_hslot[wp[wpi].job];
    key = plane_key(1'b0, h, 0);
    job_hslot.delete(wp[wpi].job);
    inject(key, payload_cols_of(wp[wpi].payload_bits) + wp[wpi].mb);
    hs_state[h] = 2;
    choice = random(10);
    engine = random(NUM_T1);
    if (in_turn) begin
      choice = (turn < NUM_T1) ? 0 : (turn == NUM_T1) ? 5 : 7;
      engine = turn % NUM_T1;
      turn   = (turn + 1) % (NUM_T1 + 2);
    end
    if (choice < 5) begin
      queue_read(PLAIN_T1 + engine, wpi, key, 1'b1, FOLLOW_NONE);
    end else if (choice < 7) begin
      queue_read(PLAIN_CHECK, wpi, key, 1'b1, FOLLOW_NONE);
    end else if (choice < 9) begin
      int lanes[SOFT_LANES];
      lanes = '{wpi, wpi, wpi};
      queue_soft(lanes, 1, h, 1'b1, FOLLOW_NONE);
    end else begin
      free_q.push_back(h);
    end
    job_free.push_back(wp[wpi].job);
  endtask

  task automatic recovery_reads(int index);
    rjob_t r;
    int key0;
    r = rj[index];
    key0 = plane_key(1'b1, r.rslot, 0);
    if (r.ladder) begin
      ladder_faults(key0);
      rj[index].reads_left = 2 * SOFT_LANES;
      for (int q = 1; q <= SOFT_LANES; q++) queue_soft(r.wpi, q, 0, 1'b0, index);
      for (int q = 0; q < SOFT_LANES; q++) begin
        queue_read(q == 0 ? PLAIN_CHECK : PLAIN_T1 + random(NUM_T1), r.wpi[q], key0 + q, 1'b0,
                   index);
      end
      return;
    end
    for (int q = 0; q < r.planes; q++) begin
      inject(key0 + q, payload_cols_of(wp[r.wpi[0]].payload_bits) + wp[r.wpi[0]].mb);
    end
    rj[index].reads_left = 2;
    queue_soft(r.wpi, r.planes, 0, 1'b0, index);
    queue_read(chance(50) ? PLAIN_T1 + random(NUM_T1) : PLAIN_CHECK, r.wpi[0], key0, 1'b0, index);
  endtask

  // a single error on plane 1 and a double on plane 2, which only the soft lanes read together
  task automatic ladder_faults(int key0);
    flip_bit(key0 + 1, 7, 3);
    key_single[key0+1][7] = 1'b1;
    flip_bit(key0 + 2, 5, 64 * (ECC_GROUPS - 1) + 9);
    flip_bit(key0 + 2, 5, Z + 8 * (ECC_GROUPS - 1) + 2);
    key_double[key0+2][5] = 1'b1;
    singles_injected++;
    doubles_injected++;
  endtask

  // Three planes on one recovery slot whose lanes cycle through every table index, so the soft
  // planes disagree with the hard plane on half of the lanes.
  task automatic make_ladder_job(int channel);
    int job;
    int rslot;
    rjob_t r;
    job = job_free.pop_front();
    rslot = RECOVERY_SLOTS - 1;
    r.rslot = rslot;
    r.ladder = 1'b1;
    r.planes = SOFT_LANES;
    r.reported = 0;
    r.held = 0;
    r.reads_left = 0;
    rslot_busy[rslot] = 1;
    rj.push_back(r);
    for (int p = 0; p < SOFT_LANES; p++) begin
      int index;
      index = new_plane(job, 1'b1, rslot, p, channel, rj.size() - 1,
                        (p == 0) ? -1 : rj[rj.size()-1].wpi[0]);
      wp[index].status = PLANE_OK;
      wp[index].words = payload_cols_of(wp[index].payload_bits) + wp[index].mb;
      wp[index].sent = wp[index].words;
      wp[index].data_base = pool.size();
      for (int w = 0; w < wp[index].words; w++) begin
        logic [Z-1:0] value;
        for (int lane = 0; lane < Z; lane++) value[lane] = 1'(((lane + w) % 8) >> p);
        pool.push_back(value);
      end
      rj[rj.size()-1].wpi[p] = index;
      chan_q[channel].push_back(index);
    end
    job_plane[job] = -1;
    jobs_made++;
  endtask

  task automatic stream_finished(int follow, int wpi);
    if (follow == FOLLOW_CONSUME) begin
      if (hold_hard) held_hard.push_back(wpi);
      else consume_hard(wpi, 1'b0);
    end else if (follow >= 0) begin
      rj[follow].reads_left--;
      if (rj[follow].reads_left == 0) begin
        rslot_busy[rj[follow].rslot] = 0;
        job_free.push_back(wp[rj[follow].wpi[0]].job);
      end
    end
  endtask

  task automatic take_plane_report(cel_fb_done_t report);
    int wpi;
    wplane_t p;
    planes_reported++;
    if (!job_plane.exists(int'(report.slot))) begin
      fail($sformatf("plane report for unknown job %0d", report.slot));
      return;
    end
    if (job_plane[int'(report.slot)] >= 0) begin
      wpi = job_plane[int'(report.slot)];
    end else begin
      wpi = -1;
      foreach (rj[i]) begin
        if (rslot_busy[rj[i].rslot] != 0 && wp[rj[i].wpi[0]].job == int'(report.slot) &&
            rj[i].reported < rj[i].planes && 32'(report.plane) == rj[i].reported) begin
          wpi = rj[i].wpi[rj[i].reported];
        end
      end
      if (wpi < 0) begin
        fail($sformatf(
             "recovery report for job %0d plane %0d out of order", report.slot, report.plane));
        return;
      end
    end
    p = wp[wpi];
    if (report.status != p.status || 32'(report.plane) != p.plane ||
        report.buffer.recovery != p.recovery)
      fail($sformatf(
           "job %0d: report status %0d plane %0d, expected %0d %0d",
           p.job,
           report.status,
           report.plane,
           p.status,
           p.plane
           ));
    if (report.held != (p.status == PLANE_OK))
      fail($sformatf("job %0d: held %0b with status %0d", p.job, report.held, p.status));

    if (!p.recovery) begin
      if (p.sent != 0 && !job_hslot.exists(p.job)) begin
        fail($sformatf("job %0d: plane reported before its binding", p.job));
        return;
      end
      if (p.sent != 0 && int'(report.buffer.index) != job_hslot[p.job])
        fail($sformatf(
             "job %0d: reported slot %0d, bound %0d", p.job, report.buffer.index, job_hslot[p.job]
             ));
      if (report.held) begin
        int key;
        key = plane_key(1'b0, job_hslot[p.job], 0);
        key_wpi[key] = wpi;
        key_single[key] = '0;
        key_double[key] = '0;
        queue_read(PLAIN_PC, wpi, key, 1'b0, FOLLOW_CONSUME);
      end else begin
        if (job_hslot.exists(p.job)) job_hslot.delete(p.job);
        job_free.push_back(p.job);
      end
    end else begin
      int index;
      int key;
      index = p.rjob;
      key   = plane_key(1'b1, p.rslot, p.plane);
      if (int'(report.buffer.index) != p.rslot) fail("recovery report names another slot");
      key_wpi[key] = wpi;
      key_single[key] = '0;
      key_double[key] = '0;
      rj[index].reported++;
      if (report.held) rj[index].held++;
      if (rj[index].reported == rj[index].planes) begin
        if (rj[index].held == rj[index].planes) begin
          if (hold_hard) held_recovery.push_back(index);
          else recovery_reads(index);
        end else begin
          rslot_busy[rj[index].rslot] = 0;
          job_free.push_back(p.job);
        end
      end
    end
  endtask

  bit bind_fire;
  bit plane_fire;
  bit free_fire;

  always @(negedge clk) begin
    if (!rst_n) begin
      bind_ready  = 1'b0;
      plane_ready = 1'b0;
      free_valid  = 1'b0;
      bind_fire   = 1'b0;
      plane_fire  = 1'b0;
      free_fire   = 1'b0;
    end else begin
      if (free_fire) free_valid = 1'b0;
      free_fire  = 1'b0;
      bind_fire  = 1'b0;
      plane_fire = 1'b0;

      if (make_jobs && jobs_made < jobs_target && chance(30))
        make_job(job_kind, random(NUM_CHANNELS));
      if (!hold_hard && held_hard.size() != 0) consume_hard(held_hard.pop_front(), 1'b1);
      if (!hold_hard && held_recovery.size() != 0) recovery_reads(held_recovery.pop_front());

      bind_ready  = !stalls || chance(70);
      plane_ready = !stalls || chance(70);
      if (!free_valid && free_q.size() != 0) begin
        free_valid = 1'b1;
        free_slot  = FB_HARD_SLOT_W'(free_q.pop_front());
      end

      #1;
      if (bind_valid && bind_ready) begin
        int h;
        h = int'(bind_report.hard_slot);
        binds_seen++;
        if (hs_state[h] == 1) fail($sformatf("hard slot %0d bound twice", h));
        if (!job_plane.exists(int'(bind_report.slot)) || job_plane[int'(bind_report.slot)] < 0) begin
          fail($sformatf("binding for job %0d, which has no hard plane", bind_report.slot));
        end else begin
          // slots still bound before this binding, never more than the share
          hs_channel[h] = wp[job_plane[int'(bind_report.slot)]].channel;
          if (count_bound_of(hs_channel[h]) >= int'(hard_share))
            fail($sformatf("channel %0d bound slot %0d with %0d bound, share %0d", hs_channel[h], h,
                           count_bound_of(hs_channel[h]), hard_share));
        end
        hs_state[h] = 1;
        job_hslot[int'(bind_report.slot)] = h;
      end
      if (plane_valid && plane_ready) take_plane_report(plane_report);
      if (free_valid && free_ready) free_fire = 1'b1;
    end
  end

  // plane streams: precheck, checker and engine loads

  for (genvar s = 0; s < NUM_PLAIN; s++) begin : g_reader
    localparam int unsigned STREAM = (s == PLAIN_PC) ? FB_STREAM_PC :
        (s == PLAIN_CHECK) ? FB_STREAM_CHECK : FB_STREAM_T1 + s - PLAIN_T1;
    bit req_fire;
    bit word_fire;

    always @(negedge clk) begin
      if (!rst_n) begin
        rq_valid[s] = 1'b0;
        rd_ready[s] = 1'b0;
        req_fire = 1'b0;
        word_fire = 1'b0;
      end else begin
        if (req_fire) rq_valid[s] = 1'b0;
        req_fire  = 1'b0;
        word_fire = 1'b0;
        if (!rq_valid[s] && rd_pending[s].size() != 0) begin
          rq_valid[s] = 1'b1;
          rq[s] = rd_pending[s][0].req;
        end
        rd_ready[s] = !stalls || chance(65);

        #1;
        if (rq_valid[s] && rq_ready[s]) begin
          req_fire = 1'b1;
          rd_expect[s].push_back(rd_pending[s].pop_front());
          if (s == PLAIN_PC && measure_on && measure_request < 0) measure_request = cycle;
        end
        if (ecc_corrected[STREAM]) seen_corrected[STREAM]++;
        if (ecc_uncorrectable[STREAM]) seen_uncorrectable[STREAM]++;
        if (ecc_corrected[STREAM] || ecc_uncorrectable[STREAM]) begin
          bit known = 0;
          foreach (rd_expect[s][k]) if (rd_expect[s][k].req.buffer == ecc_buffer[STREAM]) known = 1;
          if (!known) fail($sformatf("stream %0d: ecc event names slot %0d, no stream of it is read",
                                     s, ecc_buffer[STREAM].index));
        end
        if (rd_valid[s] && rd_ready[s]) begin
          if (rd_expect[s].size() == 0) begin
            fail($sformatf("stream %0d: word without a request", s));
          end else begin
            rd_t r;
            int w;
            logic [Z-1:0] data;
            r = rd_expect[s][0];
            w = rd_word_index[s];
            data = pool[wp[r.wpi].data_base+w];
            words_checked++;
            if (s == PLAIN_PC && measure_on) begin
              if (measure_words == 0) measure_first = cycle;
              measure_last = cycle;
              measure_words++;
            end
            if (r.single[w]) exp_corrected[STREAM]++;
            if (r.double[w]) exp_uncorrectable[STREAM]++;
            if (rd_word[s].ecc_fail != r.double[w])
              fail($sformatf("stream %0d word %0d: ecc_fail %0b", s, w, rd_word[s].ecc_fail));
            if (!r.double[w] && rd_word[s].data != data)
              fail($sformatf("stream %0d job %0d word %0d: data differs", s, wp[r.wpi].job, w));
            if (int'(rd_word[s].col) != col_label(
                    w, r.payload_cols, r.kb
                ) || rd_word[s].last != (w == r.words - 1))
              fail($sformatf(
                   "stream %0d word %0d: col %0d last %0b", s, w, rd_word[s].col, rd_word[s].last));
            rd_word_index[s]++;
            if (rd_word_index[s] == r.words) begin
              rd_word_index[s] = 0;
              void'(rd_expect[s].pop_front());
              streams_done[s]++;
              stream_finished(r.follow, r.wpi);
            end
          end
        end
      end
    end
  end

  // soft stream against a model of the table lookup

  bit soft_req_fire;

  always @(negedge clk) begin
    if (!rst_n) begin
      soft_rq_valid = 1'b0;
      soft_ready = 1'b0;
      soft_req_fire = 1'b0;
    end else begin
      if (soft_req_fire) soft_rq_valid = 1'b0;
      soft_req_fire = 1'b0;
      if (!soft_rq_valid && soft_pending.size() != 0) begin
        soft_rq_valid = 1'b1;
        soft_rq = soft_pending[0].req;
      end
      soft_ready = !stalls || chance(65);

      #1;
      if (soft_rq_valid && soft_rq_ready) begin
        soft_req_fire = 1'b1;
        soft_expect.push_back(soft_pending.pop_front());
      end
      if (ecc_corrected[FB_STREAM_SOFT]) seen_corrected[FB_STREAM_SOFT]++;
      if (ecc_uncorrectable[FB_STREAM_SOFT]) seen_uncorrectable[FB_STREAM_SOFT]++;
      if (soft_valid && soft_ready) begin
        if (soft_expect.size() == 0) begin
          fail("soft word without a request");
        end else begin
          soft_t s;
          int w;
          bit bad;
          s = soft_expect[0];
          w = soft_word_index;
          if (s.single[w]) exp_corrected[FB_STREAM_SOFT]++;
          if (s.double[w]) exp_uncorrectable[FB_STREAM_SOFT]++;
          if (soft_word.ecc_fail != s.double[w]) fail("soft word: wrong ecc_fail");
          if (s.lane_double[w] && soft_word.ecc_fail) soft_lane_doubles++;
          if (s.ladder && s.planes > 1 && s.single[w]) soft_lane_singles++;
          if (int'(soft_word.col) != col_label(
                  w, s.payload_cols, s.kb
              ) || soft_word.last != (w == s.words - 1))
            fail("soft word: wrong column or last");
          bad = 1'b0;
          if (!s.double[w]) begin
            for (int lane = 0; lane < Z; lane++) begin
              int index;
              index = 0;
              for (int p = 0; p < s.planes; p++)
              index |= int'(pool[wp[s.wpi[p]].data_base+w][lane]) << p;
              if (soft_word.llr[lane] != s.table_value[4*index+:4]) bad = 1'b1;
              if (s.ladder) ladder_hits[s.planes][index]++;
            end
            llr_checked++;
          end
          if (bad) fail($sformatf("soft word %0d: llr differs from the table lookup", w));
          soft_word_index++;
          if (soft_word_index == s.words) begin
            soft_word_index = 0;
            if (s.ladder) ladder_streams++;
            if (!s.req.buffer.recovery) hard_llr_streams++;
            void'(soft_expect.pop_front());
            streams_done[NUM_PLAIN]++;
            stream_finished(s.follow, s.wpi[0]);
          end
        end
      end
    end
  end

  // bank access monitor: no requester waits more than NUM_REQ - 1 cycles

  always @(posedge clk) begin
    if (rst_n) begin
      int active;
      active = 0;
      for (int r = 0; r < NUM_REQ; r++) begin
        if (dut.req_valid[r]) active++;
        if (dut.req_grant[r]) grants[r]++;
        if (dut.req_valid[r] && !dut.req_grant[r]) begin
          wait_now[r]++;
          if (wait_now[r] > max_wait[r]) max_wait[r] = wait_now[r];
          if (wait_now[r] > NUM_REQ - 1)
            fail($sformatf("requester %0d waited %0d cycles for its bank", r, wait_now[r]));
        end else begin
          wait_now[r] = 0;
        end
      end
      if (active > max_active) max_active = active;
      begin
        bit all_busy;
        all_busy = (soft_expect.size() != 0);
        for (int c = 0; c < NUM_CHANNELS; c++) all_busy &= w_sending[c];
        for (int st = 0; st < NUM_PLAIN; st++) all_busy &= (rd_expect[st].size() != 0);
        if (all_busy) all_busy_cycles++;
      end
    end else begin
      for (int r = 0; r < NUM_REQ; r++) wait_now[r] = 0;
    end
  end


  task automatic clear_models();
    for (int c = 0; c < NUM_CHANNELS; c++) chan_q[c].delete();
    for (int s = 0; s < NUM_PLAIN; s++) begin
      rd_pending[s].delete();
      rd_expect[s].delete();
      rd_word_index[s] = 0;
    end
    soft_pending.delete();
    soft_expect.delete();
    soft_word_index = 0;
    held_hard.delete();
    held_recovery.delete();
    free_q.delete();
    rj.delete();
    job_plane.delete();
    job_hslot.delete();
    job_free.delete();
    for (int j = 0; j < JOB_SLOTS; j++) job_free.push_back(j);
    for (int r = 0; r < RECOVERY_SLOTS; r++) rslot_busy[r] = 0;
    for (int h = 0; h < HARD_SLOTS; h++) hs_state[h] = 0;
    for (int k = 0; k < FB_PLANES; k++) begin
      key_single[k] = '0;
      key_double[k] = '0;
    end
  endtask

  function automatic bit models_idle();
    bit idle;
    idle = (held_hard.size() == 0) && (held_recovery.size() == 0) && (soft_pending.size() == 0) &&
        (soft_expect.size() == 0);
    for (int c = 0; c < NUM_CHANNELS; c++) idle &= (chan_q[c].size() == 0);
    for (int s = 0; s < NUM_PLAIN; s++) idle &= (rd_pending[s].size() + rd_expect[s].size() == 0);
    return idle && !plane_valid && !bind_valid && (free_q.size() == 0) && !free_valid;
  endfunction

  function automatic bit reads_idle();
    bit idle;
    idle = (soft_pending.size() == 0) && (soft_expect.size() == 0);
    for (int s = 0; s < NUM_PLAIN; s++) idle &= (rd_pending[s].size() + rd_expect[s].size() == 0);
    return idle;
  endfunction

  task automatic run_jobs(int count, int limit);
    int start;
    jobs_target = jobs_made + count;
    make_jobs = 1'b1;
    start = cycle;
    while ((jobs_made < jobs_target || !models_idle()) && cycle - start < limit) @(negedge clk);
    make_jobs = 1'b0;
    if (!models_idle()) fail($sformatf("traffic did not drain within %0d cycles", limit));
  endtask

  // event counts must match once traffic has drained
  task automatic check_ecc_counts();
    for (int s = 0; s < FB_STREAMS; s++) begin
      if (seen_corrected[s] != exp_corrected[s] || seen_uncorrectable[s] != exp_uncorrectable[s])
        fail($sformatf(
             "stream %0d: corrected %0d/%0d, uncorrectable %0d/%0d seen/expected",
             s,
             seen_corrected[s],
             exp_corrected[s],
             seen_uncorrectable[s],
             exp_uncorrectable[s]
             ));
      total_corrected += seen_corrected[s];
      total_uncorrectable += seen_uncorrectable[s];
      seen_corrected[s] = 0;
      exp_corrected[s] = 0;
      seen_uncorrectable[s] = 0;
      exp_uncorrectable[s] = 0;
    end
  endtask

  function automatic int count_bound();
    int n;
    n = 0;
    for (int h = 0; h < HARD_SLOTS; h++) if (hs_state[h] == 1) n++;
    return n;
  endfunction

  function automatic int count_bound_of(int channel);
    int n;
    n = 0;
    for (int h = 0; h < HARD_SLOTS; h++) if (hs_state[h] == 1 && hs_channel[h] == channel) n++;
    return n;
  endfunction

  initial begin
    int start;
    int stuck_channel;
    if (!$value$plusargs("seed=%d", rng)) rng = 12345;
    cycle = 0;
    errors = 0;
    stalls = 1'b1;
    hold_hard = 1'b0;
    hard_share = FB_HARD_COUNT_W'(HARD_SLOTS);
    make_jobs = 1'b0;
    jobs_made = 0;
    jobs_target = 0;
    wr_valid = '0;
    wr_word = '0;
    wr_target = '0;
    done_valid = '0;
    done_word = '0;
    done_target = '0;
    free_valid = 1'b0;
    free_slot = '0;
    rq_valid = '0;
    rq = '0;
    rd_ready = '0;
    soft_rq_valid = 1'b0;
    soft_rq = '0;
    soft_ready = 1'b0;
    bind_ready = 1'b0;
    plane_ready = 1'b0;
    measure_on = 1'b0;
    job_kind = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      w_cut[c] = 1'b0;
      for (int d = 0; d < 8; d++) llr_table[c][d] = {16'(random(65536)), 16'(random(65536))};
    end
    clear_models();

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // all writers and readers at once, random stalls everywhere
    run_jobs(NUM_CHANNELS * 40, 200000);
    $display("random traffic: %0d planes reported, %0d words and %0d soft columns checked",
             planes_reported, words_checked, llr_checked);

    // recovery slot read as one, two and three soft planes through a table with every entry
    // distinct and saturated values, with a single error on plane 1 and a double on plane 2
    begin
      int die;
      make_ladder_job(0);
      die = wp[rj[rj.size()-1].wpi[0]].die;
      llr_table[0][die] = 32'h80F1_D397;
      run_jobs(0, 100000);
      for (int q = 1; q <= SOFT_LANES; q++) begin
        for (int i = 0; i < (1 << q); i++) begin
          if (ladder_hits[q][i] == 0)
            fail($sformatf("%0d soft planes: entry %0d never read", q, i));
        end
        for (int i = 1 << q; i < 8; i++) begin
          if (ladder_hits[q][i] != 0) fail($sformatf("%0d soft planes: entry %0d read", q, i));
        end
      end
      if (ladder_streams != SOFT_LANES) fail($sformatf("%0d ladder soft streams", ladder_streams));
      if (soft_lane_doubles == 0) fail("no double error on a soft lane seen as ecc_fail");
      if (soft_lane_singles == 0) fail("no single error on a soft lane corrected");
      $display("ladder slot: %0d soft streams, every table entry read, %0d lane double errors",
               ladder_streams, soft_lane_doubles);
    end


    // every hard-read slot held: the next hard plane waits with ready low, then resumes
    hold_hard = 1'b1;
    stalls = 1'b0;
    jobs_target = jobs_made + 4 * HARD_SLOTS;
    make_jobs = 1'b1;
    stuck_channel = -1;
    start = cycle;
    while (stuck_channel < 0 && cycle - start < 50000) begin
      @(negedge clk);
      for (int c = 0; c < NUM_CHANNELS; c++)
      if (w_stuck[c] > int'(NUM_REQ) && !wr_target[c].recovery) stuck_channel = c;
    end
    make_jobs = 1'b0;
    if (count_bound() != HARD_SLOTS || stuck_channel < 0) begin
      fail($sformatf("slots full: %0d bound, no channel waiting", count_bound()));
    end else begin
      repeat (200) @(negedge clk);
      if (w_stuck[stuck_channel] < 200) fail("a hard plane went ahead with every slot bound");
      stall_cycles = w_stuck[stuck_channel];

      // release every held plane at once, with the writers kept busy
      stalls = 1'b1;
      hold_hard = 1'b0;
      jobs_target = jobs_made + 8 * NUM_CHANNELS;
      make_jobs = 1'b1;
      start = cycle;
      while (w_stuck[stuck_channel] != 0 && cycle - start < 2000) @(negedge clk);
      if (w_stuck[stuck_channel] != 0) fail("the waiting plane did not resume");
    end
    run_jobs(NUM_CHANNELS * 4, 100000);
    $display("slots full: channel %0d held for %0d cycles, then resumed", stuck_channel,
             stall_cycles);

    // a channel at its share waits while slots are free, and another channel still binds
    begin
      int share;
      int other;
      int random_share;
      share = HARD_SLOTS / 2 - 1;
      other = NUM_CHANNELS - 1;
      hard_share = FB_HARD_COUNT_W'(share);
      hold_hard = 1'b1;
      stalls = 1'b0;
      start = cycle;
      while (!(count_bound_of(0) == share && w_stuck[0] > 200) && cycle - start < 50000) begin
        @(negedge clk);
        make_job(1, 0);
      end
      if (count_bound_of(0) != share || w_stuck[0] <= 200 || count_bound() != share)
        fail($sformatf("share %0d: channel 0 holds %0d of %0d bound slots, waiting %0d cycles",
                       share, count_bound_of(0), count_bound(), w_stuck[0]));
      start = cycle;
      while (!(count_bound_of(other) == share && w_stuck[other] > 200) && cycle - start < 50000)
      begin
        @(negedge clk);
        make_job(1, other);
      end
      if (count_bound_of(other) != share || count_bound_of(0) != share)
        fail($sformatf("share %0d: channel %0d holds %0d slots beside %0d of channel 0", share,
                       other, count_bound_of(other), count_bound_of(0)));
      $display("share %0d: channels 0 and %0d each held %0d slots and waited with %0d free", share,
               other, share, HARD_SLOTS - count_bound());

      // released, then random traffic under a random share
      hold_hard = 1'b0;
      stalls = 1'b1;
      run_jobs(0, 100000);
      random_share = 1 + random(HARD_SLOTS);
      hard_share = FB_HARD_COUNT_W'(random_share);
      run_jobs(NUM_CHANNELS * 10, 200000);
      hard_share = FB_HARD_COUNT_W'(HARD_SLOTS);
      $display("share %0d: random traffic drained", random_share);
    end

    // every writer and every read stream at once: recovery writes on all channels while held
    // hard planes are read again on every stream
    begin
      int busy_before;
      hold_hard = 1'b1;
      stalls = 1'b0;
      job_kind = 1;
      jobs_target = jobs_made + 2;
      make_jobs = 1'b1;
      start = cycle;
      while (held_hard.size() < 2 && cycle - start < 20000) @(negedge clk);
      make_jobs = 1'b0;
      job_kind = 0;
      busy_before = all_busy_cycles;
      stalls = 1'b1;
      for (int c = 0; c < NUM_CHANNELS; c++) make_job(2, c);
      for (int k = 0; k < 2; k++) begin
        for (int st = 0; st < NUM_PLAIN; st++) begin
          int wpi;
          wpi = held_hard[random(held_hard.size())];
          queue_read(st, wpi, plane_key(1'b0, job_hslot[wp[wpi].job], 0), 1'b0, FOLLOW_NONE);
        end
        begin
          int wpi;
          int lanes[SOFT_LANES];
          wpi   = held_hard[random(held_hard.size())];
          lanes = '{wpi, wpi, wpi};
          queue_soft(lanes, 1, job_hslot[wp[wpi].job], 1'b0, FOLLOW_NONE);
        end
      end
      // every read of the held planes ends before they are released and faults go in
      start = cycle;
      while (cycle - start < 20000 && !reads_idle()) @(negedge clk);
      $display("all at once: every writer and every read stream busy in %0d cycles",
               all_busy_cycles - busy_before);
      if (all_busy_cycles - busy_before < 100)
        fail("writers and readers were seldom all busy at once");
      hold_hard = 1'b0;
      run_jobs(0, 100000);
    end

    // a hard plane cut by a channel reset gives its slot back at its done
    begin
      int reset_channel;
      reset_channel = -1;
      jobs_target = jobs_made + 8;
      make_jobs = 1'b1;
      start = cycle;
      while (reset_channel < 0 && cycle - start < 20000) begin
        @(negedge clk);
        #2;
        for (int c = 0; c < NUM_CHANNELS; c++)
        if (reset_channel < 0 && w_sending[c] && w_word[c] > 20 &&
              w_word[c] < wp[w_current[c]].words - 8 && !wp[w_current[c]].recovery &&
              port_bound[c])
          reset_channel = c;
      end
      make_jobs = 1'b0;
      if (reset_channel < 0) begin
        fail("no hard plane in flight for the channel reset");
      end else begin
        int h;
        w_cut[reset_channel] = 1'b1;
        @(negedge clk);
        #2;
        h = w_cut_slot[reset_channel];
        start = cycle;
        while (!w_done_fire[reset_channel] && cycle - start < 1000) begin
          @(negedge clk);
          #2;
          if (!w_done_fire[reset_channel] && dut.free_map[h])
            fail($sformatf("slot %0d freed before the done of its cut plane", h));
        end
        @(negedge clk);
        #2;
        if (!dut.free_map[h]) fail($sformatf("slot %0d not freed by the skipped done", h));
        run_jobs(0, 100000);
        $display("cut plane: channel %0d gave back slot %0d", reset_channel, h);
      end
    end

    check_ecc_counts();

    // block reset in mid-traffic, then a write in the first cycle after it
    jobs_target = jobs_made + 1000;
    make_jobs   = 1'b1;
    repeat (700) @(negedge clk);
    rst_n = 1'b0;
    make_jobs = 1'b0;
    repeat (3) @(negedge clk);
    clear_models();
    for (int st = 0; st < FB_STREAMS; st++) begin
      seen_corrected[st] = 0;
      exp_corrected[st] = 0;
      seen_uncorrectable[st] = 0;
      exp_uncorrectable[st] = 0;
    end
    @(negedge clk);
    #2;
    begin
      int job;
      int index;
      rjob_t r;
      job = job_free.pop_front();
      r.rslot = 0;
      r.ladder = 1'b0;
      r.planes = 1;
      r.reported = 0;
      r.held = 0;
      r.reads_left = 0;
      rslot_busy[0] = 1;
      rj.push_back(r);
      index = new_plane(job, 1'b1, 0, 0, 0, rj.size() - 1, -1);
      wp[index].status = PLANE_OK;
      if (wp[index].sent != wp[index].words || wp[index].words > FB_PLANE_WORDS) begin
        wp[index].words = payload_cols_of(wp[index].payload_bits) + wp[index].mb;
        wp[index].sent  = wp[index].words;
        for (int w = 0; w < wp[index].words; w++) pool.push_back(random_word());
        wp[index].data_base = pool.size() - wp[index].words;
      end
      rj[0].wpi[0]   = index;
      job_plane[job] = -1;
      chan_q[0].push_back(index);
      rst_n = 1'b1;
      w_current[0] = index;
      w_word[0] = 0;
      w_sending[0] = 1'b1;
      wr_valid[0] = 1'b1;
      wr_word[0] = '0;
      wr_word[0].slot = SLOT_W'(job);
      wr_word[0].data = pool[wp[index].data_base];
      wr_target[0].recovery = 1'b1;
      wr_target[0].slot = '0;
      #1;
      if (wr_ready[0]) w_word_fire[0] = 1'b1;
      else fail("write refused in the first cycle after reset");
    end
    jobs_made = 0;
    run_jobs(NUM_CHANNELS * 10, 100000);
    $display("reset in mid-traffic: traffic resumed, %0d planes reported in all", planes_reported);

    // precheck streams back to back at one word a cycle
    begin
      int batch[$];
      int expect_words;
      hold_hard = 1'b1;
      stalls = 1'b0;
      jobs_target = jobs_made + 4 * NUM_CHANNELS;
      make_jobs = 1'b1;
      start = cycle;
      while (held_hard.size() < 3 && cycle - start < 20000) @(negedge clk);
      make_jobs = 1'b0;
      start = cycle;
      while (cycle - start < 20000 && (rd_pending[PLAIN_PC].size() != 0 ||
             rd_expect[PLAIN_PC].size() != 0 || chan_q[0].size() + chan_q[1].size() != 0))
      @(negedge clk);
      repeat (20) @(negedge clk);
      expect_words = 0;
      measure_words = 0;
      measure_request = -1;
      measure_on = 1'b1;
      for (int i = 0; i < 3 && i < held_hard.size(); i++) begin
        int wpi;
        wpi = held_hard[i];
        expect_words += payload_cols_of(wp[wpi].payload_bits) + wp[wpi].mb;
        queue_read(PLAIN_PC, wpi, plane_key(1'b0, job_hslot[wp[wpi].job], 0), 1'b0, FOLLOW_NONE);
      end
      start = cycle;
      while (measure_words < expect_words && cycle - start < 5000) @(negedge clk);
      measure_on = 1'b0;
      $display("back to back: %0d precheck words in %0d cycles", measure_words,
               measure_last - measure_first + 1);
      if (expect_words == 0 || measure_words != expect_words ||
          measure_last - measure_first + 1 != expect_words)
        fail("precheck streams were not read back to back at one word a cycle");
      $display("first precheck word %0d cycles after its request", measure_first - measure_request);
      if (measure_request < 0 || measure_first - measure_request != FIRST_WORD_CYCLES)
        fail($sformatf("first precheck word %0d cycles after its request, not %0d",
                       measure_first - measure_request, FIRST_WORD_CYCLES));
      hold_hard = 1'b0;
      stalls = 1'b1;
      run_jobs(0, 100000);
    end

    // final checks
    check_ecc_counts();
    $display("ecc events: %0d corrected and %0d uncorrectable words, all as expected",
             total_corrected, total_uncorrectable);
    for (int s = 0; s <= NUM_PLAIN; s++)
    if (streams_done[s] == 0) fail($sformatf("read stream %0d never ran", s));
    for (int r = 0; r < NUM_REQ; r++)
    if (grants[r] == 0) fail($sformatf("requester %0d never granted", r));
    if (singles_injected < 20 || doubles_injected < 5)
      fail($sformatf(
           "only %0d single and %0d double errors injected", singles_injected, doubles_injected));
    if (llr_checked < 100) fail("too few soft columns checked");
    if (hard_llr_streams == 0) fail("no hard-read slot read as hard llrs");
    begin
      int worst;
      worst = 0;
      for (int r = 0; r < NUM_REQ; r++) if (max_wait[r] > worst) worst = max_wait[r];
      $display("bank waits: worst %0d cycles (bound %0d), up to %0d requesters at once", worst,
               NUM_REQ - 1, max_active);
      if (worst < 2) fail("no bank contention was exercised");
    end
    $display("ecc: %0d single and %0d double errors injected", singles_injected, doubles_injected);
    if (errors != 0) begin
      $display("FAIL: frame_buf: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS: frame_buf (%0d words, %0d soft columns)", words_checked, llr_checked);
    $finish;
  end

endmodule
