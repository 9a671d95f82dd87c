localparam logic [15:0] REG_LOG_STATUS = 16'h700;
localparam logic [15:0] REG_LOG_DROPPED = 16'h704;
localparam logic [15:0] REG_LOG_CTRL = 16'h708;
localparam logic [15:0] REG_REFRESH = 16'h70C;
localparam logic [15:0] REG_HIST_CLEAR = 16'h710;
localparam logic [15:0] REG_LOG_HEAD0 = 16'h720;
localparam logic [15:0] REG_LOG_HEAD1 = 16'h724;
localparam logic [15:0] REG_LOG_HEAD2 = 16'h728;
localparam logic [15:0] REG_RUNG_COUNT = 16'h740;
localparam logic [15:0] REG_HIST_CORRECTED = 16'h800;
localparam logic [15:0] REG_REFRESH_COUNT = 16'h880;
localparam int LOG_DEPTH = 32;
localparam int RUNG_COUNTS = 18;
localparam int HIST_BINS = 16;
localparam int IRQ_LOG_NOT_EMPTY = 8;
localparam int IRQ_LOG_OVERFLOW = 9;

// log entry kinds and the frame-buffer read streams of the interface chapter
localparam int LOG_MISCORRECTION = 1;
localparam int LOG_UNCORRECTABLE = 2;
localparam int LOG_ECC_CORRECTED = 3;
localparam int LOG_ECC_UNCORRECTABLE = 4;
localparam int LOG_READ_ERROR = 5;
localparam int LOG_BUS_ERROR = 6;
localparam int LOG_TIMEOUT = 7;
localparam int LOG_ABORTED = 8;
localparam int LOG_ECC_ERROR = 9;
localparam int LOG_SKIP = 10;
localparam int LOG_SOFT_REFUSED = 11;
localparam int LOG_COPY_BAD = 12;
localparam int MEMORY_PRECHECK = 0;
localparam int MEMORY_CHECKER = 1;
localparam int MEMORY_COPY_ENCODER = 16;
localparam int MEMORY_COPY_CHECKER = 18;
localparam int MEMORY_T2_EDGE_FIFO = 20;
localparam int MEMORY_T2_REPLAY = 21;
localparam int MEMORY_COPY_T1 = 24;
localparam int DETAIL_READ_ERROR = 1;
localparam int DETAIL_WRONG_LENGTH = 2;
localparam int DETAIL_WRITE_JOB = 1;
localparam int DETAIL_SLVERR = 2;
localparam int IRQ_ECC_CORRECTED = 5;
localparam int IRQ_ECC_UNCORRECTABLE = 6;
localparam int IRQ_MISCORRECTION = 7;
localparam logic [15:0] REG_SKIP_THRESHOLD = 16'h214;

typedef struct {
  int kind;
  int detail;
  int tier;
  int channel;
  int die;
  int rung;
  int tag;
  bit [31:0] page;
  int memory;
} log_entry_t;

log_entry_t log_expected[$];
log_entry_t log_held[$];
int log_dropped = 0;

function automatic string log_describe(log_entry_t entry);
  return $sformatf("kind %0d detail %0d tier %0d ch %0d die %0d rung %0d tag %0d page %08x memory %0d",
                   entry.kind, entry.detail, entry.tier, entry.channel, entry.die, entry.rung,
                   entry.tag, entry.page, entry.memory);
endfunction

function automatic bit log_same(log_entry_t a, log_entry_t b);
  return a.kind == b.kind && a.detail == b.detail && a.tier == b.tier && a.channel == b.channel &&
      a.die == b.die && a.rung == b.rung && a.tag == b.tag && a.page == b.page &&
      a.memory == b.memory;
endfunction

function automatic void log_expect(int kind, int detail, int tier, cel_tb_job job, int rung,
                                   int frame = 0, int memory = 0);
  log_entry_t entry;
  entry.kind = kind;
  entry.detail = detail;
  entry.tier = tier;
  entry.channel = job.channel;
  entry.die = job.die;
  entry.rung = rung;
  entry.tag = int'(job.tag);
  entry.page = job.frame_page(frame);
  entry.memory = memory;
  log_expected.push_back(entry);
endfunction

task automatic log_read_head(output log_entry_t entry, output bit valid);
  logic [31:0] head0;
  logic [31:0] head1;
  logic [31:0] head2;
  u_apb.read_ok(REG_LOG_HEAD0, head0);
  u_apb.read_ok(REG_LOG_HEAD1, head1);
  u_apb.read_ok(REG_LOG_HEAD2, head2);
  valid = head0[31];
  entry.kind = int'(head0[3:0]);
  entry.detail = int'(head0[7:4]);
  entry.tier = int'(head0[9:8]);
  entry.channel = int'(head0[12:10]);
  entry.die = int'(head0[15:13]);
  entry.rung = int'(head0[23:16]);
  entry.tag = int'(head1[15:0]);
  entry.page = head2;
  entry.memory = int'(head0[29:24]);
  if (!valid && (head0 != 0 || head1 != 0 || head2 != 0))
    tb_error($sformatf("empty log head reads %08x %08x %08x", head0, head1, head2));
endtask

// Pops the whole log and matches it against the expected entries of one scenario. Sources that
// are not ordered by the scenario may interleave, so entries are matched in any order.
task automatic log_check(string scenario);
  logic [31:0] status;
  logic [31:0] irq;
  int held;
  bit [2:0] causes = 0;
  foreach (log_expected[e]) begin
    if (log_expected[e].kind == LOG_ECC_CORRECTED) causes[0] = 1;
    if (log_expected[e].kind == LOG_ECC_UNCORRECTABLE) causes[1] = 1;
    if (log_expected[e].kind == LOG_MISCORRECTION) causes[2] = 1;
  end
  wait_cycles(300);
  u_apb.read_ok(REG_LOG_STATUS, status);
  u_apb.read_ok(REG_IRQ_STATUS, irq);
  held = int'(status[15:0]);
  if (held != log_expected.size())
    tb_error($sformatf("%s: log holds %0d entries, expected %0d", scenario, held,
                       log_expected.size()));
  if (irq[IRQ_LOG_NOT_EMPTY] != (held != 0))
    tb_error($sformatf("%s: IRQ_STATUS %08x with %0d entries held", scenario, irq, held));
  if (irq[IRQ_MISCORRECTION:IRQ_ECC_CORRECTED] != causes)
    tb_error($sformatf("%s: IRQ_STATUS %08x, expected ECC and miscorrection causes %03b", scenario,
                       irq, causes));
  for (int i = 0; i < held; i++) begin
    log_entry_t entry;
    bit valid;
    int match = -1;
    log_read_head(entry, valid);
    foreach (log_expected[e])
      if (match < 0 && log_same(log_expected[e], entry)) match = e;
    if (!valid) tb_error($sformatf("%s: entry %0d of %0d not valid", scenario, i, held));
    else if (match < 0)
      tb_error($sformatf("%s: unexpected entry %s", scenario, log_describe(entry)));
    else log_expected.delete(match);
    u_apb.write_ok(REG_LOG_CTRL, 1);
  end
  foreach (log_expected[e])
    tb_error($sformatf("%s: no entry %s", scenario, log_describe(log_expected[e])));
  log_expected.delete();
  u_apb.read_ok(REG_LOG_STATUS, status);
  if (status[15:0] != 0) tb_error($sformatf("%s: LOG_STATUS %08x after every pop", scenario, status));
  u_apb.write_ok(REG_IRQ_STATUS, 32'h3E0);
  $display("error log, %s: %0d entries", scenario, held);
endtask

task automatic log_read_alone(cel_tb_job job);
  fw_submit(job);
  fw_drain(600_000);
endtask

// the RAM of the fault hook whose name contains a part, the first one in the registry
function automatic string log_ram(string part);
  for (int i = 0; i < cel_tb_ram_fault_pkg::ram_count(); i++) begin
    string name = cel_tb_ram_fault_pkg::ram_name(i);
    for (int k = 0; k + part.len() <= name.len(); k++)
      if (name.substr(k, k + part.len() - 1) == part) return name;
  end
  tb_error($sformatf("no RAM named *%s* in the fault hook's registry", part));
  return "";
endfunction

// flips one or two bits of the next word read from a RAM; false when the hook refuses
function automatic bit log_flip(string part, int bits);
  string name = log_ram(part);
  if (name == "") return 0;
  return cel_tb_ram_fault_pkg::ram_flip_on_read(name, -1, 0, bits == 2 ? 1 : -1);
endfunction

task automatic log_faults_done(string scenario);
  if (cel_tb_ram_fault_pkg::ram_faults_open() != 0)
    tb_error($sformatf("%s: a placed fault was never read", scenario));
endtask

// every kind of the interface chapter, each scenario alone on the block
task automatic test_err_log();
  int retry_table[8] = '{-2, -4, -6, -8, 2, 4, -10, 6};
  int clean_die = 6;
  int drift_die = 4;
  int lane = 21;
  cel_tb_job written[$];
  cel_tb_job job;
  cel_tb_job twin;
  logic [31:0] value;
  int retries = 2;
  reads_watched = 1;

  // every scenario runs to the end, so that each wrong field of each entry is reported
  max_errors = 400;
  start_test(5, 4, 7);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(4, code_file("code_twin.txt"));
  fw_read_tables();
  u_apb.write_ok(REG_LADDER, 32'(ladder_word(retries)));
  u_apb.write_ok(REG_IRQ_ENABLE, 32'h3E0);
  u_apb.expect_read(REG_LOG_STATUS, 32'h1_FFFF, 0, "LOG_STATUS after reset");
  u_apb.expect_read(REG_LOG_DROPPED, 32'hFFFF_FFFF, 0, "LOG_DROPPED after reset");
  u_apb.expect_read(REG_LOG_HEAD0, 32'hFFFF_FFFF, 0, "LOG_HEAD0 of the empty log");
  u_apb.expect_read(REG_REFRESH, 32'hFFFF_FFFF, 0, "REFRESH after reset");

  // pages: clean ones on a noiseless die, drifted ones, a twin codeword and one short page
  flash[1].noiseless[clean_die] = 1;
  for (int i = 0; i < 14; i++) begin
    job = new_write(RING_HOST, 0, 1, i < 8 ? clean_die : drift_die, 0);
    written.push_back(job);
    fw_place(job);
  end
  twin = new_write(RING_HOST, 4, 1, clean_die, 0);
  fw_place(twin);
  fw_doorbell(RING_HOST);
  fw_drain(400_000);
  flash[1].plant_flip(clean_die, twin.page, 5 * Z + lane);
  flash[1].plant_flip(clean_die, twin.page, 69 * Z + lane);
  log_check("writes");

  // output checker: the two flips make another codeword, which fails the CRC on every rung; the
  // hard rungs send its zero syndrome past the decoders (tier 0), and tier 2 converges to it on
  // the soft and relaxed rungs
  job = new_read(RING_HOST, twin);
  job.may_miscorrect = 1;
  job.allowed = mask_of(ST_UNCORRECTABLE);
  for (int rung = 0; rung <= retries + 2; rung++)
    log_expect(LOG_MISCORRECTION, 0, rung <= retries ? 0 : 2, job, rung);
  log_expect(LOG_UNCORRECTABLE, 0, 2, job, retries + 2);
  log_read_alone(job);
  log_check("miscorrection");

  // frame-buffer SECDED on a bypassed page: one flip is found by the precheck and the checker
  job = new_read(RING_HOST, written[0]);
  fb_fault_arm(job.channel, 1, 1, int'(job.tag), 0);
  log_expect(LOG_ECC_CORRECTED, 0, 0, job, 0, 0, MEMORY_PRECHECK);
  log_expect(LOG_ECC_CORRECTED, 0, 0, job, 0, 0, MEMORY_CHECKER);
  log_read_alone(job);
  log_check("corrected frame-buffer word");

  job = new_read(RING_HOST, written[1]);
  fb_fault_arm(job.channel, 2, 1, int'(job.tag), 0);
  log_expect(LOG_ECC_UNCORRECTABLE, 0, 0, job, 0, 0, MEMORY_PRECHECK);
  log_read_alone(job);
  log_check("uncorrectable frame-buffer word");

  job = new_read(RING_HOST, written[2]);
  job.allowed = mask_of(ST_ECC_ERROR);
  fb_fault_arm(job.channel, 2, 2, int'(job.tag), 0);
  log_expect(LOG_ECC_UNCORRECTABLE, 0, 0, job, 0, 0, MEMORY_PRECHECK);
  log_expect(LOG_ECC_UNCORRECTABLE, 0, 0, job, 0, 0, MEMORY_PRECHECK);
  log_expect(LOG_ECC_ERROR, 0, 0, job, 0);
  log_read_alone(job);
  log_check("ECC_ERROR");

  // channel port: a read-error plane on rung 0, then the first retry reads the page
  job = new_read(RING_HOST, written[3]);
  cfg.rd_error_next[1] = 1;
  log_expect(LOG_READ_ERROR, DETAIL_READ_ERROR, 0, job, 0);
  log_read_alone(job);
  if (job.cpl_rung != 1)
    tb_error($sformatf("%s ended at rung %0d after a read error on rung 0", job.describe(),
                       job.cpl_rung));
  log_check("read error");

  // syndrome-weight skip: any nonzero weight sends the first read of a drifted page to tier 2
  flash[1].retention[drift_die] = 60.0;
  u_apb.write_ok(REG_SKIP_THRESHOLD, 32'h0002_0001);
  job = new_read(RING_HOST, written[10]);
  for (int f = 0; f < FRAMES_PER_SECTOR; f++) log_expect(LOG_SKIP, 0, 0, job, 0, f);
  log_read_alone(job);
  if (job.status != ST_OK || job.cpl_rung != 0)
    tb_error($sformatf("%s ended %s at rung %0d after a skip to tier 2", job.describe(),
                       status_name(job.status), job.cpl_rung));
  u_apb.write_ok(REG_SKIP_THRESHOLD, 32'h0002_0000);
  flash[1].retention[drift_die] = 0.0;
  log_check("skip");

  // every plane of a page read with sixteen more metadata bytes than it holds ends early, so it
  // has the wrong length in both builds (eight bytes, four per frame, keep the small build's beat
  // count)
  u_apb.write_ok(REG_LADDER, 32'((ladder_word(0) & ~32'h30) | (1 << 4)));
  job = new_read_page(RING_HOST, 0, 1, clean_die, 16, written[4].page);
  job.allowed = mask_of(ST_UNCORRECTABLE);
  job.check_counts = 0;
  job.soft_read_fails = 1;
  for (int f = 0; f < FRAMES_PER_SECTOR; f++) begin
    log_expect(LOG_READ_ERROR, DETAIL_WRONG_LENGTH, 0, job, 0, f);
    log_expect(LOG_READ_ERROR, DETAIL_WRONG_LENGTH, 0, job, 1, f);
    log_expect(LOG_READ_ERROR, DETAIL_WRONG_LENGTH, 0, job, 1, f);
  end
  log_expect(LOG_UNCORRECTABLE, 0, 0, job, 2);
  log_read_alone(job);
  log_check("wrong length");

  // sequencer results at 520 mV with R = 0: uncorrectable, then a refused soft-data write
  flash[1].retention[drift_die] = 520.0;
  job = new_read(RING_HOST, written[8]);
  job.allowed = mask_of(ST_UNCORRECTABLE);
  job.check_counts = 0;
  log_expect(LOG_UNCORRECTABLE, 0, 2, job, 2);
  log_read_alone(job);
  log_check("uncorrectable");

  job = new_read(RING_HOST, written[9]);
  job.allowed = mask_of(ST_BUS_ERROR);
  job.soft_refused = 1;
  job.check_counts = 0;
  mem.add_error(job.soft_addr, job.soft_addr + job.soft_bytes(), 1'b1, RESP_SLVERR);
  for (int f = 0; f < FRAMES_PER_SECTOR; f++) log_expect(LOG_SOFT_REFUSED, DETAIL_SLVERR, 2, job, 2, f);
  log_expect(LOG_BUS_ERROR, 0, 2, job, 2);
  log_read_alone(job);
  log_check("refused soft-data write");
  flash[1].retention[drift_die] = 0.0;
  u_apb.write_ok(REG_LADDER, 32'(ladder_word(retries)));

  // data write refused on a bypassed page, and a write job's payload read refused
  job = new_read(RING_HOST, written[5]);
  job.allowed = mask_of(ST_BUS_ERROR);
  mem.add_error(job.data_addr, job.data_addr + 32, 1'b1, RESP_SLVERR);
  log_expect(LOG_BUS_ERROR, 0, 0, job, 0);
  log_read_alone(job);
  log_check("refused data write");

  job = new_write(RING_HOST, 0, 1, 3, 0);
  job.allowed = mask_of(ST_BUS_ERROR);
  mem.add_error(job.data_addr, job.data_addr + 32, 1'b0, RESP_DECERR);
  log_expect(LOG_BUS_ERROR, DETAIL_WRITE_JOB, 0, job, 0);
  log_read_alone(job);
  log_check("write job bus error");

  // job manager: a timeout and an abort while the die senses slowly
  cfg.tr_cycles[1][clean_die] = 30_000;
  u_apb.write_ok(REG_TIMEOUT_PRESCALE, 99);
  u_apb.write_ok(REG_TIMEOUT_HOST, 60);
  job = new_read(RING_HOST, written[6]);
  job.allowed = mask_of(ST_TIMEOUT);
  job.timeout_cycles = 6000;
  log_expect(LOG_TIMEOUT, 0, 0, job, 0);
  log_read_alone(job);
  log_check("timeout");
  u_apb.write_ok(REG_TIMEOUT_HOST, 0);

  job = new_read(RING_HOST, written[7]);
  job.allowed = mask_of(ST_ABORTED);
  log_expect(LOG_ABORTED, 0, 0, job, 0);
  fw_submit(job);
  wait_cycles(3000);
  job.abort_hit = 1;
  job.abort_cycle = cycle;
  u_apb.write_ok(REG_ABORT_TAG, job.tag);
  fw_drain(600_000);
  log_check("abort");
  cfg.tr_cycles[1][clean_die] = 400 + 50 * clean_die;

  // write jobs queued behind a codeword that channel 0 does not take: one aborted, one timed out
  begin
    cel_tb_job blocker = new_write(RING_HOST, 0, 0, 0, 0);
    cel_tb_job held = new_write(RING_HOST, 0, 0, 1, 0);
    cel_tb_job late = new_write(RING_GC, 0, 0, 2, 0);
    int waited = 0;
    int ready = cfg.wr_ready_pct[0];
    held.allowed = mask_of(ST_ABORTED);
    late.allowed = mask_of(ST_TIMEOUT);
    late.timeout_cycles = 6000;
    cfg.wr_ready_pct[0] = 0;
    u_apb.write_ok(REG_TIMEOUT_GC, 60);
    log_expect(LOG_ABORTED, DETAIL_WRITE_JOB, 0, held, 0);
    log_expect(LOG_TIMEOUT, DETAIL_WRITE_JOB, 0, late, 0);
    fw_place(blocker);
    fw_place(held);
    fw_doorbell(RING_HOST);
    fw_submit(late);
    wait_cycles(2000);
    held.abort_hit = 1;
    held.abort_cycle = cycle;
    u_apb.write_ok(REG_ABORT_TAG, held.tag);
    while ((held.completions == 0 || late.completions == 0) && waited < 30_000) begin
      wait_cycles(64);
      waited += 64;
    end
    cfg.wr_ready_pct[0] = ready;
    fw_drain(600_000);
    u_apb.write_ok(REG_TIMEOUT_GC, 0);
    log_check("write-job abort and timeout");
  end

  // two flipped bits in the encoder's copy of code 0 mark the copy bad, and the next broadcast
  // repairs it; the job manager logs the write job's ECC_ERROR
  job = new_write(RING_HOST, 0, 1, 5, 0);
  job.allowed = mask_of(ST_ECC_ERROR);
  if (!cel_tb_ram_fault_pkg::ram_flip_on_read("u_encoder.u_colmem.u_ram.u_ram", -1, 0, 1))
    tb_error("no fault hook on the encoder's code copy");
  log_expect(LOG_ECC_UNCORRECTABLE, 0, 0, job, 0, 0, MEMORY_COPY_ENCODER);
  log_expect(LOG_COPY_BAD, 0, 0, job, 0, 0, MEMORY_COPY_ENCODER);
  log_expect(LOG_ECC_ERROR, 0, 0, job, 0);
  log_read_alone(job);
  if (cel_tb_ram_fault_pkg::ram_faults_open() != 0)
    tb_error("the fault in the encoder's code copy was never read");
  log_check("bad code copy");
  fw_load_code(0, code_file("code_mb9.txt"));

  // Code-copy and tier-2 memory events carry the job of the frame that read the word. One flipped
  // bit in the checker's copy is corrected on every read of the word, once for each frame of the
  // sector, until the code is broadcast again.
  job = new_read(RING_HOST, written[0]);
  if (!log_flip("u_out_check.u_syndrome.u_colmem", 1)) tb_error("no fault hook on the checker's code copy");
  for (int f = 0; f < FRAMES_PER_SECTOR; f++)
    log_expect(LOG_ECC_CORRECTED, 0, 0, job, 0, f, MEMORY_COPY_CHECKER);
  log_read_alone(job);
  log_faults_done("checker code copy");
  log_check("checker code copy");
  fw_load_code(0, code_file("code_mb9.txt"));

  // the first tier-2 decode is of frame 0, which a skip sends there on rung 0; one flipped bit in
  // the edge FIFO and one in the replay queue
  flash[1].retention[drift_die] = 60.0;
  u_apb.write_ok(REG_SKIP_THRESHOLD, 32'h0002_0001);
  job = new_read(RING_HOST, written[12]);
  if (!log_flip("u_t2_engine.u_fifo.", 1)) tb_error("no fault hook on the tier-2 edge FIFO");
  if (!log_flip("u_t2_engine.u_sched.u_replay.", 1)) tb_error("no fault hook on the replay queue");
  for (int f = 0; f < FRAMES_PER_SECTOR; f++) log_expect(LOG_SKIP, 0, 0, job, 0, f);
  log_expect(LOG_ECC_CORRECTED, 0, 2, job, 0, 0, MEMORY_T2_EDGE_FIFO);
  log_expect(LOG_ECC_CORRECTED, 0, 2, job, 0, 0, MEMORY_T2_REPLAY);
  log_read_alone(job);
  if (job.status != ST_OK || job.cpl_rung != 0)
    tb_error($sformatf("%s ended %s at rung %0d after corrected tier-2 words", job.describe(),
                       status_name(job.status), job.cpl_rung));
  log_faults_done("tier-2 edge FIFO and replay queue");
  log_check("tier-2 edge FIFO and replay queue");

  u_apb.write_ok(REG_SKIP_THRESHOLD, 32'h0002_0000);

  // Two flipped bits in the copy of tier-1 engine 0 on a page at 520 mV with R = 0, which tier 1
  // cannot decode on rung 0 anyway, so the outcome stays that of the read model. Engine 0 decodes
  // frame 0 first, and only the read that marks the code bad is logged, although in the small
  // build frame 1 reads the damaged word again on the same engine.
  flash[1].retention[drift_die] = 520.0;
  u_apb.write_ok(REG_LADDER, 32'(ladder_word(0)));
  job = new_read(RING_HOST, written[13]);
  job.allowed = mask_of(ST_UNCORRECTABLE);
  job.check_counts = 0;
  if (!log_flip("g_t1[0].u_t1_engine.u_code.u_words", 2))
    tb_error("no fault hook on the code copy of tier-1 engine 0");
  log_expect(LOG_ECC_UNCORRECTABLE, 0, 1, job, 0, 0, MEMORY_COPY_T1);
  log_expect(LOG_COPY_BAD, 0, 1, job, 0, 0, MEMORY_COPY_T1);
  log_expect(LOG_UNCORRECTABLE, 0, 2, job, 2);
  log_read_alone(job);
  log_faults_done("tier-1 code copy");
  log_check("bad tier-1 code copy");
  u_apb.write_ok(REG_LADDER, 32'(ladder_word(retries)));
  flash[1].retention[drift_die] = 0.0;
  fw_load_code(0, code_file("code_mb9.txt"));

  // overflow: write jobs with refused payload reads, one at a time, with nothing popped
  for (int i = 0; i < LOG_DEPTH + 5; i++) begin
    job = new_write(RING_HOST, 0, i % NUM_CHANNELS, i % DIES_PER_CHANNEL, 0);
    job.allowed = mask_of(ST_BUS_ERROR);
    mem.add_error(job.data_addr + SECTOR_BYTES - 32, job.data_addr + SECTOR_BYTES, 1'b0,
                  RESP_SLVERR);
    log_expect(LOG_BUS_ERROR, DETAIL_WRITE_JOB, 0, job, 0);
    log_read_alone(job);
  end
  wait_cycles(300);
  u_apb.expect_read(REG_LOG_STATUS, 32'h1_FFFF, 32'h1_0000 | LOG_DEPTH, "LOG_STATUS of the full log");
  u_apb.expect_read(REG_LOG_DROPPED, 32'hFFFF_FFFF, 5, "LOG_DROPPED after five drops");
  u_apb.read_ok(REG_IRQ_STATUS, value);
  if (!value[IRQ_LOG_OVERFLOW] || !value[IRQ_LOG_NOT_EMPTY])
    tb_error($sformatf("IRQ_STATUS %08x with a full log and five drops", value));
  if (!irq) tb_error("o_irq low with the log causes raised and enabled");

  // the oldest entries are kept, in order
  for (int i = 0; i < LOG_DEPTH; i++) begin
    log_entry_t entry;
    bit valid;
    log_read_head(entry, valid);
    if (!valid || !log_same(entry, log_expected[i]))
      tb_error($sformatf("full log entry %0d: %s, expected %s", i, log_describe(entry),
                         log_describe(log_expected[i])));
    u_apb.write_ok(REG_LOG_CTRL, 1);
  end
  log_expected.delete();
  u_apb.write_ok(REG_LOG_CTRL, 1);
  u_apb.expect_read(REG_LOG_STATUS, 32'h1_FFFF, 32'h1_0000, "LOG_STATUS emptied, before the clear");
  u_apb.expect_read(REG_LOG_HEAD0, 32'hFFFF_FFFF, 0, "LOG_HEAD0 emptied");
  u_apb.write_ok(REG_LOG_CTRL, 2);
  u_apb.expect_read(REG_LOG_STATUS, 32'h1_FFFF, 0, "LOG_STATUS after the clear");
  u_apb.expect_read(REG_LOG_DROPPED, 32'hFFFF_FFFF, 0, "LOG_DROPPED after the clear");
  u_apb.write_ok(REG_IRQ_STATUS, 32'h300);
  u_apb.read_ok(REG_IRQ_STATUS, value);
  if (value[9:8] != 0) tb_error($sformatf("IRQ_STATUS %08x after the log causes were cleared", value));
  flash[1].noiseless[clean_die] = 0;
endtask

// histogram bin of a corrected-bit count
function automatic int hist_bin(int corrected);
  int bin = 0;
  while (corrected > 0 && bin < HIST_BINS - 1) begin
    corrected >>= 1;
    bin++;
  end
  if (corrected > 0) bin = HIST_BINS - 1;
  return bin;
endfunction

typedef struct {
  int rung[RUNG_COUNTS];
  int hist[2][HIST_BINS];
  int refresh[NUM_CHANNELS][DIES_PER_CHANNEL];
} stats_t;

function automatic void stats_clear(ref stats_t stats);
  foreach (stats.rung[r]) stats.rung[r] = 0;
  foreach (stats.hist[t, b]) stats.hist[t][b] = 0;
  foreach (stats.refresh[c, d]) stats.refresh[c][d] = 0;
endfunction

// the expected flag of a completion under REFRESH, and its counts
function automatic bit refresh_due(cel_tb_job job, logic [31:0] refresh);
  if (job.status != ST_OK) return 0;
  return (refresh[15:0] != 0 && job.cpl_corrected >= int'(refresh[15:0])) ||
      (refresh[23:16] != 0 && job.cpl_rung >= int'(refresh[23:16]));
endfunction

function automatic void stats_add(ref stats_t stats, cel_tb_job job, int retries);
  int tier;
  stats.rung[job.cpl_rung < RUNG_COUNTS ? job.cpl_rung : RUNG_COUNTS - 1]++;
  if (job.status == ST_OK && job.cpl_iterations != 0) begin
    tier = job.cpl_rung <= retries ? 0 : 1;
    stats.hist[tier][hist_bin(job.cpl_corrected)]++;
  end
  if (job.cpl_flags[3]) stats.refresh[job.channel][job.die]++;
endfunction

task automatic stats_read(ref stats_t stats);
  logic [31:0] value;
  foreach (stats.rung[r]) begin
    u_apb.read_ok(REG_RUNG_COUNT + 16'(4 * r), value);
    stats.rung[r] = int'(value);
  end
  foreach (stats.hist[t, b]) begin
    u_apb.read_ok(REG_HIST_CORRECTED + 16'(4 * (HIST_BINS * t + b)), value);
    stats.hist[t][b] = int'(value);
  end
  foreach (stats.refresh[c, d]) begin
    u_apb.read_ok(REG_REFRESH_COUNT + 16'(4 * (8 * c + d)), value);
    stats.refresh[c][d] = int'(value);
  end
endtask

// counts of the block against the scoreboard; each of the reads completing near the clear may
// fall on either side of it
function automatic void stats_compare(stats_t seen, stats_t sure, stats_t near, string what);
  foreach (seen.rung[r])
    if (seen.rung[r] < sure.rung[r] || seen.rung[r] > sure.rung[r] + near.rung[r])
      tb_error($sformatf("%s: RUNG_COUNT[%0d] %0d, expected %0d to %0d", what, r, seen.rung[r],
                         sure.rung[r], sure.rung[r] + near.rung[r]));
  foreach (seen.hist[t, b])
    if (seen.hist[t][b] < sure.hist[t][b] || seen.hist[t][b] > sure.hist[t][b] + near.hist[t][b])
      tb_error($sformatf("%s: HIST_CORRECTED tier %0d bin %0d %0d, expected %0d to %0d", what,
                         t + 1, b, seen.hist[t][b], sure.hist[t][b],
                         sure.hist[t][b] + near.hist[t][b]));
  foreach (seen.refresh[c, d])
    if (seen.refresh[c][d] < sure.refresh[c][d] ||
        seen.refresh[c][d] > sure.refresh[c][d] + near.refresh[c][d])
      tb_error($sformatf("%s: REFRESH_COUNT ch %0d die %0d %0d, expected %0d to %0d", what, c, d,
                         seen.refresh[c][d], sure.refresh[c][d],
                         sure.refresh[c][d] + near.refresh[c][d]));
endfunction

// a mixed run that climbs the ladder, with the counts cleared while reads are in flight
localparam int STATS_NEAR = 1000;

task automatic test_log_stats();
  int retries = 3;
  real drift[4] = '{0.0, 90.0, 170.0, 250.0};
  logic [31:0] refresh = {8'd0, 8'd2, 16'd24};
  cel_tb_job written[$];
  cel_tb_job first[$];
  cel_tb_job second[$];
  stats_t seen;
  stats_t sure;
  stats_t near;
  stats_t all;
  longint unsigned clear_cycle;
  int climbed = 0;
  int count = 48;
  start_test(7, 5, 8);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(1, code_file("code_mb8.txt"));
  fw_read_tables();
  u_apb.write_ok(REG_LADDER, 32'(ladder_word(retries)));
  stats_read(seen);
  stats_clear(sure);
  stats_clear(near);
  stats_compare(seen, sure, near, "after reset");

  // dies 0 to 3 of every channel at rising drift
  for (int i = 0; i < count; i++) begin
    cel_tb_job job = new_write(RING_HOST, i % 2, i % NUM_CHANNELS, (i / NUM_CHANNELS) % 4, 0);
    written.push_back(job);
    fw_place(job);
    if (i % 8 == 7) fw_doorbell(RING_HOST);
  end
  fw_doorbell(RING_HOST);
  fw_drain(800_000);
  for (int c = 0; c < NUM_CHANNELS; c++) for (int d = 0; d < 4; d++) flash[c].retention[d] = drift[d];

  // first half with the hint disabled, the second with both thresholds set
  foreach (written[i]) begin
    cel_tb_job job = new_read(rng.chance(25) ? RING_GC : RING_HOST, written[i]);
    job.allowed = mask_of(ST_OK) | mask_of(ST_UNCORRECTABLE);
    job.check_counts = 0;
    if (i < written.size() / 2) first.push_back(job);
    else second.push_back(job);
  end
  fw_submit_reads(first, 8);
  fw_drain(2_000_000);
  u_apb.write_ok(REG_REFRESH, refresh);
  u_apb.expect_read(REG_REFRESH, 32'hFFFF_FFFF, refresh, "REFRESH");
  fw_submit_reads(second, 8);
  while (sb.outstanding() > second.size() / 2) wait_cycles(16);
  clear_cycle = cycle;
  u_apb.write_ok(REG_HIST_CLEAR, 32'h7);
  fw_drain(2_000_000);

  // every completion against the refresh rule, then the counts since the clear
  stats_clear(all);
  foreach (first[i]) begin
    if (first[i].cpl_flags[3])
      tb_error($sformatf("%s: refresh hint with REFRESH at 0", first[i].describe()));
    stats_add(all, first[i], retries);
  end
  foreach (second[i]) begin
    cel_tb_job job = second[i];
    longint unsigned gap = job.cpl_cycle > clear_cycle ? job.cpl_cycle - clear_cycle :
        clear_cycle - job.cpl_cycle;
    if (job.completions == 0) continue;
    if (job.cpl_flags[3] != refresh_due(job, refresh))
      tb_error($sformatf("%s: %s rung %0d corrected %0d, refresh hint %0d, expected %0d",
                         job.describe(), status_name(job.status), job.cpl_rung, job.cpl_corrected,
                         job.cpl_flags[3], refresh_due(job, refresh)));
    if (job.cpl_rung > 0) climbed++;
    stats_add(all, job, retries);
    if (gap < STATS_NEAR) stats_add(near, job, retries);
    else if (job.cpl_cycle > clear_cycle) stats_add(sure, job, retries);
  end
  foreach (first[i]) if (first[i].cpl_rung > 0) climbed++;
  stats_read(seen);
  stats_compare(seen, sure, near, "after the clear");
  $display("statistics: %0d reads, %0d past rung 0, cleared at cycle %0d", first.size() +
           second.size(), climbed, clear_cycle);
  for (int r = 0; r <= retries + 2; r++) $display("  rung %0d: %0d reads", r, all.rung[r]);
  if (climbed == 0) tb_error("no read of the mixed run climbed past rung 0");

  // a second clear leaves every count at zero
  u_apb.write_ok(REG_HIST_CLEAR, 32'h7);
  stats_read(seen);
  stats_clear(sure);
  stats_clear(near);
  stats_compare(seen, sure, near, "after the second clear");
  for (int c = 0; c < NUM_CHANNELS; c++) for (int d = 0; d < 4; d++) flash[c].retention[d] = 0.0;
endtask
