// one channel holds write jobs in every slot but one per tier-1 engine
localparam int LATTR_HELD_CHANNEL = 0;
localparam int LATTR_REFILL_DIE = 7;
localparam int LATTR_FLUSH_DIE = 5;
localparam real LATTR_DRIFT = 520.0;
localparam real LATTR_FLUSH_DRIFT = 150.0;
localparam int LATTR_VICTIMS = NUM_T1;
localparam int LATTR_T1_RETRIES = 4;
localparam int LATTR_PLACE_WAIT = 80_000;
localparam int LATTR_EVENT_WAIT = 20_000;
localparam int LATTR_FLUSH_ROUNDS = 4;
localparam int LATTR_SHOWN = 12;
localparam int LATTR_TIMEOUT_PRESCALE_RESET = 32'h1000;

// tier-1 dies of the victims, clear of the ladder case, flush and refill dies
localparam int LATTR_T1_DIES[4] = '{0, 1, 3, 4};

class cel_tb_lattr_fault;
  string label;
  int memory;
  int kind;
  int ram;
  int bit_a;
  int bit_b;
  int index;
  int marker;
  longint placed;
  longint window_start;
  longint window_end;
  bit t2_hook;
  bit must_log;
  int events;
endclass

cel_tb_lattr_fault lattr_faults[$];
cel_tb_job lattr_victims[$];
cel_tb_job lattr_refills[$];
cel_tb_job lattr_held[$];
log_entry_t lattr_seen[$];
longint unsigned lattr_seen_cycle[$];
bit lattr_popping = 0;
bit lattr_pop_stopped = 0;

task automatic lattr_pop_all();
  bit valid = 1;
  while (valid) begin
    log_entry_t entry;
    attr_read_head(entry, valid);
    if (valid) begin
      lattr_seen.push_back(entry);
      lattr_seen_cycle.push_back(cycle);
      u_apb.write_ok(REG_LOG_CTRL, 1);
      wait_cycles(4);
    end
  end
endtask

task automatic lattr_pop_loop();
  while (lattr_popping) begin
    lattr_pop_all();
    wait_cycles(16);
  end
  lattr_pop_stopped = 1;
endtask

function automatic int lattr_active(logic [31:0] status);
  return int'(status[24:16]);
endfunction

// jobs active, counting the given jobs that have completed as still active
task automatic lattr_wait_active(int wanted, int max_cycles, string what, cel_tb_job ended[$]);
  logic [31:0] status;
  for (int waited = 0; waited < max_cycles; waited += 16) begin
    int done = 0;
    foreach (ended[i]) if (ended[i].completions != 0) done++;
    u_apb.read_ok(REG_STATUS, status);
    if (lattr_active(status) + done == wanted) return;
    wait_cycles(16);
  end
  tb_error($sformatf("%s: %0d jobs active, expected %0d", what, lattr_active(status), wanted));
endtask

task automatic lattr_wait_jobs(cel_tb_job jobs[$], int max_cycles, string what);
  int open;
  for (int waited = 0; waited < max_cycles; waited += 16) begin
    open = 0;
    foreach (jobs[i]) if (jobs[i].completions == 0) open++;
    if (open == 0) return;
    wait_cycles(16);
  end
  tb_error($sformatf("%s: %0d of %0d jobs not completed after %0d cycles", what, open, jobs.size(),
                     max_cycles));
endtask

function automatic cel_tb_lattr_fault lattr_new_fault(string label, int memory, int kind);
  cel_tb_lattr_fault fault = new;
  fault.label = label;
  fault.memory = memory;
  fault.kind = kind;
  fault.ram = -1;
  fault.bit_a = -1;
  fault.bit_b = -1;
  fault.index = -1;
  fault.marker = -1;
  fault.placed = -1;
  fault.window_start = longint'(cycle);
  fault.window_end = -1;
  fault.t2_hook = 0;
  fault.must_log = 0;
  fault.events = 0;
  return fault;
endfunction

// a random RAM of the hook's registry whose name contains a part
function automatic int lattr_ram(string part);
  int rams[$];
  ecc_find(part, rams);
  if (rams.size() == 0) begin
    tb_error($sformatf("no RAM named *%s* in the fault hook's registry", part));
    return -1;
  end
  return rams[rng.below(rams.size())];
endfunction

// One fault on the next read of a tier-1 engine's frame memory, or a marker on the next read of
// an edge word and the fault on the read of that word after it. The pass-0 read of an edge word
// is not checked, so the marker takes it and is written over by pass 0.
function automatic void lattr_arm_t1(int engine, string memory, int flips);
  string part = memory == "edge" ? $sformatf("g_t1[%0d].u_t1_engine.u_edges.", engine) :
      $sformatf("g_t1[%0d].u_t1_engine.u_mem", engine);
  int ram = lattr_ram(part);
  int bit_a;
  int bit_b;
  string name;
  cel_tb_lattr_fault fault;
  if (ram < 0 || !ecc_pick_bits(ram, 1, flips, bit_a, bit_b)) return;
  name = cel_tb_ram_fault_pkg::ram_name(ram);
  fault = lattr_new_fault(name, (memory == "edge" ? ECC_MEM_T1_EDGE : ECC_MEM_T1_FRAME) + engine,
                          LOG_ECC_UNCORRECTABLE);
  if (memory == "edge") begin
    int stored = cel_tb_ram_fault_pkg::ram_width(ram);
    int bit_m;
    do bit_m = rng.range(0, stored - 1);
    while (ecc_parity_group(stored, bit_m) == ecc_parity_group(stored, bit_a) ||
           (bit_b >= 0 && ecc_parity_group(stored, bit_m) == ecc_parity_group(stored, bit_b)));
    if (!cel_tb_ram_fault_pkg::ram_flip_on_read(name, -1, bit_m, -1)) return;
    fault.marker = ecc_last_fault();
    // the fault itself is queued once the marker is placed
    fault.index = -2;
    fault.label = $sformatf("%s bits %0d %0d after a marker at bit %0d", name, bit_a, bit_b, bit_m);
    fault.ram = ram;
    fault.bit_a = bit_a;
    fault.bit_b = bit_b;
  end else begin
    if (!cel_tb_ram_fault_pkg::ram_flip_on_read(name, -1, bit_a, bit_b)) return;
    fault.index = ecc_last_fault();
    fault.label = $sformatf("%s bits %0d %0d", name, bit_a, bit_b);
  end
  lattr_faults.push_back(fault);
endfunction

// Tier-2 faults: APP, message and hard-decision words through the tier-2 hook on the first word
// written by the next load in the given mode, the edge FIFO on its next read.
task automatic lattr_arm_t2(string memory, int flips, bit relaxed, cel_tb_job victim);
  int kind = flips == 2 ? LOG_ECC_UNCORRECTABLE : LOG_ECC_CORRECTED;
  cel_tb_lattr_fault fault;
  if (memory == "fifo") begin
    int ram = lattr_ram("u_t2_engine.u_fifo");
    int bit_a;
    int bit_b;
    string name;
    if (ram < 0 || !ecc_pick_bits(ram, 0, flips, bit_a, bit_b)) return;
    name = cel_tb_ram_fault_pkg::ram_name(ram);
    if (!cel_tb_ram_fault_pkg::ram_flip_on_read(name, -1, bit_a, bit_b)) return;
    fault = lattr_new_fault($sformatf("%s bits %0d %0d", name, bit_a, bit_b), ECC_MEM_T2_EDGE_FIFO,
                            kind);
    fault.index = ecc_last_fault();
  end else begin
    fault = lattr_new_fault($sformatf("tier-2 %s, %0d bits, %s decode", memory, flips,
                                      relaxed ? "relaxed" : "normal"), t2_log_memory(memory), kind);
    fault.t2_hook = 1;
    t2_fault_arm(memory, 0, 0, -1, flips, int'(victim.tag), 0, relaxed);
  end
  lattr_faults.push_back(fault);
endtask

// placement of every fault, with the edge faults queued once their marker is placed, and the
// number placed of those armed from first on
function automatic int lattr_update(int first);
  int placed = 0;
  foreach (lattr_faults[i]) begin
    cel_tb_lattr_fault fault = lattr_faults[i];
    if (fault.index == -2 && cel_tb_ram_fault_pkg::ram_fault_placed_at(fault.marker) >= 0) begin
      string name = cel_tb_ram_fault_pkg::ram_name(fault.ram);
      if (cel_tb_ram_fault_pkg::ram_flip_on_read(name, ecc_placed_word(fault.marker), fault.bit_a,
                                                  fault.bit_b))
        fault.index = ecc_last_fault();
      else fault.index = -1;
    end
    if (fault.placed < 0) begin
      if (fault.t2_hook && t2_fault_left() == 0) fault.placed = longint'(cycle);
      if (!fault.t2_hook && fault.index >= 0)
        fault.placed = cel_tb_ram_fault_pkg::ram_fault_placed_at(fault.index);
    end
    if (fault.placed >= 0 && i >= first) placed++;
  end
  return placed;
endfunction

task automatic lattr_set_victim(cel_tb_job job, bit timeout);
  job.allowed = mask_of(timeout ? ST_TIMEOUT : ST_ABORTED) | mask_of(ST_OK) |
      mask_of(ST_UNCORRECTABLE);
  job.check_counts = 0;
  job.may_miscorrect = 1;
  lattr_victims.push_back(job);
endtask

// One case: the victims take the free slots, reads of noiseless pages wait for those slots, the
// faults are armed, and once one is placed the victims are aborted or timed out.
task automatic lattr_case(int tier, string memory, int flips, bit relaxed, bit timeout,
                          bit at_event, ladder_case_t ladder, cel_tb_job ladder_source,
                          cel_tb_job t1_sources[$], cel_tb_job refill_sources[$],
                          ref int next_t1);
  cel_tb_job victims[$];
  cel_tb_job companions[$];
  cel_tb_job refills[$];
  int first_fault = lattr_faults.size();
  int ring = timeout ? RING_GC : RING_HOST;
  longint unsigned placed_at = 0;
  longint unsigned killed_at;
  logic [31:0] irq;
  int irq_bit = flips == 2 || tier == 1 ? IRQ_ECC_UNCORRECTABLE : IRQ_ECC_CORRECTED;
  u_apb.write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_ECC_CORRECTED | 1 << IRQ_ECC_UNCORRECTABLE));

  if (tier == 2) begin
    ladder_settings(ladder.retries, ladder.t2_ctrl, ladder.retry_offsets);
    flash[ladder.channel].retention[ladder.die] = real'(ladder.drift);
  end else begin
    fw_read_tables();
    u_apb.write_ok(REG_LADDER, 32'(ladder_word(LATTR_T1_RETRIES)));
  end
  // In a tier-2 case one victim reads the ladder case page, and the other free slots take reads
  // of noiseless host pages, which end long before the kill.
  for (int k = 0; k < LATTR_VICTIMS; k++) begin
    cel_tb_job job;
    if (tier == 2 && k != 0) begin
      job = new_read(RING_HOST, refill_sources[rng.below(refill_sources.size())]);
      job.check_counts = 0;
      lattr_refills.push_back(job);
      companions.push_back(job);
    end else begin
      job = new_read(ring, tier == 2 ? ladder_source : t1_sources[next_t1 % t1_sources.size()]);
      if (tier == 1) next_t1++;
      lattr_set_victim(job, timeout);
      victims.push_back(job);
    end
    fw_place(job);
  end
  fw_doorbell(RING_HOST);
  if (ring != RING_HOST) fw_doorbell(ring);
  lattr_wait_active(JOB_SLOTS, 4000, "victims accepted", companions);

  // refills queued behind the victims
  for (int k = 0; k < LATTR_VICTIMS; k++) begin
    cel_tb_job job = new_read(RING_HOST, refill_sources[rng.below(refill_sources.size())]);
    job.check_counts = 0;
    refills.push_back(job);
    lattr_refills.push_back(job);
    fw_place(job);
  end
  fw_doorbell(RING_HOST);

  // faults on the engines whose earlier faults are all placed
  if (tier == 2) begin
    lattr_arm_t2(memory, flips, relaxed, victims[0]);
  end else begin
    for (int e = 0; e < NUM_T1; e++) begin
      bit open = 0;
      foreach (lattr_faults[i])
        if (lattr_faults[i].memory % 8 == e && lattr_faults[i].memory >= ECC_MEM_T1_EDGE &&
            lattr_faults[i].placed < 0)
          open = 1;
      if (!open) lattr_arm_t1(e, memory, flips);
    end
  end

  for (int waited = 0; waited < LATTR_PLACE_WAIT && placed_at == 0; waited++) begin
    if (lattr_update(first_fault) != 0) placed_at = cycle;
    else @(posedge clk);
  end
  if (placed_at == 0)
    tb_error($sformatf("tier-%0d %s case: no fault placed in %0d cycles", tier, memory,
                       LATTR_PLACE_WAIT));

  // the kill comes after the event's interrupt cause, or at once after the placement
  if (at_event && placed_at != 0) begin
    for (int waited = 0; waited < LATTR_EVENT_WAIT; waited += 8) begin
      u_apb.read_ok(REG_IRQ_STATUS, irq);
      if (irq[irq_bit]) break;
      wait_cycles(8);
    end
  end else begin
    wait_cycles(rng.range(0, 40));
  end
  killed_at = cycle;
  if (timeout) begin
    u_apb.write_ok(REG_TIMEOUT_PRESCALE, 0);
    u_apb.write_ok(REG_TIMEOUT_GC, 1);
  end else begin
    foreach (victims[k]) u_apb.write_ok(REG_ABORT_TAG, 32'(victims[k].tag));
  end
  for (int i = first_fault; i < lattr_faults.size(); i++) lattr_faults[i].window_end = killed_at;
  lattr_wait_jobs(victims, 4 * LADDER_KILL_BOUND, "victims after the kill");
  if (timeout) begin
    u_apb.write_ok(REG_TIMEOUT_GC, 0);
    u_apb.write_ok(REG_TIMEOUT_PRESCALE, LATTR_TIMEOUT_PRESCALE_RESET);
  end
  lattr_wait_jobs(refills, 100_000, "refills");
  for (int w = 0; w < 200; w++) begin
    void'(lattr_update(first_fault));
    @(posedge clk);
  end
  u_apb.read_ok(REG_IRQ_STATUS, irq);
  if (tier == 2) flash[ladder.channel].retention[ladder.die] = 0.0;

  // must-log rule of each fault of the case
  for (int i = first_fault; i < lattr_faults.size(); i++) begin
    cel_tb_lattr_fault fault = lattr_faults[i];
    if (fault.t2_hook) fault.must_log = fault.placed >= 0 && irq[fault.kind == LOG_ECC_CORRECTED ?
                                                                 IRQ_ECC_CORRECTED :
                                                                 IRQ_ECC_UNCORRECTABLE];
  end
  begin
    string ends = "";
    foreach (victims[k]) ends = {ends, $sformatf(" %0d:%s", victims[k].tag,
                                                  status_name(victims[k].status))};
    $display("ladder attribution: tier-%0d %s case, %0d bits, %s at +%0d after the placement in cycle %0d, IRQ_STATUS %08x, victims%s",
             tier, memory, flips, timeout ? "timeout" : "abort", killed_at - placed_at, placed_at,
             irq, ends);
  end
endtask

// reads at a lower drift, decoded by tier 1, until every queued RAM fault is placed
task automatic lattr_flush(cel_tb_job flush_sources[$]);
  for (int round = 0; round < LATTR_FLUSH_ROUNDS; round++) begin
    cel_tb_job reads[$];
    int first = lattr_faults.size();
    if (cel_tb_ram_fault_pkg::ram_faults_open() == 0) break;
    foreach (flush_sources[i]) begin
      cel_tb_job job = new_read(RING_HOST, flush_sources[i]);
      lattr_set_victim(job, 0);
      reads.push_back(job);
      fw_place(job);
    end
    fw_doorbell(RING_HOST);
    for (int waited = 0; waited < 400_000; waited += 16) begin
      int open = 0;
      void'(lattr_update(0));
      foreach (reads[i]) if (reads[i].completions == 0) open++;
      if (open == 0) break;
      wait_cycles(16);
    end
  end
  void'(lattr_update(0));
endtask

function automatic bit lattr_in_flight(cel_tb_job job, longint at);
  return at >= longint'(job.doorbell_cycle) && (job.completions == 0 ||
                                                at <= longint'(job.cpl_cycle));
endfunction

function automatic bit lattr_place_of(log_entry_t entry, cel_tb_job job);
  return entry.channel == job.channel && entry.die == job.die &&
      (entry.page & 32'h7FFF_FFFF) == (job.page & 32'h7FFF_FFFF) &&
      int'(entry.page[31]) < FRAMES_PER_SECTOR;
endfunction

function automatic int lattr_end_kind(int status);
  case (status)
    ST_ABORTED: return LOG_ABORTED;
    ST_TIMEOUT: return LOG_TIMEOUT;
    ST_UNCORRECTABLE: return LOG_UNCORRECTABLE;
    default: return 0;
  endcase
endfunction

function automatic string lattr_named(int tag);
  if (!sb.jobs.exists(tag)) return "no job";
  foreach (lattr_refills[i]) if (int'(lattr_refills[i].tag) == tag) return {"the refill ", sb.jobs[tag].describe()};
  return sb.jobs[tag].describe();
endfunction

// an ECC event against the faults of its memory: a placed fault whose victims in flight at the
// placement hold the named job, one that has no event yet first
function automatic string lattr_match_ecc(log_entry_t entry);
  int best = -1;
  string seen = "";
  foreach (lattr_faults[i]) begin
    cel_tb_lattr_fault fault = lattr_faults[i];
    if (fault.memory != entry.memory || fault.placed < 0) continue;
    seen = fault.label;
    if (fault.kind != entry.kind) continue;
    foreach (lattr_victims[v]) begin
      cel_tb_job job = lattr_victims[v];
      if (int'(job.tag) == entry.tag && lattr_in_flight(job, fault.placed) &&
          lattr_place_of(entry, job) && (best < 0 || lattr_faults[best].events > fault.events))
        best = i;
    end
  end
  if (best >= 0) begin
    lattr_faults[best].events++;
    return "";
  end
  if (seen == "") return "an ECC event of a memory with no placed fault";
  return $sformatf("no job in flight at a placement in this memory (last %s); the tag names %s",
                   seen, lattr_named(entry.tag));
endfunction

task automatic test_ladder_attribution();
  ladder_case_t cases[$];
  ladder_case_t ladder;
  cel_tb_job ladder_source;
  cel_tb_job t1_sources[$];
  cel_tb_job refill_sources[$];
  cel_tb_job flush_sources[$];
  bit used[];
  int next_t1 = 0;
  int found = -1;
  int checked = 0;
  int ecc_events = 0;
  int ends = 0;
  int wrong = 0;
  int shown = 0;
  int missing = 0;
  int killed = 0;
  int logged_faults = 0;
  int must = 0;
  logic [31:0] dropped;
  max_errors = 200;

  start_test(9, 5, 9);
  cfg.full_rate();
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();
  load_ladder_cases(cases);
  foreach (cases[i]) if (cases[i].name == "relaxed") found = i;
  if (found < 0) begin
    tb_error("ladder cases without the relaxed case");
    return;
  end
  ladder = cases[found];
  if (ladder.channel == LATTR_HELD_CHANNEL) tb_error("the relaxed ladder case is on the held channel");

  // victim, flush and refill pages on every channel but the held one
  ladder_program(ladder, ladder_source);
  foreach (LATTR_T1_DIES[i])
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      cel_tb_job job;
      if (c == LATTR_HELD_CHANNEL) continue;
      job = new_write(RING_HOST, 0, c, LATTR_T1_DIES[i], 0);
      t1_sources.push_back(job);
      fw_place(job);
    end
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (c == LATTR_HELD_CHANNEL) continue;
    for (int p = 0; p < 2; p++) begin
      cel_tb_job job = new_write(RING_HOST, 0, c, LATTR_REFILL_DIE, 0);
      refill_sources.push_back(job);
      fw_place(job);
    end
    begin
      cel_tb_job job = new_write(RING_HOST, 0, c, LATTR_FLUSH_DIE, 0);
      flush_sources.push_back(job);
      fw_place(job);
    end
  end
  fw_doorbell(RING_HOST);
  fw_drain(400_000);
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (c == LATTR_HELD_CHANNEL) continue;
    foreach (LATTR_T1_DIES[i]) flash[c].retention[LATTR_T1_DIES[i]] = LATTR_DRIFT;
    flash[c].retention[LATTR_FLUSH_DIE] = LATTR_FLUSH_DRIFT;
    flash[c].noiseless[LATTR_REFILL_DIE] = 1;
  end

  // write jobs held behind a channel that takes no codeword fill every slot but the victims'
  cfg.wr_ready_pct[LATTR_HELD_CHANNEL] = 0;
  for (int i = 0; i < JOB_SLOTS - LATTR_VICTIMS; i++) begin
    cel_tb_job job = new_write(RING_HOST, 0, LATTR_HELD_CHANNEL, i % DIES_PER_CHANNEL, 0);
    job.allowed = mask_of(ST_OK) | mask_of(ST_ABORTED);
    lattr_held.push_back(job);
    fw_place(job);
    if (i % 32 == 31) fw_doorbell(RING_HOST);
  end
  fw_doorbell(RING_HOST);
  lattr_wait_active(JOB_SLOTS - LATTR_VICTIMS, 200_000, "held writes", lattr_victims);

  lattr_popping = 1;
  fork
    lattr_pop_loop();
  join_none

  // tier 2 holds the frame: APP, message, hard-decision and edge FIFO words, one and two bits
  lattr_case(2, "hard", 1, 1, 0, 1, ladder, ladder_source, t1_sources, refill_sources, next_t1);
  lattr_case(2, "app", 2, 0, 1, 1, ladder, ladder_source, t1_sources, refill_sources, next_t1);
  lattr_case(2, "message", 1, 0, 1, 0, ladder, ladder_source, t1_sources, refill_sources, next_t1);
  lattr_case(2, "fifo", 2, 0, 0, 0, ladder, ladder_source, t1_sources, refill_sources, next_t1);
  lattr_case(2, "hard", 2, 1, 1, 0, ladder, ladder_source, t1_sources, refill_sources, next_t1);
  lattr_case(2, "app", 1, 1, 0, 0, ladder, ladder_source, t1_sources, refill_sources, next_t1);
  lattr_case(2, "message", 2, 0, 0, 1, ladder, ladder_source, t1_sources, refill_sources, next_t1);
  lattr_case(2, "fifo", 1, 0, 1, 1, ladder, ladder_source, t1_sources, refill_sources, next_t1);

  // tier 1 holds the frames: edge and frame memories of every engine, one and two bits
  lattr_case(1, "frame", 1, 0, 0, 0, ladder, ladder_source, t1_sources, refill_sources, next_t1);
  lattr_case(1, "edge", 2, 0, 1, 0, ladder, ladder_source, t1_sources, refill_sources, next_t1);
  lattr_case(1, "frame", 2, 0, 1, 0, ladder, ladder_source, t1_sources, refill_sources, next_t1);
  lattr_case(1, "edge", 1, 0, 0, 0, ladder, ladder_source, t1_sources, refill_sources, next_t1);
  lattr_case(1, "edge", 2, 0, 0, 0, ladder, ladder_source, t1_sources, refill_sources, next_t1);
  lattr_case(1, "frame", 2, 0, 1, 0, ladder, ladder_source, t1_sources, refill_sources, next_t1);
  lattr_flush(flush_sources);

  // The held writes are aborted rather than sent, to keep the run short. Their ends may overflow
  // the log, so the drop count of the cases is read first.
  wait_cycles(2000);
  u_apb.read_ok(REG_LOG_DROPPED, dropped);
  u_apb.write_ok(REG_ABORT_CHAN, 32'(1 << LATTR_HELD_CHANNEL));
  cfg.wr_ready_pct[LATTR_HELD_CHANNEL] = 100;
  fw_drain(400_000);
  wait_cycles(1000);
  lattr_popping = 0;
  wait (lattr_pop_stopped);
  lattr_pop_all();

  // must-log rule of the tier-1 faults: a frame-memory word is checked on every read, an edge
  // word on every read after the marker's in the same decode
  foreach (lattr_faults[i]) begin
    cel_tb_lattr_fault fault = lattr_faults[i];
    if (fault.t2_hook) continue;
    if (fault.memory == ECC_MEM_T2_EDGE_FIFO) fault.must_log = fault.placed >= 0;
    else if (fault.marker < 0) fault.must_log = fault.placed >= 0;
    else
      fault.must_log = fault.placed >= 0 && fault.window_end >= 0 && fault.placed <= fault.window_end &&
          cel_tb_ram_fault_pkg::ram_fault_placed_at(fault.marker) >= fault.window_start;
  end

  // every entry against the victims and the faults
  used = new[lattr_victims.size()];
  foreach (used[i]) used[i] = 0;
  foreach (lattr_seen[s]) begin
    log_entry_t entry = lattr_seen[s];
    string problem = "";
    checked++;
    if (entry.kind == LOG_ABORTED && entry.detail == DETAIL_WRITE_JOB) begin
      bit ok = 0;
      foreach (lattr_held[h])
        if (int'(lattr_held[h].tag) == entry.tag && lattr_held[h].status == ST_ABORTED &&
            entry.memory == 0 && ((entry.channel == LATTR_HELD_CHANNEL &&
            entry.die == lattr_held[h].die && entry.page == lattr_held[h].page) ||
            (entry.channel == 0 && entry.die == 0 && entry.page == 0)))
          ok = 1;
      checked--;
      if (!ok) problem = $sformatf("a write-job end whose tag names %s", lattr_named(entry.tag));
    end else if (entry.kind == LOG_ABORTED || entry.kind == LOG_TIMEOUT || entry.kind == LOG_UNCORRECTABLE) begin
      int match = -1;
      ends++;
      foreach (lattr_victims[v])
        if (match < 0 && !used[v] && int'(lattr_victims[v].tag) == entry.tag &&
            lattr_end_kind(lattr_victims[v].status) == entry.kind)
          match = v;
      if (match < 0) begin
        problem = $sformatf("an end of no victim of this test, the tag names %s",
                            lattr_named(entry.tag));
      end else begin
        cel_tb_job job = lattr_victims[match];
        used[match] = 1;
        if (entry.channel != job.channel || entry.die != job.die || entry.page != job.frame_page(0) ||
            entry.detail != 0 || entry.memory != 0)
          problem = $sformatf("the end of %s with another place or field", job.describe());
      end
    end else if (entry.kind == LOG_ECC_CORRECTED || entry.kind == LOG_ECC_UNCORRECTABLE) begin
      ecc_events++;
      problem = lattr_match_ecc(entry);
    end else if (entry.kind == LOG_MISCORRECTION) begin
      bit ok = 0;
      foreach (lattr_victims[v]) if (int'(lattr_victims[v].tag) == entry.tag && lattr_place_of(entry, lattr_victims[v])) ok = 1;
      if (!ok) problem = $sformatf("a miscorrection whose tag names %s", lattr_named(entry.tag));
    end else begin
      problem = "an event that no fault or kill of this test raises";
    end
    if (problem != "") begin
      string text = $sformatf("log entry popped in cycle %0d (%s): %s", lattr_seen_cycle[s],
                              log_describe(entry), problem);
      wrong++;
      if (shown < LATTR_SHOWN) begin
        tb_error(text);
        shown++;
      end else begin
        $display("ladder attribution: also wrong: %s", text);
      end
    end
  end

  // every kill and every fault that must be logged is logged, or counted as dropped
  foreach (lattr_victims[v]) begin
    int kind = lattr_end_kind(lattr_victims[v].status);
    if (lattr_victims[v].status == ST_ABORTED || lattr_victims[v].status == ST_TIMEOUT) killed++;
    if (kind != 0 && !used[v]) begin
      missing++;
      $display("ladder attribution: no end entry of %s, completed %s", lattr_victims[v].describe(),
               status_name(lattr_victims[v].status));
    end
  end
  foreach (lattr_faults[i]) begin
    cel_tb_lattr_fault fault = lattr_faults[i];
    if (fault.must_log) must++;
    if (fault.events != 0) logged_faults++;
    $display("ladder attribution: fault %s, memory %0d, placed in cycle %0d, %s, %0d events",
             fault.label, fault.memory, fault.placed, fault.must_log ? "must be logged" : "may be logged",
             fault.events);
    if (fault.must_log && fault.events == 0) missing++;
  end
  $display("ladder attribution: %0d entries checked, %0d ECC events, %0d ends, %0d wrong; %0d victims (%0d killed), %0d refills; %0d faults, %0d to be logged, %0d logged; %0d missing, %0d dropped",
           checked, ecc_events, ends, wrong, lattr_victims.size(), killed, lattr_refills.size(),
           lattr_faults.size(), must, logged_faults, missing, dropped);
  if (wrong > LATTR_SHOWN) tb_error($sformatf("%0d wrong entries in all", wrong));
  if (missing > int'(dropped))
    tb_error($sformatf("%0d ends or faults not logged, %0d events dropped", missing, dropped));
  if (killed < lattr_victims.size() / 2)
    tb_error($sformatf("only %0d of %0d victims were aborted or timed out", killed,
                       lattr_victims.size()));
  if (must < lattr_faults.size() / 2)
    tb_error($sformatf("only %0d of %0d faults were read while their victims were held", must,
                       lattr_faults.size()));
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    foreach (flash[c].retention[d]) flash[c].retention[d] = 0.0;
    foreach (flash[c].noiseless[d]) flash[c].noiseless[d] = 0;
  end
endtask
