// write jobs aborted in rounds behind a codeword that channel 0 does not take, then a read of an
// idle channel behind them on the same ring

// channel 0 while the rounds run: accepted beats and cycles without a beat presented
bit room_watch = 0;
int room_beats = 0;
int room_idle = 0;

always @(posedge clk)
  if (rst_n && room_watch) begin
    if (wr_tvalid[0] && wr_tready[0]) room_beats++;
    if (!wr_tvalid[0]) room_idle++;
  end

// Polls STATUS until the jobs-active count reaches target, or until it has not risen for gap
// cycles. Also returns the longest wait for a rise, the first counted from the call.
task automatic room_wait_active(int from, int target, int gap, output int active,
                                output logic [31:0] status, output longint unsigned last_rise,
                                output int longest);
  int previous = from;
  last_rise = cycle;
  longest = 0;
  do begin
    u_apb.read_ok(REG_STATUS, status);
    active = kill_jobs_active(status);
    if (active != previous) begin
      if (active > previous && int'(cycle - last_rise) > longest)
        longest = int'(cycle - last_rise);
      previous = active;
      last_rise = cycle;
    end
  end while (active < target && cycle - last_rise <= gap);
endtask

task automatic room_ring_state(output int head, output logic [31:0] status);
  logic [31:0] value;
  u_apb.read_ok(sq_reg(RING_HOST, SQ_HEAD), value);
  head = int'(value[11:0]);
  u_apb.read_ok(REG_STATUS, status);
endtask

task automatic test_kill_queue_room();
  localparam int HELD = 8;
  // A fetch of four descriptors takes at most about 100 cycles on the bench's bus (60 cycles of
  // latency, then its beats with gaps), and a checked descriptor takes a slot every other cycle.
  // So while a slot is free the count must rise within 500 cycles, a margin of five.
  localparam int GAP = 500;
  int batch_size = NUM_CHANNELS > 2 ? 64 : 16;
  int rounds = 3 * JOB_SLOTS / batch_size;
  int hold_high = NUM_CHANNELS > 2 ? 196 : 136;
  int channel = NUM_CHANNELS - 1;
  cel_tb_job source;
  cel_tb_job alone;
  cel_tb_job late;
  cel_tb_job held[$];
  cel_tb_job reads[$];
  logic [31:0] status;
  longint unsigned last_rise;
  longint unsigned last_cpl;
  longint unsigned request_at;
  int alone_request;
  int alone_done;
  int request_bound;
  int done_bound;
  int active;
  int head;
  int longest;
  int slowest = 0;
  int aborted = 0;
  int done_rounds = 0;
  bit stuck = 0;
  reads_watched = 1;
  start_test(8, 8, 8);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();
  cfg.wr_ready_pct[0] = 0;
  cfg.wr_stall_pct[0] = 0;

  // page for the read, and the time of a read alone
  source = new_write(RING_HOST, 0, channel, 0, 16);
  fw_submit(source);
  fw_drain(100_000);
  alone = new_read(RING_HOST, source);
  reads.push_back(alone);
  kill_watch_requests(channel);
  fw_submit(alone);
  kill_wait_request(channel, 20_000);
  kill_wait_completion(alone, 100_000);
  if (kill_request_seen[channel] == 0 || alone.completions == 0) begin
    tb_error($sformatf("%s alone: request at %0d, %0d completions", alone.describe(),
                       kill_request_seen[channel], alone.completions));
    return;
  end
  alone_request = int'(kill_request_seen[channel] - alone.doorbell_cycle);
  alone_done = int'(alone.cpl_cycle - alone.doorbell_cycle);
  request_bound = alone_request + 500;
  done_bound = 2 * alone_done + 2000;

  // eight writes held on channel 0, the first presented
  for (int i = 0; i < HELD; i++) begin
    cel_tb_job job = new_write(RING_HOST, 0, 0, i % DIES_PER_CHANNEL, 8 * (i % 3));
    held.push_back(job);
    fw_place(job);
  end
  fw_doorbell(RING_HOST);
  for (int waited = 0; waited < 20_000 && !held[0].packet_open; waited++) wait_cycles(1);
  room_wait_active(0, HELD, 20_000, active, status, last_rise, longest);
  if (!held[0].packet_open || !wr_tvalid[0] || active != HELD) begin
    tb_error($sformatf("%s presented %0d, o_wr_tvalid[0] %0d, STATUS %08x shows %0d jobs active, expected %0d",
                       held[0].describe(), held[0].packet_open, wr_tvalid[0], status, active,
                       HELD));
    return;
  end
  room_beats = 0;
  room_idle = 0;
  room_watch = 1;

  // rounds: all taken, then all aborted
  for (int round = 0; round < rounds; round++) begin
    cel_tb_job batch[$];
    int target = HELD + batch_size;
    int ended = 0;
    longint unsigned doorbell;
    for (int i = 0; i < batch_size; i++) begin
      cel_tb_job job = new_write(RING_HOST, 0, rng.below(NUM_CHANNELS), rng.below(DIES_PER_CHANNEL),
                                 8 * rng.range(0, 8));
      batch.push_back(job);
      fw_place(job);
    end
    fw_doorbell(RING_HOST);
    doorbell = cycle;
    room_wait_active(HELD, target, GAP, active, status, last_rise, longest);
    if (longest > slowest) slowest = longest;
    if (active != target) begin
      room_ring_state(head, status);
      tb_error($sformatf("round %0d of %0d, after %0d aborted jobs: STATUS %08x shows %0d jobs active %0d cycles after the doorbell, expected %0d (%0d held, %0d submitted); no descriptor taken for %0d cycles with %0d slots free, HSQ_HEAD %0d, tail %0d",
                         round + 1, rounds, aborted, status, active, cycle - doorbell, target, HELD,
                         batch_size, GAP, JOB_SLOTS - active, head, sq_tail[RING_HOST]));
      if (cycle < last_rise + 4000) wait_cycles(int'(last_rise + 4000 - cycle));
      room_ring_state(head, status);
      $display("round %0d: STATUS %08x (%0d jobs active), HSQ_HEAD %0d, %0d cycles after the last descriptor was taken",
               round + 1, status, kill_jobs_active(status), head, cycle - last_rise);
      stuck = 1;
      break;
    end
    room_ring_state(head, status);
    if (head != sq_tail[RING_HOST])
      tb_error($sformatf("round %0d: HSQ_HEAD %0d with every job active, expected the tail %0d",
                         round + 1, head, sq_tail[RING_HOST]));
    foreach (batch[i])
      if (fetched_at(batch[i]) < 0)
        tb_error($sformatf("%s counted active, its descriptor never read", batch[i].describe()));

    foreach (batch[i]) begin
      batch[i].allowed = mask_of(ST_ABORTED);
      batch[i].abort_hit = 1;
      batch[i].abort_cycle = cycle;
      u_apb.write_ok(REG_ABORT_TAG, batch[i].tag);
    end
    foreach (batch[i]) kill_wait_completion(batch[i], 20_000);
    last_cpl = 0;
    foreach (batch[i]) begin
      if (batch[i].completions == 1 && batch[i].status == ST_ABORTED && batch[i].packets == 0)
        ended++;
      else
        tb_error($sformatf("round %0d: %s completed %0d times, %s with %0d packets, expected once ABORTED with none",
                           round + 1, batch[i].describe(), batch[i].completions,
                           status_name(batch[i].status), batch[i].packets));
      if (batch[i].cpl_cycle > last_cpl) last_cpl = batch[i].cpl_cycle;
    end
    aborted += ended;
    for (int waited = 0; waited < 2000 && active != HELD; waited += 16) begin
      u_apb.read_ok(REG_STATUS, status);
      active = kill_jobs_active(status);
      if (active != HELD) wait_cycles(16);
    end
    if (active != HELD)
      tb_error($sformatf("round %0d: STATUS %08x shows %0d jobs active once its aborted jobs completed, expected %0d",
                         round + 1, status, active, HELD));

    // the error log's hold of the posted slots ends before the next round
    if (cycle < last_cpl + hold_high + 100) wait_cycles(int'(last_cpl + hold_high + 100 - cycle));
    done_rounds++;
  end
  if (!stuck && aborted < 3 * JOB_SLOTS)
    tb_error($sformatf("%0d jobs aborted in %0d rounds, expected at least %0d", aborted, done_rounds,
                       3 * JOB_SLOTS));

  // read of an idle channel behind them
  late = new_read(RING_HOST, source);
  reads.push_back(late);
  kill_watch_requests(channel);
  fw_submit(late);
  kill_wait_request(channel, request_bound);
  request_at = kill_request_seen[channel];
  if (request_at == 0) begin
    room_ring_state(head, status);
    tb_error($sformatf("%s: no request %0d cycles after its doorbell, expected within %0d (a read alone took %0d); STATUS %08x, HSQ_HEAD %0d, tail %0d",
                       late.describe(), cycle - late.doorbell_cycle, request_bound, alone_request,
                       status, head, sq_tail[RING_HOST]));
  end else begin
    kill_wait_completion(late, int'(late.doorbell_cycle + done_bound - cycle));
    if (late.completions == 0)
      tb_error($sformatf("%s: requested %0d cycles after its doorbell, no completion within %0d (a read alone took %0d)",
                         late.describe(), request_at - late.doorbell_cycle, done_bound,
                         alone_done));
  end

  // channel 0 sends again: the eight writes once each, with their codewords
  room_watch = 0;
  if (room_beats != 0 || room_idle != 0)
    tb_error($sformatf("channel 0 took %0d beats and presented none for %0d cycles while held, expected 0 and 0",
                       room_beats, room_idle));
  foreach (held[i])
    if (held[i].packets != 0 || held[i].completions != 0)
      tb_error($sformatf("%s sent %0d packets and completed %0d times while channel 0 was held",
                         held[i].describe(), held[i].packets, held[i].completions));
  cfg.wr_ready_pct[0] = 100;
  fw_drain(400_000);
  foreach (held[i])
    if (held[i].completions != 1 || held[i].status != ST_OK ||
        held[i].packets != FRAMES_PER_SECTOR)
      tb_error($sformatf("%s completed %0d times, %s with %0d packets, expected once OK with %0d",
                         held[i].describe(), held[i].completions, status_name(held[i].status),
                         held[i].packets, FRAMES_PER_SECTOR));
  if (late.completions != 0 && late.status != ST_OK)
    tb_error($sformatf("%s completed %s", late.describe(), status_name(late.status)));
  check_no_late_writes(reads);
  $display("kill-queue-room: %0d of %0d rounds of %0d aborted writes (%0d aborts, JOB_SLOTS %0d), longest wait for a descriptor %0d cycles (bound %0d)",
           done_rounds, rounds, batch_size, aborted, JOB_SLOTS, slowest, GAP);
  if (request_at != 0 && late.completions != 0)
    $display("kill-queue-room: read requested %0d cycles and completed %0d after its doorbell (bounds %0d and %0d)",
             request_at - late.doorbell_cycle, late.cpl_cycle - late.doorbell_cycle,
             request_bound, done_bound);
  else if (late.completions != 0)
    $display("kill-queue-room: read completed %s %0d cycles after its doorbell, once channel 0 was released",
             status_name(late.status), late.cpl_cycle - late.doorbell_cycle);
endtask
