// reads on the other channels cycle through the slots that the held jobs leave free
localparam int ATTR_HELD_CHANNEL = 0;
localparam int ATTR_FREE_SLOTS = NUM_CHANNELS > 2 ? 24 : 10;
localparam int ATTR_BACKLOG = 16;
localparam int ATTR_READS = NUM_CHANNELS > 2 ? 400 : 300;
localparam int ATTR_MIN_ENDS = 10;
localparam int ATTR_SHOWN = 12;

// cycles between aborts of the read channels, each of which ends a burst of jobs at once
localparam int ATTR_ABORT_EVERY = 4000;

// memories of the interface chapter that these faults reach, and the code table, whose events
// name no job
localparam int ATTR_MEMORY_CODE_TABLE = 12;
localparam int ATTR_MEMORY_COPY_PRECHECK = 17;

log_entry_t attr_seen[$];
longint unsigned attr_seen_cycle[$];
bit attr_popping = 0;
bit attr_pop_stopped = 0;
int attr_active_low = JOB_SLOTS;
int attr_active_high = 0;

// first log write and completion response after a mark, for the timing of one isolated end
longint unsigned attr_mark = 0;
longint unsigned attr_irq_at = 0;
longint unsigned attr_cpl_at = 0;

always @(posedge clk) begin
  if (attr_mark != 0 && attr_irq_at == 0 && irq) attr_irq_at = cycle;
  if (attr_mark != 0 && attr_cpl_at == 0 && axi_bvalid && axi_bready && axi_bid == 0)
    attr_cpl_at = cycle;
end

// The head is read field by field, so HEAD0 decides whether an entry is there; a log that was
// empty at that read may gain an entry before HEAD1 is read.
task automatic attr_read_head(output log_entry_t entry, output bit valid);
  logic [31:0] head0;
  logic [31:0] head1;
  logic [31:0] head2;
  u_apb.read_ok(REG_LOG_HEAD0, head0);
  valid = head0[31];
  if (!valid) return;
  u_apb.read_ok(REG_LOG_HEAD1, head1);
  u_apb.read_ok(REG_LOG_HEAD2, head2);
  entry.kind = int'(head0[3:0]);
  entry.detail = int'(head0[7:4]);
  entry.tier = int'(head0[9:8]);
  entry.channel = int'(head0[12:10]);
  entry.die = int'(head0[15:13]);
  entry.rung = int'(head0[23:16]);
  entry.tag = int'(head1[15:0]);
  entry.page = head2;
  entry.memory = int'(head0[29:24]);
endtask

// The pause after each pop gives APB to the doorbells, aborts and completion-ring updates, which
// a full log would otherwise hold off for as long as it stays full.
task automatic attr_pop_all();
  bit valid = 1;
  while (valid) begin
    log_entry_t entry;
    attr_read_head(entry, valid);
    if (valid) begin
      attr_seen.push_back(entry);
      attr_seen_cycle.push_back(cycle);
      u_apb.write_ok(REG_LOG_CTRL, 1);
      wait_cycles(4);
    end
  end
endtask

// firmware pops the log as fast as APB allows while another process samples the jobs held
task automatic attr_pop_loop();
  while (attr_popping) begin
    attr_pop_all();
    wait_cycles(2);
  end
  attr_pop_stopped = 1;
endtask

task automatic attr_sample_loop();
  while (attr_popping) begin
    logic [31:0] status;
    u_apb.read_ok(REG_STATUS, status);
    if (int'(status[24:16]) < attr_active_low) attr_active_low = int'(status[24:16]);
    if (int'(status[24:16]) > attr_active_high) attr_active_high = int'(status[24:16]);
    wait_cycles(500);
  end
endtask

// one correctable flip in every word of each RAM whose name holds a part; the flips stay until
// the code is broadcast again, so every read of the copy is logged
function automatic int attr_flip_all(string part, longint unsigned due);
  int rams[$];
  int flips = 0;
  ecc_find(part, rams);
  if (rams.size() == 0) tb_error($sformatf("no RAM named *%s* in the fault hook's registry", part));
  foreach (rams[i]) begin
    string name = cel_tb_ram_fault_pkg::ram_name(rams[i]);
    for (int w = 0; w < cel_tb_ram_fault_pkg::ram_depth(rams[i]); w++) begin
      if (!cel_tb_ram_fault_pkg::ram_flip_at(name, w, 0, -1, due)) begin
        tb_error($sformatf("the fault hook refused word %0d of %s", w, name));
        return flips;
      end
      flips++;
    end
  end
  return flips;
endfunction

// kind of the event that ends a read job with this status, 0 for none
function automatic int attr_end_kind(int status);
  case (status)
    ST_UNCORRECTABLE: return LOG_UNCORRECTABLE;
    ST_BUS_ERROR: return LOG_BUS_ERROR;
    ST_ECC_ERROR: return LOG_ECC_ERROR;
    ST_ABORTED: return LOG_ABORTED;
    default: return 0;
  endcase
endfunction

// memories and kinds that the faults of this test raise for the frame of a read job
function automatic bit attr_read_event(log_entry_t entry);
  if (entry.kind != LOG_ECC_CORRECTED) return 0;
  return entry.memory < 3 + NUM_T1 || entry.memory == ATTR_MEMORY_COPY_PRECHECK ||
      entry.memory == MEMORY_COPY_CHECKER ||
      (entry.memory >= MEMORY_COPY_T1 && entry.memory < MEMORY_COPY_T1 + NUM_T1);
endfunction

// An end carries the channel, die and page of its job, or zeros when the job manager ended it
// before handing it on.
function automatic bit attr_end_place(log_entry_t entry, cel_tb_job job);
  if (entry.channel == job.channel && entry.die == job.die && entry.page == job.frame_page(0))
    return 1;
  return entry.kind == LOG_ABORTED && entry.channel == 0 && entry.die == 0 && entry.page == 0;
endfunction

// The read whose end an entry with a wrong tag reports: the last one before the pop that ended
// on the entry's channel and die with its kind and rung and whose end is not yet accounted for.
function automatic int attr_raiser(log_entry_t entry, longint unsigned popped, cel_tb_job reads[$],
                                   bit used[]);
  int best = -1;
  foreach (reads[i]) begin
    cel_tb_job job = reads[i];
    if (used[i] || job.completions == 0 || attr_end_kind(job.status) != entry.kind ||
        job.cpl_cycle > popped || !attr_end_place(entry, job) ||
        (entry.kind != LOG_ABORTED && job.cpl_rung != entry.rung))
      continue;
    if (best < 0 || job.cpl_cycle > reads[best].cpl_cycle) best = i;
  end
  return best;
endfunction

task automatic test_err_attribution();
  cel_tb_job sources[$];
  cel_tb_job held_sources[$];
  cel_tb_job held[$];
  cel_tb_job reads[$];
  bit used[];
  int reads_count = ATTR_READS;
  int free_slots = ATTR_FREE_SLOTS;
  int flood = 1;
  int hold_reads = 0;
  int abort_every = ATTR_ABORT_EVERY;
  longint unsigned next_abort;
  int aborts = 0;
  int placed = 0;
  int flips = 0;
  int ends = 0;
  int checked = 0;
  int wrong = 0;
  int shown = 0;
  int tables = 0;
  logic [31:0] value;
  void'($value$plusargs("ATTR_READS=%d", reads_count));
  void'($value$plusargs("ATTR_FREE=%d", free_slots));
  void'($value$plusargs("ATTR_FLOOD=%d", flood));
  void'($value$plusargs("ATTR_HOLD_READS=%d", hold_reads));
  void'($value$plusargs("ATTR_ABORT_EVERY=%d", abort_every));
  max_errors = 400;

  start_test(9, 4, 9);
  cfg.full_rate();
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();
  u_apb.write_ok(REG_LADDER, 32'(ladder_word(2)));

  // one page on every die of the read channels, dies 0 to 3 noiseless so that their reads bypass
  // the decoders, and noiseless pages on the held channel
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (c == ATTR_HELD_CHANNEL) continue;
    for (int d = 0; d < DIES_PER_CHANNEL; d++) begin
      cel_tb_job job = new_write(RING_HOST, 0, c, d, 0);
      flash[c].noiseless[d] = d < 4;
      sources.push_back(job);
      fw_place(job);
    end
  end
  for (int d = 0; d < DIES_PER_CHANNEL; d++) begin
    cel_tb_job job = new_write(RING_HOST, 0, ATTR_HELD_CHANNEL, d, 0);
    flash[ATTR_HELD_CHANNEL].noiseless[d] = 1;
    held_sources.push_back(job);
    fw_place(job);
  end
  fw_doorbell(RING_HOST);
  fw_drain(400_000);
  log_check("page writes");

  // an isolated end: a refused data write on a bypassed page, with only the log's interrupt
  // enabled, gives the cycles from the log write to the completion's response
  begin
    cel_tb_job job = new_read(RING_HOST, sources[0]);
    job.allowed = mask_of(ST_BUS_ERROR);
    mem.add_error(job.data_addr, job.data_addr + 32, 1'b1, RESP_SLVERR);
    u_apb.write_ok(REG_IRQ_ENABLE, 32'(1 << IRQ_LOG_NOT_EMPTY));
    log_expect(LOG_BUS_ERROR, 0, 0, job, 0);
    attr_mark = cycle;
    log_read_alone(job);
    // the drain ends when the entry is in the ring, which can be a few cycles before its response
    for (int c = 0; c < 1000 && (attr_irq_at == 0 || attr_cpl_at == 0); c++) @(posedge clk);
    $display("error attribution: isolated end written to the log in cycle %0d, completion answered in cycle %0d",
             attr_irq_at, attr_cpl_at);
    if (attr_irq_at == 0 || attr_cpl_at == 0)
      tb_error("the isolated end gave no log write or no completion response");
    u_apb.write_ok(REG_IRQ_ENABLE, 0);
    log_check("isolated end");
  end

  // Busy merge: one corrected flip in every word of the code copies of the precheck, the checker
  // and each tier-1 engine, read by every frame they check or decode, and one in every hard plane
  // of the read channels.
  if (flood != 0) begin
    flips += attr_flip_all("u_precheck.u_code", cycle + 4);
    flips += attr_flip_all("u_out_check.u_syndrome.u_colmem", cycle + 4);
    flips += attr_flip_all("u_t1_engine.u_code.u_words", cycle + 4);
    wait_cycles(8);
    $display("error attribution: %0d code-copy words flipped", flips);
    for (int c = 0; c < NUM_CHANNELS; c++)
      if (c != ATTR_HELD_CHANNEL) fb_fault_arm(c, 1, 2 * reads_count);
  end

  // Jobs held on one channel fill every slot but the free ones: write jobs behind a channel that
  // takes no codeword, or reads of a channel that returns no data (+ATTR_HOLD_READS).
  if (hold_reads != 0) cfg.dead[ATTR_HELD_CHANNEL] = 1;
  else cfg.wr_ready_pct[ATTR_HELD_CHANNEL] = 0;
  for (int i = 0; i < JOB_SLOTS - free_slots; i++) begin
    cel_tb_job job;
    if (hold_reads != 0) begin
      job = new_read(RING_HOST, held_sources[i % DIES_PER_CHANNEL]);
    end else begin
      job = new_write(RING_HOST, 0, ATTR_HELD_CHANNEL, i % DIES_PER_CHANNEL, 0);
    end
    held.push_back(job);
    fw_place(job);
    if (i % 32 == 31) fw_doorbell(RING_HOST);
  end
  fw_doorbell(RING_HOST);
  for (int polls = 0; polls < 2000; polls++) begin
    u_apb.read_ok(REG_STATUS, value);
    if (int'(value[24:16]) == JOB_SLOTS - free_slots) break;
    wait_cycles(64);
  end
  if (int'(value[24:16]) != JOB_SLOTS - free_slots)
    tb_error($sformatf("%0d jobs active with %0d jobs held, expected %0d", value[24:16],
                       held.size(), JOB_SLOTS - free_slots));

  // Reads ending BUS_ERROR on a refused data write, each on another die than the reads placed
  // next to it, with enough descriptors queued that a freed slot is taken at once. Channel aborts
  // end every read in flight on the read channels now and then, and the job manager logs their
  // ends in a burst.
  attr_popping = 1;
  fork
    attr_pop_loop();
    attr_sample_loop();
  join_none
  next_abort = cycle + 64'(abort_every);
  while (placed < reads_count) begin
    int open = 0;
    if (abort_every != 0 && cycle >= next_abort) begin
      u_apb.write_ok(REG_ABORT_CHAN, 32'(((1 << NUM_CHANNELS) - 1) & ~(1 << ATTR_HELD_CHANNEL)));
      aborts++;
      next_abort = cycle + 64'(abort_every);
    end
    foreach (reads[i]) if (reads[i].completions == 0) open++;
    while (placed < reads_count && open < free_slots + ATTR_BACKLOG) begin
      int lane = placed % ((NUM_CHANNELS - 1) * DIES_PER_CHANNEL);
      int channel = 1 + lane % (NUM_CHANNELS - 1);
      int die = lane % DIES_PER_CHANNEL;
      cel_tb_job source = sources[(channel - 1) * DIES_PER_CHANNEL + die];
      cel_tb_job job = new_read(RING_HOST, source);
      job.allowed = mask_of(ST_BUS_ERROR) | mask_of(ST_UNCORRECTABLE) | mask_of(ST_ABORTED);
      job.check_counts = 0;
      mem.add_error(job.data_addr, job.data_addr + 32, 1'b1, RESP_SLVERR);
      reads.push_back(job);
      fw_place(job);
      placed++;
      open++;
    end
    fw_doorbell(RING_HOST);
    wait_cycles(32);
  end
  for (int waited = 0; waited < 400_000 && sb.outstanding() > held.size(); waited += 64)
    wait_cycles(64);
  wait_cycles(2000);
  attr_popping = 0;
  wait (attr_pop_stopped);
  attr_pop_all();

  // release the held jobs
  cfg.wr_ready_pct[ATTR_HELD_CHANNEL] = 100;
  cfg.dead[ATTR_HELD_CHANNEL] = 0;
  fw_drain(1_500_000);
  wait_cycles(1000);
  attr_pop_all();
  u_apb.read_ok(REG_LOG_DROPPED, value);
  $display("error attribution: %0d reads, %0d channel aborts, %0d entries popped, %0d events dropped, jobs active %0d to %0d of %0d",
           reads.size(), aborts, attr_seen.size(), value, attr_active_low, attr_active_high,
           JOB_SLOTS);
  if (attr_active_high != JOB_SLOTS)
    tb_error($sformatf("at most %0d of %0d job slots were seen held during the reads",
                       attr_active_high, JOB_SLOTS));

  // every entry against the job that raised it
  used = new[reads.size()];
  foreach (used[i]) used[i] = 0;
  foreach (attr_seen[s]) begin
    log_entry_t entry = attr_seen[s];
    cel_tb_job named = sb.jobs.exists(entry.tag) ? sb.jobs[entry.tag] : null;
    string problem = "";
    if (entry.kind == LOG_ECC_CORRECTED && entry.memory == ATTR_MEMORY_CODE_TABLE) begin
      tables++;
      continue;
    end
    if (entry.kind == LOG_BUS_ERROR || entry.kind == LOG_UNCORRECTABLE || entry.kind == LOG_ABORTED) begin
      int match = -1;
      ends++;
      foreach (reads[i])
        if (match < 0 && !used[i] && reads[i].tag == entry.tag &&
            attr_end_kind(reads[i].status) == entry.kind && attr_end_place(entry, reads[i]))
          match = i;
      if (match >= 0) begin
        cel_tb_job job = reads[match];
        used[match] = 1;
        if ((entry.kind != LOG_ABORTED && entry.rung != job.cpl_rung) || entry.detail != 0 ||
            entry.memory != 0)
          problem = $sformatf("the end of %s, expected rung %0d", job.describe(), job.cpl_rung);
      end else begin
        int raiser = attr_raiser(entry, attr_seen_cycle[s], reads, used);
        if (raiser < 0) begin
          problem = $sformatf("an end of no read of this test, the tag names %s",
                              named == null ? "no job" : named.describe());
        end else begin
          used[raiser] = 1;
          problem = $sformatf("raised by %s, expected tag %0d page %08x, seen tag %0d page %08x (%s)",
                              reads[raiser].describe(), reads[raiser].tag,
                              reads[raiser].frame_page(0), entry.tag, entry.page,
                              named == null ? "no job" : named.describe());
        end
      end
    end else if (attr_read_event(entry)) begin
      if (named == null || named.opcode != OP_READ)
        problem = $sformatf("a frame event whose tag names %s",
                            named == null ? "no job" : named.describe());
      else if (named.channel != entry.channel || named.die != entry.die ||
               (entry.page & 32'h7FFF_FFFF) != (named.page & 32'h7FFF_FFFF) ||
               int'(entry.page[31]) >= FRAMES_PER_SECTOR)
        problem = $sformatf("a frame event on ch %0d die %0d page %08x whose tag names %s",
                            entry.channel, entry.die, entry.page, named.describe());
    end else begin
      problem = "an event that no fault of this test raises";
    end
    checked++;
    if (problem != "") begin
      wrong++;
      if (shown++ < ATTR_SHOWN)
        tb_error($sformatf("log entry popped in cycle %0d (%s): %s", attr_seen_cycle[s],
                           log_describe(entry), problem));
    end
  end
  $display("error attribution: %0d entries checked, %0d ends of reads, %0d code-table entries, %0d wrong",
           checked, ends, tables, wrong);
  if (wrong > shown) tb_error($sformatf("%0d wrong entries in all", wrong));
  if (ends < ATTR_MIN_ENDS)
    tb_error($sformatf("%0d ends of reads were logged, fewer than the %0d the check needs", ends,
                       ATTR_MIN_ENDS));
  foreach (held[i])
    if (held[i].status != ST_OK)
      tb_error($sformatf("%s held behind the channel completed %s", held[i].describe(),
                         status_name(held[i].status)));
  for (int c = 0; c < NUM_CHANNELS; c++) foreach (flash[c].noiseless[d]) flash[c].noiseless[d] = 0;
endtask
