// memory numbers of the error log
localparam int ECC_MEM_CODE_TABLE = 12;
localparam int ECC_MEM_T2_APP = 13;
localparam int ECC_MEM_T2_MESSAGE = 14;
localparam int ECC_MEM_T2_HARD = 15;
localparam int ECC_MEM_ENC_CODE = 16;
localparam int ECC_MEM_PRECHECK_CODE = 17;
localparam int ECC_MEM_CHECKER_CODE = 18;
localparam int ECC_MEM_T2_CODE = 19;
localparam int ECC_MEM_T2_EDGE_FIFO = 20;
localparam int ECC_MEM_T2_REPLAY = 21;
localparam int ECC_MEM_T1_CODE = 24;
localparam int ECC_MEM_T1_EDGE = 32;
localparam int ECC_MEM_T1_FRAME = 40;
localparam int ECC_MEM_SEQ_CONTEXT = 44;
localparam int ECC_MEM_SEQ_STATE = 45;
localparam int ECC_MEM_SEQ_HOLD = 46;
localparam int ECC_MEM_SEQ_PENDING = 48;
localparam int ECC_MEM_ENC_BUFFER = 56;
localparam int ECC_MEM_JOBS = 57;
localparam int ECC_MEM_STAMPS = 58;
localparam int ECC_MEM_ANY = -1;
localparam int LOG_CODE_BAD = 12;
localparam logic [15:0] REG_CODE_ECC = 16'h1008;

// work that reads a memory
localparam int ECC_READS = 0;
localparam int ECC_WRITES = 1;
localparam int ECC_MIXED = 2;
localparam int ECC_LADDER = 3;
localparam int ECC_QUEUED = 4;

localparam int ECC_ROUNDS = 6;

// where the fault of a class case is placed
localparam int ECC_ON_READ = 0;
localparam int ECC_AFTER_PASS0 = 1;
localparam int ECC_IN_FLIGHT = 2;
localparam int ECC_LIVE_SLOT = 3;
localparam int ECC_FLIGHT_DELAY = 1500;

typedef struct {
  string label;
  string part;
  bit parity;
  int memory;
  int memory_span;
  int memory_alt;
  int work;
  bit code_copy;
  int double_status;
  bit may_miscorrect;
  int placement;
  string index_prefix;
} ecc_class_t;

cel_tb_job ecc_sources[2][$];
cel_tb_job ecc_jobs[$];
ladder_case_t ecc_ladder;
cel_tb_job ecc_ladder_source;
int ecc_codes[2] = '{0, 1};

function automatic bit ecc_has(string text, string part);
  for (int i = 0; i + part.len() <= text.len(); i++)
    if (text.substr(i, i + part.len() - 1) == part) return 1;
  return 0;
endfunction

// RAMs of the hook's registry whose name contains a part
function automatic void ecc_find(string part, ref int rams[$]);
  rams.delete();
  for (int i = 0; i < cel_tb_ram_fault_pkg::ram_count(); i++)
    if (ecc_has(cel_tb_ram_fault_pkg::ram_name(i), part)) rams.push_back(i);
endfunction

// a random RAM of the hook's registry whose name contains a part
function automatic bit ecc_pick_ram(string label, string part, output int ram, output string name);
  int rams[$];
  ecc_find(part, rams);
  ram = -1;
  name = "";
  if (rams.size() == 0) begin
    tb_error($sformatf("%s: no RAM named *%s* in the fault hook's registry", label, part));
    return 0;
  end
  ram = rams[rng.below(rams.size())];
  name = cel_tb_ram_fault_pkg::ram_name(ram);
  return 1;
endfunction

// number after a prefix in a RAM name, 0 without the prefix
function automatic int ecc_index(string name, string prefix);
  int value = 0;
  for (int i = 0; i + prefix.len() <= name.len(); i++) begin
    if (name.substr(i, i + prefix.len() - 1) == prefix) begin
      for (int k = i + prefix.len(); k < name.len() && name[k] >= "0" && name[k] <= "9"; k++)
        value = 10 * value + int'(name[k] - "0");
      return value;
    end
  end
  return 0;
endfunction

// data bits of a stored word: SECDED adds 8 check bits per 64-bit group, parity one bit
function automatic int ecc_data_width(int stored, bit parity);
  for (int w = stored; w > 0; w--)
    if (w + (parity ? (w + 63) / 64 : 8 * ((w + 63) / 64)) == stored) return w;
  return -1;
endfunction

// One or two stored bits to flip. Two SECDED flips fall in one 64-bit group with its check bits,
// and two parity flips in two different groups, so that both are an error the code must detect.
function automatic bit ecc_pick_bits(int ram, bit parity, int flips, output int bit_a,
                                     output int bit_b);
  int stored = cel_tb_ram_fault_pkg::ram_width(ram);
  int width = ecc_data_width(stored, parity);
  int groups = (width + 63) / 64;
  bit_a = -1;
  bit_b = -1;
  if (width < 0 || (parity && flips == 2 && groups < 2)) begin
    tb_error($sformatf("%s stores %0d bits, which is no %s layout of the units chapter",
                       cel_tb_ram_fault_pkg::ram_name(ram), stored, parity ? "parity" : "SECDED"));
    return 0;
  end
  if (parity) begin
    bit_a = rng.range(0, stored - 1);
    if (flips == 2) begin
      int group_a = bit_a < width ? bit_a % groups : bit_a - width;
      do bit_b = rng.range(0, stored - 1);
      while (bit_b == bit_a || (bit_b < width ? bit_b % groups : bit_b - width) == group_a);
    end
  end else begin
    int group = rng.range(0, groups - 1);
    int size = (group == groups - 1) ? width - 64 * group : 64;
    int pos_a = rng.range(0, size + 7);
    bit_a = pos_a < size ? 64 * group + pos_a : width + 8 * group + pos_a - size;
    if (flips == 2) begin
      int pos_b;
      do pos_b = rng.range(0, size + 7); while (pos_b == pos_a);
      bit_b = pos_b < size ? 64 * group + pos_b : width + 8 * group + pos_b - size;
    end
  end
  return 1;
endfunction

// index of the last fault queued in the hook
function automatic int ecc_last_fault();
  return cel_tb_ram_fault_pkg::ram_fault_count() - 1;
endfunction

function automatic int ecc_parity_group(int stored, int bit_index);
  int width = ecc_data_width(stored, 1);
  int groups = (width + 63) / 64;
  return bit_index < width ? bit_index % groups : bit_index - width;
endfunction

// word of a placed fault, from the hook's description of it
function automatic int ecc_placed_word(int index);
  string text = cel_tb_ram_fault_pkg::cel_ram_fault_describe(index);
  int word = -1;
  for (int i = 0; i + 6 <= text.len(); i++)
    if (text.substr(i, i + 5) == " word ") begin
      void'($sscanf(text.substr(i + 6, text.len() - 1), "%d", word));
      break;
    end
  return word;
endfunction

// Queues the fault of a class case and gives the index of the fault that ends its rounds.
//
// The first read of a tier-1 edge word in a decode is its pass-0 read, which is not checked
// because pass 0 writes the word before it is used. A marker flip in a parity group of its own is
// placed on the first read of any word, and the fault on the next read of that word, or of the
// given word once a pass of the longest code (one read of each word of the memory) has gone by.
// Should a word not be written in pass 0, the marker adds one more detected group, so the outcome
// stays the same.
//
// Time stamps of free slots are not checked, so every stamp is flipped at one cycle while the
// round's jobs are in flight.
task automatic ecc_arm(int placement, int ram, int word, int bit_a, int bit_b, output int fault);
  string name = cel_tb_ram_fault_pkg::ram_name(ram);
  int stored = cel_tb_ram_fault_pkg::ram_width(ram);
  fault = -1;
  case (placement)
    ECC_AFTER_PASS0: begin
      int marker;
      int bit_m;
      do bit_m = rng.range(0, stored - 1);
      while (ecc_parity_group(stored, bit_m) == ecc_parity_group(stored, bit_a) ||
             (bit_b >= 0 && ecc_parity_group(stored, bit_m) == ecc_parity_group(stored, bit_b)));
      if (!cel_tb_ram_fault_pkg::ram_flip_on_read(name, -1, bit_m, -1)) return;
      marker = ecc_last_fault();
      fault = marker + 1;
      fork
        begin
          int target = word;
          while (!(cel_tb_ram_fault_pkg::ram_fault_placed_at(marker) >= 0)) @(posedge clk);
          if (target < 0) target = ecc_placed_word(marker);
          else repeat (cel_tb_ram_fault_pkg::ram_depth(ram)) @(posedge clk);
          void'(cel_tb_ram_fault_pkg::ram_flip_on_read(name, target, bit_a, bit_b));
        end
      join_none
    end
    // a word of a job that is past its start and whose next event has not been read yet
    ECC_LIVE_SLOT: begin
      fault = cel_tb_ram_fault_pkg::ram_fault_count();
      fork
        begin
          int live[$];
          do begin
            @(negedge clk);
            live.delete();
            for (int s = 0; s < JOB_SLOTS; s++)
              if (u_dut.u_recovery_seq.active[s] && s != int'(u_dut.u_recovery_seq.event_r.slot) &&
                  !(u_dut.u_recovery_seq.read_slot && s == int'(u_dut.u_recovery_seq.read_addr)))
                live.push_back(s);
          end while (live.size() == 0);
          void'(cel_tb_ram_fault_pkg::ram_flip_on_read(name, live[rng.below(live.size())], bit_a,
                                                       bit_b));
        end
      join_none
    end
    ECC_IN_FLIGHT: begin
      for (int w = 0; w < cel_tb_ram_fault_pkg::ram_depth(ram); w++)
        if (!cel_tb_ram_fault_pkg::ram_flip_at(name, w, bit_a, bit_b,
                                               cycle + 64'(ECC_FLIGHT_DELAY)))
          return;
      fault = ecc_last_fault();
    end
    default: begin
      if (!cel_tb_ram_fault_pkg::ram_flip_on_read(name, word, bit_a, bit_b)) return;
      fault = ecc_last_fault();
    end
  endcase
endtask

task automatic ecc_log_clear();
  logic [31:0] status;
  u_apb.read_ok(REG_LOG_STATUS, status);
  for (int i = 0; i < 2 * LOG_DEPTH && status[15:0] != 0; i++) begin
    u_apb.write_ok(REG_LOG_CTRL, 32'h1);
    u_apb.read_ok(REG_LOG_STATUS, status);
  end
  u_apb.write_ok(REG_LOG_CTRL, 32'h2);
  u_apb.write_ok(REG_IRQ_STATUS, 32'h3FF);
endtask

// events of a kind for memories low to low + span - 1 or alt (any memory when low < 0), and the
// code numbers of code-copy events; the log is emptied
task automatic ecc_log_scan(int kind, int low, int span, int alt, output int count,
                            ref int bad_codes[$]);
  logic [31:0] status;
  logic [31:0] head;
  count = 0;
  bad_codes.delete();
  u_apb.read_ok(REG_LOG_STATUS, status);
  for (int i = 0; i < 2 * LOG_DEPTH && status[15:0] != 0; i++) begin
    u_apb.read_ok(REG_LOG_HEAD0, head);
    if (int'(head[3:0]) == kind && (low < 0 || int'(head[29:24]) == alt ||
                                    (int'(head[29:24]) >= low && int'(head[29:24]) < low + span)))
      count++;
    if (int'(head[3:0]) == LOG_CODE_BAD) bad_codes.push_back(int'(head[7:4]));
    u_apb.write_ok(REG_LOG_CTRL, 32'h1);
    u_apb.read_ok(REG_LOG_STATUS, status);
  end
endtask

// Disables a code and waits until its entries may be written. The in-use count can lag the last
// completion seen in the ring, and a write before it is zero is refused with PSLVERR.
task automatic ecc_disable(int id);
  int polls = 0;
  logic [31:0] ctrl;
  u_apb.write_ok(code_ctrl_reg(id), 0);
  do begin
    wait_cycles(16);
    u_apb.read_ok(code_ctrl_reg(id), ctrl);
    polls++;
  end while ((ctrl[24:16] != 0 || ctrl[1]) && polls < 1000);
  if (ctrl[24:16] != 0 || ctrl[1])
    tb_error($sformatf("code %0d still in use or loading after it was disabled, CODE_CTRL %08x",
                       id, ctrl));
endtask

// disables, rewrites and enables a code, which broadcasts it to every copy again
task automatic ecc_reload(int id, bit must_enable, output logic [31:0] ctrl);
  ecc_disable(id);
  fw_write_code(id, slot_code[id]);
  u_apb.write_ok(code_ctrl_reg(id), 1);
  fw_wait_code(id, ctrl);
  if (must_enable && !ctrl[0])
    tb_error($sformatf("code %0d not enabled after its reload, CODE_CTRL %08x", id, ctrl));
endtask

// a read of a written page, queued in its ring for the next doorbell
task automatic ecc_place_read(int ring, cel_tb_job source, int allowed, bit may_miscorrect,
                              bit check_counts = 1);
  cel_tb_job job = new_read(ring, source);
  job.allowed = allowed;
  job.may_miscorrect = may_miscorrect;
  job.check_counts = check_counts;
  ecc_jobs.push_back(job);
  fw_place(job);
endtask

// Reads of written pages on a code. The scoreboard checks the corrected counts of a rung-0
// success against the page's last hard read, which a later rung of another read of the page
// would replace, so no page is read twice in one call while others are left.
task automatic ecc_submit_reads(int code, int count, int allowed, bit may_miscorrect = 0);
  int unread[$];
  for (int i = 0; i < count; i++) begin
    int pick;
    cel_tb_job source;
    if (unread.size() == 0) foreach (ecc_sources[code][n]) unread.push_back(n);
    pick = rng.below(unread.size());
    source = ecc_sources[code][unread[pick]];
    unread.delete(pick);
    ecc_place_read(rng.chance(25) ? RING_GC : RING_HOST, source, allowed, may_miscorrect);
  end
endtask

task automatic ecc_submit_writes(int code, int count, int allowed);
  for (int i = 0; i < count; i++) begin
    cel_tb_job job = new_write(rng.chance(25) ? RING_GC : RING_HOST, ecc_codes[code],
                               i % NUM_CHANNELS, rng.range(0, 5), 8 * rng.range(0, 8));
    job.allowed = allowed;
    ecc_jobs.push_back(job);
    fw_place(job);
  end
endtask

// one round of work that reads the memory of a class, on both codes
task automatic ecc_round(int work, int allowed, bit may_miscorrect = 0, int channel = 0);
  real drift = 0.0;
  case (work)
    ECC_READS: begin
      ecc_submit_reads(0, 2 * NUM_CHANNELS, allowed, may_miscorrect);
      ecc_submit_reads(1, NUM_CHANNELS, allowed, may_miscorrect);
    end
    ECC_WRITES: begin
      ecc_submit_writes(0, 2 * NUM_CHANNELS, allowed);
      ecc_submit_writes(1, NUM_CHANNELS, allowed);
    end
    ECC_MIXED: begin
      ecc_submit_reads(0, NUM_CHANNELS, allowed, may_miscorrect);
      ecc_submit_writes(1, NUM_CHANNELS, allowed);
      ecc_submit_reads(1, NUM_CHANNELS, allowed, may_miscorrect);
      ecc_submit_writes(0, NUM_CHANNELS, allowed);
    end
    // With one credit the channel port holds one read, so the others wait in the channel's
    // pending queue, and all but its two output registers are held in RAM.
    ECC_QUEUED: begin
      u_apb.write_ok(REG_CHAN_CREDITS, 1);
      for (int code = 0; code < 2; code++)
        foreach (ecc_sources[code][n])
          if (ecc_sources[code][n].channel == channel)
            ecc_place_read(rng.chance(25) ? RING_GC : RING_HOST, ecc_sources[code][n], allowed,
                           may_miscorrect);
    end
    ECC_LADDER: begin
      drift = flash[ecc_ladder.channel].retention[ecc_ladder.die];
      ladder_settings(ecc_ladder.retries, ecc_ladder.t2_ctrl, ecc_ladder.retry_offsets);
      flash[ecc_ladder.channel].retention[ecc_ladder.die] = real'(ecc_ladder.drift);
      ecc_place_read(RING_HOST, ecc_ladder_source, allowed, may_miscorrect, 0);
    end
    default: ;
  endcase
  fw_doorbells();
  fw_drain(400_000);
  if (work == ECC_LADDER) flash[ecc_ladder.channel].retention[ecc_ladder.die] = drift;
  if (work == ECC_QUEUED) u_apb.write_ok(REG_CHAN_CREDITS, 32);
endtask

// jobs from first on that completed with a status
function automatic int ecc_count(int first, int status);
  int count = 0;
  for (int i = first; i < ecc_jobs.size(); i++) if (ecc_jobs[i].status == status) count++;
  return count;
endfunction

// rounds of work until a queued fault is placed
task automatic ecc_until_placed(string label, string name, int fault, int work, int allowed,
                                bit may_miscorrect = 0, int channel = 0, output bit placed);
  for (int r = 0; r < ECC_ROUNDS && !(cel_tb_ram_fault_pkg::ram_fault_placed_at(fault) >= 0); r++)
    ecc_round(work, allowed, may_miscorrect, channel);
  placed = cel_tb_ram_fault_pkg::ram_fault_placed_at(fault) >= 0;
  if (!placed)
    tb_error($sformatf("%s: fault in %s never placed in %0d rounds", label, name, ECC_ROUNDS));
endtask

// One memory class: a fault placed on the next read of a random RAM of the class, and rounds of
// work until it is placed. A single flip in a SECDED memory must be corrected (every job OK with
// exact data, written codewords checked after the run, a corrected event and IRQ_STATUS bit 5).
// Two flips, or any parity error, must be reported as uncorrectable (bit 6 and an event) and end
// as the units chapter gives it, never as an OK job with wrong data.
task automatic ecc_class_case(ecc_class_t c, int flips);
  int bad_codes[$];
  bit placed;
  int ram;
  int bit_a;
  int bit_b;
  int fault;
  int first_job;
  int allowed;
  int events;
  int memory;
  int expected;
  bit detected = c.parity || flips == 2;
  logic [31:0] irq_status;
  logic [31:0] ctrl;
  string name;
  cel_tb_job after[$];

  if (!ecc_pick_ram(c.label, c.part, ram, name)) return;
  if (!ecc_pick_bits(ram, c.parity, flips, bit_a, bit_b)) return;
  memory = c.memory;
  if (c.index_prefix != "") memory += ecc_index(name, c.index_prefix);

  expected = c.work == ECC_LADDER ? ladder_expected_status(ecc_ladder) : ST_OK;
  allowed = mask_of(expected);
  if (detected) begin
    allowed |= mask_of(ST_UNCORRECTABLE) | mask_of(ST_ECC_ERROR);
    if (c.double_status >= 0) allowed |= mask_of(c.double_status);
  end
  ecc_log_clear();
  first_job = ecc_jobs.size();
  ecc_arm(c.placement, ram, -1, bit_a, bit_b, fault);
  if (fault < 0) return;
  ecc_until_placed(c.label, name, fault, c.work, allowed, detected && c.may_miscorrect,
                   ecc_index(name, c.index_prefix), placed);
  if (!placed) return;

  // a bad code copy fails every later job on its code and no job on the other code
  if (c.code_copy && detected) begin
    for (int i = first_job; i < ecc_jobs.size(); i++)
      if (ecc_jobs[i].doorbell_cycle > cel_tb_ram_fault_pkg::ram_fault_placed_at(fault))
        after.push_back(ecc_jobs[i]);
    for (int code = 0; code < 2; code++) begin
      int start = ecc_jobs.size();
      if (c.work == ECC_WRITES) ecc_submit_writes(code, NUM_CHANNELS, allowed);
      else ecc_submit_reads(code, NUM_CHANNELS, allowed, c.may_miscorrect);
      for (int i = start; i < ecc_jobs.size(); i++) after.push_back(ecc_jobs[i]);
    end
    fw_doorbells();
    fw_drain(400_000);
  end

  wait_cycles(300);
  u_apb.read_ok(REG_IRQ_STATUS, irq_status);
  ecc_log_scan(detected ? LOG_ECC_UNCORRECTABLE : LOG_ECC_CORRECTED, memory, c.memory_span,
               c.memory_alt < 0 ? -1 : c.memory_alt + memory - c.memory, events, bad_codes);
  if (irq_status[5] != !detected || irq_status[6] != detected)
    tb_error($sformatf("%s, %0d flipped bits: IRQ_STATUS %08x", c.label, flips, irq_status));
  if (events == 0)
    tb_error($sformatf("%s, %0d flipped bits: no error-log event of kind %0d for memory %0d",
                       c.label, flips, detected ? LOG_ECC_UNCORRECTABLE : LOG_ECC_CORRECTED, memory));
  if (!detected)
    for (int i = first_job; i < ecc_jobs.size(); i++)
      if (ecc_jobs[i].status != expected)
        tb_error($sformatf("%s, one flipped bit: %s completed %s", c.label,
                           ecc_jobs[i].describe(), status_name(ecc_jobs[i].status)));
  if (detected && c.double_status >= 0 && ecc_count(first_job, c.double_status) == 0)
    tb_error($sformatf("%s, %0d flipped bits: no job completed %s", c.label, flips,
                       status_name(c.double_status)));

  if (c.code_copy && detected) begin
    if (bad_codes.size() == 0) begin
      tb_error($sformatf("%s, %0d flipped bits: no code copy marked bad", c.label, flips));
    end else begin
      int bad = bad_codes[0] == ecc_codes[1] ? 1 : 0;
      foreach (after[i]) begin
        bit on_bad = after[i].code_id == ecc_codes[bad];
        if (on_bad && c.memory != ECC_MEM_T1_CODE && after[i].status == ST_OK)
          tb_error($sformatf("%s: %s on the bad copy of code %0d completed OK", c.label,
                             after[i].describe(), ecc_codes[bad]));
        if (!on_bad && after[i].status != ST_OK)
          tb_error($sformatf("%s: %s on the good code completed %s", c.label, after[i].describe(),
                             status_name(after[i].status)));
      end
    end
  end
  if (c.code_copy || c.memory == ECC_MEM_T2_CODE)
    for (int code = 0; code < 2; code++) ecc_reload(ecc_codes[code], 1, ctrl);
  $display("ram-ecc: %s, %0d flipped bits in %s (bits %0d %0d): %0d jobs, %0d events, IRQ_STATUS %08x",
           c.label, flips, name, bit_a, bit_b, ecc_jobs.size() - first_job, events, irq_status);
endtask

// The code table's entries are read by the broadcast only: a single flip is corrected and counted
// in CODE_ECC, two flips refuse the code with reason 7 until the entry is written again.
task automatic ecc_code_table_case(int flips);
  int rams[$];
  int ram;
  int bit_a;
  int bit_b;
  int fault;
  logic [31:0] ctrl;
  logic [31:0] counts;
  logic [31:0] irq_status;
  int id = ecc_codes[1];
  ecc_find("u_code_table.u_master", rams);
  if (rams.size() != 1) begin
    tb_error($sformatf("code table: %0d RAMs named *u_code_table.u_master*", rams.size()));
    return;
  end
  ram = rams[0];
  if (!ecc_pick_bits(ram, 0, flips, bit_a, bit_b)) return;
  ecc_disable(id);
  fw_write_code(id, slot_code[id]);
  u_apb.write_ok(REG_CODE_ECC + 16'(32 * id), 0);
  u_apb.write_ok(REG_IRQ_STATUS, 32'h3FF);
  if (!cel_tb_ram_fault_pkg::ram_flip_on_read(cel_tb_ram_fault_pkg::ram_name(ram), -1, bit_a,
                                               bit_b))
    return;
  fault = ecc_last_fault();
  u_apb.write_ok(code_ctrl_reg(id), 1);
  fw_wait_code(id, ctrl);
  u_apb.read_ok(REG_CODE_ECC + 16'(32 * id), counts);
  u_apb.read_ok(REG_IRQ_STATUS, irq_status);
  if (!(cel_tb_ram_fault_pkg::ram_fault_placed_at(fault) >= 0))
    tb_error("code table: fault never placed by the broadcast");
  if (flips == 1 && (!ctrl[0] || counts[7:0] == 0 || counts[15:8] != 0))
    tb_error($sformatf("code table, one flipped bit: CODE_CTRL %08x CODE_ECC %08x", ctrl, counts));
  if (flips == 2 && (ctrl[0] || !ctrl[2] || ctrl[7:4] != 7 || counts[15:8] == 0 ||
                     !irq_status[IRQ_CODE_REFUSED]))
    tb_error($sformatf("code table, two flipped bits: CODE_CTRL %08x CODE_ECC %08x IRQ_STATUS %08x",
                       ctrl, counts, irq_status));
  $display("ram-ecc: code table entries, %0d flipped bits (bits %0d %0d): CODE_CTRL %08x CODE_ECC %08x",
           flips, bit_a, bit_b, ctrl, counts);

  // the repaired code carries jobs again
  if (flips == 2) ecc_reload(id, 1, ctrl);
  begin
    int first_job = ecc_jobs.size();
    ecc_round(ECC_MIXED, mask_of(ST_OK));
    for (int i = first_job; i < ecc_jobs.size(); i++)
      if (ecc_jobs[i].status != ST_OK)
        tb_error($sformatf("code table, %0d flipped bits: %s completed %s after the load", flips,
                           ecc_jobs[i].describe(), status_name(ecc_jobs[i].status)));
  end
endtask

// A double flip in a tier-1 edge word in the middle of the pass of a decode, not at its start.
task automatic ecc_edge_mid_decode();
  int ram;
  bit placed;
  int bit_a;
  int bit_b;
  int fault;
  int events;
  int bad_codes[$];
  int first_job = ecc_jobs.size();
  int engine;
  logic [31:0] irq_status;
  string name;
  if (!ecc_pick_ram("mid-decode", "u_t1_engine.u_edges.", ram, name)) return;
  engine = ecc_index(name, "g_t1[");
  if (!ecc_pick_bits(ram, 1, 2, bit_a, bit_b)) return;
  ecc_log_clear();
  ecc_arm(ECC_AFTER_PASS0, ram, cel_tb_ram_fault_pkg::ram_depth(ram) / 2, bit_a, bit_b, fault);
  if (fault < 0) return;
  ecc_until_placed("mid-decode", name, fault, ECC_READS, mask_of(ST_OK) | mask_of(ST_UNCORRECTABLE),
                   0, 0, placed);
  if (!placed) return;
  wait_cycles(300);
  u_apb.read_ok(REG_IRQ_STATUS, irq_status);
  ecc_log_scan(LOG_ECC_UNCORRECTABLE, ECC_MEM_T1_EDGE + engine, 1, -1, events, bad_codes);
  if (!irq_status[6] || events == 0)
    tb_error($sformatf("mid-decode: edge word %0d of %s, IRQ_STATUS %08x, %0d events for memory %0d",
                       cel_tb_ram_fault_pkg::ram_depth(ram) / 2, name, irq_status, events,
                       ECC_MEM_T1_EDGE + engine));
  $display("ram-ecc: mid-decode double flip in %s word %0d: %0d jobs, %0d UNCORRECTABLE, %0d events",
           name, cel_tb_ram_fault_pkg::ram_depth(ram) / 2, ecc_jobs.size() - first_job,
           ecc_count(first_job, ST_UNCORRECTABLE), events);
endtask

// A double flip in word 0 of a code in one tier-1 engine's copy, placed on the first read of that
// word after the engine has begun a frame, which is at the start of a later pass or decode. The
// engine must mark the copy bad and fail the decode, and no assertion may fire on the way.
// A single flip in the column starts, which every frame reads at its setup, marks that start.
task automatic ecc_code_word_mid_decode();
  int starts[$];
  bit placed;
  int ram;
  int engine;
  int bit_a;
  int bit_b;
  int bit_m;
  int marker;
  int fault;
  int events;
  int bad_codes[$];
  int first_job = ecc_jobs.size();
  int word = ecc_codes[0] * NB_MAX;
  logic [31:0] irq_status;
  logic [31:0] ctrl;
  string name;
  if (!ecc_pick_ram("mid-decode code word", "u_t1_engine.u_code.u_words", ram, name)) return;
  engine = ecc_index(name, "g_t1[");
  for (int i = 0; i + 8 <= name.len(); i++)
    if (name.substr(i, i + 7) == ".u_words") ecc_find({name.substr(0, i - 1), ".u_starts"}, starts);
  if (starts.size() != 1) begin
    tb_error($sformatf("mid-decode code word: %0d start memories beside %s", starts.size(), name));
    return;
  end
  if (!ecc_pick_bits(ram, 0, 2, bit_a, bit_b)) return;
  bit_m = rng.range(0, cel_tb_ram_fault_pkg::ram_width(starts[0]) - 1);
  ecc_log_clear();
  if (!cel_tb_ram_fault_pkg::ram_flip_on_read(cel_tb_ram_fault_pkg::ram_name(starts[0]), -1, bit_m,
                                               -1))
    return;
  marker = ecc_last_fault();
  fault = marker + 1;
  fork
    begin
      while (!(cel_tb_ram_fault_pkg::ram_fault_placed_at(marker) >= 0)) @(posedge clk);
      repeat (16) @(posedge clk);
      void'(cel_tb_ram_fault_pkg::ram_flip_on_read(name, word, bit_a, bit_b));
    end
  join_none
  ecc_until_placed("mid-decode code word", name, fault, ECC_READS,
                   mask_of(ST_OK) | mask_of(ST_UNCORRECTABLE), 0, 0, placed);
  if (!placed) return;
  wait_cycles(300);
  u_apb.read_ok(REG_IRQ_STATUS, irq_status);
  ecc_log_scan(LOG_ECC_UNCORRECTABLE, ECC_MEM_T1_CODE + engine, 1, -1, events, bad_codes);
  if (!irq_status[6] || events == 0 || bad_codes.size() == 0 || bad_codes[0] != ecc_codes[0])
    tb_error($sformatf("mid-decode code word: word %0d of %s, IRQ_STATUS %08x, %0d events for memory %0d, %0d copies marked bad",
                       word, name, irq_status, events, ECC_MEM_T1_CODE + engine,
                       bad_codes.size()));
  for (int code = 0; code < 2; code++) ecc_reload(ecc_codes[code], 1, ctrl);
  $display("ram-ecc: mid-decode double flip in %s word %0d (bits %0d %0d): %0d jobs, %0d UNCORRECTABLE, %0d events",
           name, word, bit_a, bit_b, ecc_jobs.size() - first_job,
           ecc_count(first_job, ST_UNCORRECTABLE), events);
endtask

// codes, pages on both, noisy dies for decodes, and the relaxed ladder case for tier 2
task automatic ecc_setup();
  ladder_case_t cases[$];
  int code_ids[$];
  reads_watched = 1;
  start_test(6, 5, 6);
  fw_load_code(ecc_codes[0], code_file("code_mb9.txt"));
  fw_load_code(ecc_codes[1], code_file("code_mb16.txt"));
  fw_read_tables();
  for (int code = 0; code < 2; code++) begin
    cel_tb_job written[$];
    code_ids = '{ecc_codes[code]};
    fw_write_pages(4 * NUM_CHANNELS, code_ids, 0, 5, written);
    foreach (written[i]) ecc_sources[code].push_back(written[i]);
  end
  for (int c = 0; c < NUM_CHANNELS; c++)
    for (int d = 0; d < 6; d++) flash[c].retention[d] = 40.0;
  load_ladder_cases(cases);
  foreach (cases[i]) begin
    if (cases[i].name == "relaxed") begin
      ecc_ladder = cases[i];
      ladder_program(cases[i], ecc_ladder_source);
    end
  end
  fw_drain(400_000);
  if (ecc_ladder_source == null) tb_error("ladder cases without the relaxed case");
endtask

function automatic ecc_class_t ecc_class(string label, string part, bit parity, int memory,
                                         int memory_span, int work, bit code_copy = 0,
                                         int double_status = -1, int memory_alt = -1,
                                         bit may_miscorrect = 0, int placement = ECC_ON_READ,
                                         string index_prefix = "");
  ecc_class_t c;
  c.index_prefix = index_prefix;
  c.may_miscorrect = may_miscorrect;
  c.placement = placement;
  c.memory_alt = memory_alt;
  c.label = label;
  c.part = part;
  c.parity = parity;
  c.memory = memory;
  c.memory_span = memory_span;
  c.work = work;
  c.code_copy = code_copy;
  c.double_status = double_status;
  return c;
endfunction

function automatic void ecc_classes(ref ecc_class_t classes[$]);
  classes.delete();
  classes.push_back(ecc_class("frame buffer", "u_frame_buf.g_bank", 0, 0, FB_STREAMS, ECC_READS));
  // the high edge words of a bank are used only by codes of more than 88 packed cycles
  classes.push_back(ecc_class("tier-1 edge memory", "u_t1_engine.u_edges.", 1, ECC_MEM_T1_EDGE, 1,
                              ECC_READS, 0, -1, -1, 0, ECC_AFTER_PASS0, "g_t1["));
  // an error read by the unload passes the decode as converged and fails the checker's re-check
  classes.push_back(ecc_class("tier-1 channel and decision memory", "u_t1_engine.u_mem", 1,
                              ECC_MEM_T1_FRAME, 1, ECC_READS, 0, -1, -1, 1, ECC_ON_READ, "g_t1["));
  classes.push_back(ecc_class("encoder code copy", "u_encoder.u_colmem", 0, ECC_MEM_ENC_CODE, 1,
                              ECC_WRITES, 1, ST_ECC_ERROR));
  classes.push_back(ecc_class("precheck code copy", "u_precheck.u_code", 0, ECC_MEM_PRECHECK_CODE,
                              1, ECC_READS, 1, ST_ECC_ERROR));
  classes.push_back(ecc_class("checker code copy", "u_out_check.u_syndrome.u_colmem", 0,
                              ECC_MEM_CHECKER_CODE, 1, ECC_READS, 1));
  classes.push_back(ecc_class("tier-1 code copy", "u_t1_engine.u_code.u_words", 0, ECC_MEM_T1_CODE,
                              1, ECC_READS, 1, -1, -1, 0, ECC_ON_READ, "g_t1["));
  classes.push_back(ecc_class("tier-2 code copy", "u_t2_engine.u_code_copy.g_code[0]", 0,
                              ECC_MEM_T2_CODE, 1, ECC_LADDER));
  classes.push_back(ecc_class("encoder output buffer", "u_encoder.g_chan", 0, ECC_MEM_ENC_BUFFER, 1,
                              ECC_WRITES, 0, ST_ECC_ERROR));
  classes.push_back(ecc_class("job dispatch entries", "u_job_mgr.u_dispatch.u_jobs", 0, ECC_MEM_JOBS,
                              1, ECC_MIXED, 0, ST_ECC_ERROR));
  classes.push_back(ecc_class("job time stamps", "u_job_mgr.u_table.u_stamps", 0, ECC_MEM_STAMPS, 1,
                              ECC_MIXED, 0, ST_ECC_ERROR, -1, 0, ECC_IN_FLIGHT));
  classes.push_back(ecc_class("sequencer context table", "u_recovery_seq.u_ctx_ram", 0,
                              ECC_MEM_SEQ_CONTEXT, 1, ECC_READS, 0, ST_ECC_ERROR, -1, 0,
                              ECC_LIVE_SLOT));
  classes.push_back(ecc_class("sequencer state table", "u_recovery_seq.u_state_ram", 0,
                              ECC_MEM_SEQ_STATE, 1, ECC_READS, 0, ST_ECC_ERROR, -1, 0,
                              ECC_LIVE_SLOT));
  classes.push_back(ecc_class("sequencer hold table", "u_recovery_seq.u_hold_ram", 0,
                              ECC_MEM_SEQ_HOLD, 1, ECC_READS, 0, ST_ECC_ERROR, -1, 0,
                              ECC_LIVE_SLOT));
  // the pending reads of each channel are held in RAM in the large build only
  if (NUM_CHANNELS > 2)
    classes.push_back(ecc_class("sequencer pending-read FIFO", "u_pending.u_fifo", 0,
                                ECC_MEM_SEQ_PENDING, 1, ECC_QUEUED, 0, ST_ECC_ERROR, -1, 0,
                                ECC_ON_READ, "g_channel["));
  classes.push_back(ecc_class("tier-2 APP memory", "u_app.g_part", 0, ECC_MEM_T2_APP, 1,
                              ECC_LADDER));
  classes.push_back(ecc_class("tier-2 message memory", "u_store.g_part", 0, ECC_MEM_T2_MESSAGE, 1,
                              ECC_LADDER));
  classes.push_back(ecc_class("tier-2 hard-decision memory", "u_hard.g_part", 0, ECC_MEM_T2_HARD, 1,
                              ECC_LADDER));
  classes.push_back(ecc_class("tier-2 edge FIFO", "u_t2_engine.u_fifo", 0, ECC_MEM_T2_EDGE_FIFO, 1,
                              ECC_LADDER));
  // the replay queue is a RAM only where its depth and width exceed the FIFO's flop limit
  begin
    int rams[$];
    ecc_find("u_t2_engine.u_sched.u_replay", rams);
    if (rams.size() != 0)
      classes.push_back(ecc_class("tier-2 replay queue", "u_t2_engine.u_sched.u_replay", 0,
                                  ECC_MEM_T2_REPLAY, 1, ECC_LADDER));
    else
      $display("ram-ecc: the tier-2 replay queue is held in flops, which the RAM hook cannot reach");
  end
endfunction

// cases whose label contains one of the comma-separated parts of +ECC_CLASS, all without it
function automatic bit ecc_selected(string label, string only);
  int start = 0;
  if (only == "") return 1;
  for (int i = 0; i <= only.len(); i++)
    if (i == only.len() || only[i] == ",") begin
      if (i > start && ecc_has(label, only.substr(start, i - 1))) return 1;
      start = i + 1;
    end
  return 0;
endfunction

task automatic test_ram_ecc();
  ecc_class_t classes[$];
  string only;
  ecc_setup();
  ecc_classes(classes);
  if (!$value$plusargs("ECC_CLASS=%s", only)) only = "";
  foreach (classes[i]) begin
    if (!ecc_selected(classes[i].label, only)) continue;
    ecc_class_case(classes[i], 1);
    ecc_class_case(classes[i], 2);
  end
  if (ecc_selected("code table entries", only)) begin
    ecc_code_table_case(1);
    ecc_code_table_case(2);
  end
  if (ecc_selected("mid-decode edge", only)) ecc_edge_mid_decode();
  if (ecc_selected("mid-decode code word", only)) ecc_code_word_mid_decode();
endtask

// earliest cycle at which a fault of the hook was placed, -1 before the first
function automatic longint ecc_first_placed();
  longint first = -1;
  for (int i = 0; i < cel_tb_ram_fault_pkg::ram_fault_count(); i++) begin
    longint at = cel_tb_ram_fault_pkg::ram_fault_placed_at(i);
    if (at >= 0 && (first < 0 || at < first)) first = at;
  end
  return first;
endfunction

// Random single and double flips in random RAMs of the design over a mixed run of reads and writes
// on two codes, with every code broadcast again between batches. Each completion must be OK with
// exact data (codewords checked after the run) or carry an error status; a page is read only once
// its write has completed OK. A flipped word can make a decode converge to a wrong codeword, which
// the checker rejects with the miscorrection flag before the ladder goes on, so a read may carry
// the flag once a fault has been placed. Its data are still checked when it ends OK.
task automatic test_ram_ecc_sweep();
  int batches = sectors(24);
  int placed[2] = '{0, 0};
  int flagged[3] = '{0, 0, 0};
  int read_allowed = mask_of(ST_OK) | mask_of(ST_UNCORRECTABLE) | mask_of(ST_ECC_ERROR);
  int write_allowed = mask_of(ST_OK) | mask_of(ST_ECC_ERROR);
  logic [31:0] ctrl;
  ecc_setup();
  begin
    int engine_rams[$];
    ecc_find("u_t1_engine.", engine_rams);
    if (engine_rams.size() == 0) tb_error("sweep: no tier-1 engine RAM in the fault hook's registry");
  end
  for (int n = 0; n < batches; n++) begin
    int first_job = ecc_jobs.size();
    int first_fault = cel_tb_ram_fault_pkg::ram_fault_count();
    int faults = rng.range(1, 4);
    for (int k = 0; k < faults; k++) begin
      int ram = rng.below(cel_tb_ram_fault_pkg::ram_count());
      string name = cel_tb_ram_fault_pkg::ram_name(ram);
      int stored = cel_tb_ram_fault_pkg::ram_width(ram);
      int flips = rng.range(1, 2);
      int bit_a = rng.range(0, stored - 1);
      int bit_b = -1;
      // two flips in one check group where the stored width has a layout, else anywhere
      if (flips == 2) begin
        bit parity = ecc_has(name, "u_t1_engine.u_edges") || ecc_has(name, "u_t1_engine.u_mem");
        int width = ecc_data_width(stored, parity);
        if (width > 0 && (!parity || width > 64)) void'(ecc_pick_bits(ram, parity, 2, bit_a, bit_b));
        else if (stored > 1) do bit_b = rng.range(0, stored - 1); while (bit_b == bit_a);
        else flips = 1;
      end
      void'(cel_tb_ram_fault_pkg::ram_flip_at(
          name, rng.below(cel_tb_ram_fault_pkg::ram_depth(ram)), bit_a, bit_b,
          cycle + 64'(rng.range(10, 3000))));
      placed[flips-1]++;
    end
    ecc_submit_reads(0, NUM_CHANNELS, read_allowed);
    ecc_submit_writes(1, NUM_CHANNELS, write_allowed);
    ecc_submit_reads(1, NUM_CHANNELS, read_allowed);
    ecc_submit_writes(0, NUM_CHANNELS, write_allowed);
    for (int i = first_job; i < ecc_jobs.size(); i++)
      if (ecc_jobs[i].opcode == OP_READ) ecc_jobs[i].may_miscorrect = 1;
    fw_doorbells();
    fw_drain(400_000);

    for (int i = first_fault; i < cel_tb_ram_fault_pkg::ram_fault_count(); i++)
      $display("ram-ecc-sweep: batch %0d, %s", n, cel_tb_ram_fault_pkg::cel_ram_fault_describe(i));

    // the miscorrection flag only after a placed fault
    for (int i = first_job; i < ecc_jobs.size(); i++) begin
      cel_tb_job job = ecc_jobs[i];
      longint earliest = ecc_first_placed();
      if (job.opcode != OP_READ || job.completions == 0 || !job.cpl_flags[2]) continue;
      if (earliest < 0 || longint'(job.cpl_cycle) < earliest)
        tb_error($sformatf("sweep: %s completed %s with the miscorrection flag before any fault",
                           job.describe(), status_name(job.status)));
      case (job.status)
        ST_OK: flagged[0]++;
        ST_UNCORRECTABLE: flagged[1]++;
        default: flagged[2]++;
      endcase
    end

    // written pages that completed OK are read in later batches
    for (int i = first_job; i < ecc_jobs.size(); i++)
      if (ecc_jobs[i].opcode == OP_WRITE && ecc_jobs[i].status == ST_OK)
        ecc_sources[ecc_jobs[i].code_id == ecc_codes[1] ? 1 : 0].push_back(ecc_jobs[i]);

    // every copy is repaired; a broadcast refused for a flipped table entry is loaded again
    for (int code = 0; code < 2; code++) begin
      ecc_reload(ecc_codes[code], 0, ctrl);
      if (!ctrl[0]) ecc_reload(ecc_codes[code], 1, ctrl);
    end
    ecc_log_clear();
  end
  wait_cycles(4000);
  $display("ram-ecc-sweep: %0d batches, %0d single and %0d double faults, %0d jobs: OK %0d, UNCORRECTABLE %0d, ECC_ERROR %0d",
           batches, placed[0], placed[1], ecc_jobs.size(), ecc_count(0, ST_OK),
           ecc_count(0, ST_UNCORRECTABLE), ecc_count(0, ST_ECC_ERROR));
  $display("ram-ecc-sweep: miscorrection flag on %0d OK, %0d UNCORRECTABLE and %0d other reads",
           flagged[0], flagged[1], flagged[2]);
endtask
