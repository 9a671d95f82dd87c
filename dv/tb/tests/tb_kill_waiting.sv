// jobs killed while no unit holds them: a read whose request the channel never takes, and a write
// job still queued behind a codeword that its channel does not take

// cycle at which a channel first presented a read request from cycle since on, or 0
longint unsigned kill_request_seen[NUM_CHANNELS];
longint unsigned kill_request_since[NUM_CHANNELS];

always @(posedge clk)
  for (int c = 0; c < NUM_CHANNELS; c++)
    if (rst_n && rreq_valid[c] && kill_request_seen[c] == 0 && cycle >= kill_request_since[c])
      kill_request_seen[c] = cycle;

// write responses, to find the post of a completion when nothing else writes
longint unsigned kill_responses[$];

always @(posedge clk) if (rst_n && axi_bvalid && axi_bready) kill_responses.push_back(cycle);

function automatic longint unsigned kill_response_after(longint unsigned since);
  foreach (kill_responses[i]) if (kill_responses[i] >= since) return kill_responses[i];
  return 0;
endfunction

function automatic void kill_watch_requests(int channel);
  kill_request_seen[channel]  = 0;
  kill_request_since[channel] = cycle;
endfunction

task automatic kill_wait_request(int channel, int max_cycles);
  for (int waited = 0; waited < max_cycles && kill_request_seen[channel] == 0; waited++)
    wait_cycles(1);
endtask

task automatic kill_wait_completion(cel_tb_job job, int max_cycles);
  for (int waited = 0; waited < max_cycles && job.completions == 0; waited++) wait_cycles(1);
endtask

function automatic int kill_jobs_active(logic [31:0] status);
  return int'(status[24:16]);
endfunction

// completion of a killed job against the bound of the interface chapter
function automatic void kill_check_bound(cel_tb_job job, longint unsigned killed, string scene);
  if (job.completions == 0)
    tb_error($sformatf("%s %s: no completion %0d cycles after the kill at %0d, bound %0d",
                       job.describe(), scene, cycle - killed, killed, LADDER_KILL_BOUND));
  else if (job.cpl_cycle > killed + LADDER_KILL_BOUND)
    tb_error($sformatf("%s %s: completed %s %0d cycles after the kill at %0d, bound %0d",
                       job.describe(), scene, status_name(job.status), job.cpl_cycle - killed,
                       killed, LADDER_KILL_BOUND));
endfunction

// writes to the buffers of a read since its doorbell
function automatic int kill_buffer_writes(cel_tb_job job);
  return mem.touches(job.data_addr, job.data_addr + SECTOR_BYTES, job.doorbell_cycle, 1) +
      mem.touches(job.meta_addr, job.meta_addr + META_MAX_BYTES, job.doorbell_cycle, 1) +
      mem.touches(job.soft_addr, job.soft_addr + job.soft_bytes(), job.doorbell_cycle, 1);
endfunction

// A read on a channel that never takes its request is aborted, or times out. Its completion is
// due within the bound of the interface chapter from the kill, because no plane of it is in
// transfer and it issued no write. A channel reset must not complete it again, and once the
// channel takes requests again its planes are absorbed without a data write.
task automatic kill_untaken_read(cel_tb_job source, cel_tb_job next_source, bit timeout,
                                 ref cel_tb_job reads[$]);
  cel_tb_job victim = new_read(RING_HOST, source);
  cel_tb_job next;
  int channel = source.channel;
  int prescale = 255;
  int ticks = 12;
  longint unsigned killed;
  longint unsigned after_reset;
  int cpl_before_reset;
  int writes;
  string what = timeout ? "timed-out" : "aborted";

  cfg.rreq_ready_pct[channel] = 0;
  victim.allowed = mask_of(timeout ? ST_TIMEOUT : ST_ABORTED);
  reads.push_back(victim);
  if (timeout) begin
    u_apb.write_ok(REG_TIMEOUT_PRESCALE, prescale);
    u_apb.write_ok(REG_TIMEOUT_HOST, ticks);
  end
  kill_watch_requests(channel);
  fw_submit(victim);
  kill_wait_request(channel, 20_000);
  if (kill_request_seen[channel] == 0)
    tb_error($sformatf("%s: no read request presented on channel %0d", victim.describe(), channel));

  // the kill: an abort 300 cycles after the request, or the expiry of the host timeout, counted
  // from the first descriptor read with one tick added for the phase of the tick counter
  if (timeout) begin
    killed = longint'(fetched_at(victim)) + longint'(ticks + 1) * (prescale + 1);
    if (killed > cycle) kill_wait_completion(victim, int'(killed - cycle));
    kill_wait_completion(victim, LADDER_KILL_BOUND + 1000);
  end else begin
    wait_cycles(300);
    victim.abort_hit = 1;
    victim.abort_cycle = cycle;
    u_apb.write_ok(REG_ABORT_TAG, victim.tag);
    killed = victim.abort_cycle;
    kill_wait_completion(victim, LADDER_KILL_BOUND + 1000);
  end
  kill_check_bound(victim, killed,
                   $sformatf("on channel %0d with its request never taken (presented at %0d)",
                             channel, kill_request_seen[channel]));

  // a channel reset completes nothing a second time
  cpl_before_reset = victim.completions;
  u_apb.write_ok(REG_CHAN_RESET, 32'(1) << channel);
  after_reset = cycle;
  wait_cycles(2000);
  if (victim.completions != cpl_before_reset)
    $display("%s: completed %s %0d cycles after CHAN_RESET of channel %0d", victim.describe(),
             status_name(victim.status), victim.cpl_cycle - after_reset, channel);
  else if (victim.completions == 0)
    $display("%s: still no completion 2000 cycles after CHAN_RESET of channel %0d",
             victim.describe(), channel);

  // the channel takes requests again; the old request may be taken and its planes absorbed
  cfg.rreq_ready_pct[channel] = 100;
  kill_wait_completion(victim, 20_000);
  wait_cycles(6000);
  if (victim.completions == 0)
    tb_error($sformatf("%s: no completion even once the channel took requests", victim.describe()));
  else
    $display("kill of a read with its request never taken (%s): completed %s %0d cycles after the kill",
             what, status_name(victim.status), longint'(victim.cpl_cycle) - longint'(killed));
  writes = kill_buffer_writes(victim);
  if (writes != 0)
    tb_error($sformatf("%s: %0d writes to its buffers after a kill before any data", victim.describe(),
                       writes));
  if (timeout) u_apb.write_ok(REG_TIMEOUT_HOST, 0);

  // a new read on the channel returns its own page
  next = new_read(RING_HOST, next_source);
  reads.push_back(next);
  fw_submit(next);
  fw_drain(100_000);
  if (next.status != ST_OK)
    tb_error($sformatf("%s after the kill completed %s", next.describe(), status_name(next.status)));
endtask

// Every job slot is taken by write jobs held behind a codeword that channel 0 does not take, and a
// read of another channel waits for a slot. An abort of the last write, which is still queued in
// the job manager, completes it, and its slot is given to the read once the error log's hold after
// the post has passed (99 to 196 cycles, 69 to 136 in the small build). The post is the response
// to the completion write, and the slot grant is seen as the read's request on its channel. The
// grant-to-request time is at most that of a read
// submitted alone on the idle block, from its first descriptor read to its request.
task automatic kill_queued_write(cel_tb_job source, ref cel_tb_job reads[$]);
  int hold_low = NUM_CHANNELS > 2 ? 99 : 69;
  int hold_high = NUM_CHANNELS > 2 ? 196 : 136;
  cel_tb_job alone = new_read(RING_HOST, source);
  cel_tb_job waiting;
  cel_tb_job held[$];
  cel_tb_job victim;
  logic [31:0] status;
  longint unsigned latency;
  longint unsigned post;
  longint unsigned low;
  longint unsigned high;
  int active;
  int sent;
  int channel = source.channel;

  // grant-to-request time of a read alone
  kill_watch_requests(channel);
  reads.push_back(alone);
  fw_submit(alone);
  kill_wait_request(channel, 20_000);
  latency = 0;
  if (kill_request_seen[channel] == 0 || fetched_at(alone) < 0)
    tb_error($sformatf("%s alone: no descriptor read or no request", alone.describe()));
  else latency = kill_request_seen[channel] - longint'(fetched_at(alone));
  fw_drain(100_000);

  // every slot taken by write jobs on channel 0, the first one presented
  cfg.wr_ready_pct[0] = 0;
  cfg.wr_stall_pct[0] = 0;
  for (int i = 0; i < JOB_SLOTS; i++) begin
    cel_tb_job job = new_write(RING_HOST, 0, 0, i % DIES_PER_CHANNEL, 0);
    held.push_back(job);
    fw_place(job);
    if (i % 16 == 15) fw_doorbell(RING_HOST);
  end
  fw_doorbell(RING_HOST);
  active = 0;
  for (int waited = 0; waited < 200_000 && active != JOB_SLOTS; waited += 64) begin
    wait_cycles(64);
    u_apb.read_ok(REG_STATUS, status);
    active = kill_jobs_active(status);
  end
  if (active != JOB_SLOTS)
    tb_error($sformatf("STATUS shows %0d jobs active with %0d write jobs held, expected %0d", active,
                       JOB_SLOTS, JOB_SLOTS));
  for (int waited = 0; waited < 20_000 && !held[0].packet_open; waited++) wait_cycles(1);
  if (!wr_tvalid[0] || !held[0].packet_open)
    tb_error($sformatf("%s not presented on channel 0", held[0].describe()));

  // the read waits for a slot
  kill_watch_requests(channel);
  waiting = new_read(RING_HOST, source);
  reads.push_back(waiting);
  fw_submit(waiting);
  wait_cycles(3000);
  if (kill_request_seen[channel] != 0)
    tb_error($sformatf("%s requested at %0d with every slot held", waiting.describe(),
                       kill_request_seen[channel]));

  // abort of the last write, still queued
  victim = held[JOB_SLOTS-1];
  victim.allowed = mask_of(ST_ABORTED);
  victim.abort_hit = 1;
  victim.abort_cycle = cycle;
  u_apb.write_ok(REG_ABORT_TAG, victim.tag);
  kill_wait_completion(victim, 20_000);
  if (victim.completions == 0) begin
    tb_error($sformatf("%s queued behind a held codeword: no completion 20000 cycles after its abort",
                       victim.describe()));
  end else begin
    // the post is the response to the completion write, the only write in flight
    do begin
      wait_cycles(1);
      post = kill_response_after(victim.cpl_cycle);
    end while (post == 0 && cycle < victim.cpl_cycle + 1000);
    if (post == 0) begin
      tb_error($sformatf("no write response after the completion of %s", victim.describe()));
      post = victim.cpl_cycle;
    end
    active = JOB_SLOTS;
    while (active == JOB_SLOTS && cycle < post + hold_low - 8) begin
      u_apb.read_ok(REG_STATUS, status);
      active = kill_jobs_active(status);
    end
    if (active != JOB_SLOTS - 1)
      tb_error($sformatf("STATUS shows %0d jobs active after the post of the abort, expected %0d",
                         active, JOB_SLOTS - 1));
    low = post + hold_low;
    high = post + hold_high + latency + 16;
    while (kill_request_seen[channel] == 0 && cycle < post + 4000) wait_cycles(1);
    if (kill_request_seen[channel] == 0)
      tb_error($sformatf("%s: no slot 4000 cycles after the post of the ABORTED completion of %s (request expected %0d to %0d cycles after it)",
                         waiting.describe(), victim.describe(), hold_low, high - post));
    else if (kill_request_seen[channel] < low || kill_request_seen[channel] > high)
      tb_error($sformatf("%s requested %0d cycles after the post of the aborted write, expected %0d to %0d",
                         waiting.describe(), kill_request_seen[channel] - post, hold_low,
                         high - post));
    else
      $display("kill of a queued write: the waiting read was requested %0d cycles after the post (window %0d to %0d, grant to request at most %0d)",
               kill_request_seen[channel] - post, hold_low, high - post, latency);
  end
  kill_wait_completion(waiting, 20_000);
  if (waiting.completions == 0)
    tb_error($sformatf("%s: no completion while channel 0 is held", waiting.describe()));

  // channel 0 sends again; every write completes once, the aborted one with no codeword
  cfg.wr_ready_pct[0] = 100;
  fw_drain(400_000);
  sent = 0;
  foreach (held[i]) if (held[i].status == ST_OK && held[i].packets == FRAMES_PER_SECTOR) sent++;
  if (victim.status != ST_ABORTED || victim.packets != 0)
    tb_error($sformatf("%s completed %s with %0d packets after its abort while queued",
                       victim.describe(), status_name(victim.status), victim.packets));
  if (sent != JOB_SLOTS - 1)
    tb_error($sformatf("%0d of %0d held writes completed OK with their codewords", sent,
                       JOB_SLOTS - 1));
  if (waiting.status != ST_OK)
    tb_error($sformatf("%s completed %s", waiting.describe(), status_name(waiting.status)));
endtask

task automatic test_kill_waiting();
  cel_tb_job written[$];
  cel_tb_job reads[$];
  int channel = NUM_CHANNELS - 1;
  reads_watched = 1;
  start_test(9, 4, 9);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();
  for (int i = 0; i < 6; i++) begin
    cel_tb_job job = new_write(RING_HOST, 0, i < 4 ? channel : 1, i % 4, 16);
    written.push_back(job);
    fw_place(job);
  end
  fw_doorbell(RING_HOST);
  fw_drain(100_000);

  kill_untaken_read(written[0], written[1], 0, reads);
  kill_untaken_read(written[2], written[3], 1, reads);
  kill_queued_write(written[4], reads);
  check_no_late_writes(reads);
endtask
