// reads killed while a plane of another read on their channel stops in the middle of its transfer

// beats and requests taken on each channel
longint unsigned stall_beats[NUM_CHANNELS];
longint unsigned stall_last_beat[NUM_CHANNELS];
longint unsigned stall_taken[NUM_CHANNELS];

always @(posedge clk)
  for (int c = 0; c < NUM_CHANNELS; c++) begin
    if (rst_n && rd_tvalid[c] && rd_tready[c]) begin
      stall_beats[c]++;
      stall_last_beat[c] = cycle;
    end
    if (rst_n && rreq_valid[c] && rreq_ready[c]) stall_taken[c]++;
  end

// read requests of a job taken by its channel, and how many of them have a first beat
function automatic int stall_requests(cel_tb_job job, output int started);
  int count = 0;
  started = 0;
  foreach (chan_reads[r])
    if (read_of(chan_reads[r], job)) begin
      count++;
      if (chan_reads[r].first_beat != 0) started++;
    end
  return count;
endfunction

task automatic stall_wait_taken(cel_tb_job job, int max_cycles);
  int started;
  for (int waited = 0; waited < max_cycles && stall_requests(job, started) < FRAMES_PER_SECTOR;
       waited++)
    wait_cycles(1);
  if (stall_requests(job, started) != FRAMES_PER_SECTOR)
    tb_error($sformatf("%s: %0d of its %0d read requests taken after %0d cycles", job.describe(),
                       stall_requests(job, started), FRAMES_PER_SECTOR, max_cycles));
endtask

// Read X, on the GC ring with no timeout, has its requests taken first on a channel that starts
// every plane 800 cycles after its request. Read Y of another die then has its requests taken,
// and read Z of a third die presents its request while i_rreq_ready is held low. The first plane
// of X stops after four beats, and 50 cycles later Y and Z are aborted, or their host timeout
// expires. Neither has a plane in transfer or a write, so both are due within the bound of the
// interface chapter from their kill while X's plane stays stopped. X must then complete OK once
// the rest of its plane is sent, and the planes of Y and Z must be absorbed without a write.
task automatic kill_stalled_plane(cel_tb_job sources[$], bit timeout, ref cel_tb_job reads[$]);
  int channel = sources[0].channel;
  int prescale = 255;
  int ticks = 12;
  int kill_status = timeout ? ST_TIMEOUT : ST_ABORTED;
  string what = timeout ? "timed out" : "aborted";
  cel_tb_job stalled = new_read(RING_GC, sources[0]);
  cel_tb_job victims[2];
  cel_tb_job next;
  longint unsigned killed[2];
  longint unsigned beats_before;
  longint unsigned taken_before;
  longint unsigned stopped;
  longint unsigned scene_at;
  longint unsigned last_kill;
  longint unsigned released;
  int started;
  int requested;
  int writes;

  cfg.rreq_ready_pct[channel] = 100;
  cfg.die_serial[channel] = 0;
  for (int die = 0; die < DIES_PER_CHANNEL; die++) cfg.tr_cycles[channel][die] = 800;
  cfg.rd_hold_after[channel] = 4;
  if (timeout) begin
    u_apb.write_ok(REG_TIMEOUT_PRESCALE, prescale);
    u_apb.write_ok(REG_TIMEOUT_HOST, ticks);
    u_apb.write_ok(REG_TIMEOUT_GC, 0);
  end

  // X, then Y, every request taken
  beats_before = stall_beats[channel];
  reads.push_back(stalled);
  fw_submit(stalled);
  stall_wait_taken(stalled, 20_000);
  victims[0] = new_read(RING_HOST, sources[1]);
  victims[1] = new_read(RING_HOST, sources[2]);
  foreach (victims[i]) begin
    victims[i].allowed = mask_of(kill_status);
    reads.push_back(victims[i]);
  end
  fw_submit(victims[0]);
  stall_wait_taken(victims[0], 20_000);

  // Z presented and held
  cfg.rreq_ready_pct[channel] = 0;
  wait_cycles(2);
  taken_before = stall_taken[channel];
  kill_watch_requests(channel);
  fw_submit(victims[1]);
  kill_wait_request(channel, 20_000);
  if (kill_request_seen[channel] == 0)
    tb_error($sformatf("%s: no read request presented on channel %0d", victims[1].describe(),
                       channel));

  // X's first plane stops after four beats
  for (int waited = 0; waited < 20_000 && stall_beats[channel] - beats_before < 4; waited++)
    wait_cycles(1);
  stopped = stall_beats[channel] - beats_before >= 4 ? stall_last_beat[channel] : cycle;
  scene_at = (stopped > kill_request_seen[channel] ? stopped : kill_request_seen[channel]) + 50;
  while (cycle < scene_at) wait_cycles(1);

  // the case as it stands 50 cycles after the stop
  requested = stall_requests(stalled, started);
  if (stall_beats[channel] - beats_before != 4 || rd_tvalid[channel] ||
      requested != FRAMES_PER_SECTOR || started != 1)
    tb_error($sformatf("%s: %0d beats taken on channel %0d, tvalid %b, %0d of its %0d requests started; expected its first plane stopped after 4 beats",
                       stalled.describe(), stall_beats[channel] - beats_before, channel,
                       rd_tvalid[channel], started, requested));
  requested = stall_requests(victims[0], started);
  if (requested != FRAMES_PER_SECTOR || started != 0)
    tb_error($sformatf("%s: %0d requests taken and %0d planes started, expected %0d and none",
                       victims[0].describe(), requested, started, FRAMES_PER_SECTOR));
  requested = stall_requests(victims[1], started);
  if (!rreq_valid[channel] || rreq_ready[channel] || int'(rreq_die[channel]) != victims[1].die ||
      rreq_page[channel][30:0] != victims[1].page[30:0] || requested != 0)
    tb_error($sformatf("channel %0d: request valid %b ready %b die %0d page %08x, %0d taken; expected that of %s presented and none taken",
                       channel, rreq_valid[channel], rreq_ready[channel], rreq_die[channel],
                       rreq_page[channel], requested, victims[1].describe()));
  if (stalled.completions + victims[0].completions + victims[1].completions != 0)
    tb_error($sformatf("%0d of the three reads on channel %0d completed before the kill",
                       stalled.completions + victims[0].completions + victims[1].completions,
                       channel));

  // the kill, by tag or by a host timeout counted from the first descriptor read with one tick
  // added for the phase of the tick counter
  foreach (victims[i]) begin
    if (timeout) begin
      killed[i] = longint'(fetched_at(victims[i])) + longint'(ticks + 1) * (prescale + 1);
      if (fetched_at(victims[i]) < 0 ||
          fetched_at(victims[i]) + longint'(ticks - 1) * (prescale + 1) < scene_at)
        tb_error($sformatf("%s fetched at %0d may time out before %0d, 50 cycles after the stop",
                           victims[i].describe(), fetched_at(victims[i]), scene_at));
    end else begin
      victims[i].abort_hit = 1;
      victims[i].abort_cycle = cycle;
      u_apb.write_ok(REG_ABORT_TAG, victims[i].tag);
      killed[i] = victims[i].abort_cycle;
    end
  end
  last_kill = killed[0] > killed[1] ? killed[0] : killed[1];
  while ((victims[0].completions == 0 || victims[1].completions == 0) &&
         cycle < last_kill + LADDER_KILL_BOUND + 1000)
    wait_cycles(1);

  // X still stopped and Z still held
  if (stall_beats[channel] - beats_before != 4 || stalled.completions != 0)
    tb_error($sformatf("%s: %0d beats taken on channel %0d and %0d completions while its plane was held after 4",
                       stalled.describe(), stall_beats[channel] - beats_before, channel,
                       stalled.completions));
  if (stall_taken[channel] != taken_before)
    tb_error($sformatf("channel %0d took %0d read requests while i_rreq_ready was held low",
                       channel, stall_taken[channel] - taken_before));
  foreach (victims[i]) begin
    kill_check_bound(victims[i], killed[i],
                     $sformatf("%s on channel %0d while the plane of %s stopped after 4 beats at %0d",
                               what, channel, stalled.describe(), stopped));
    if (timeout && victims[i].completions != 0 &&
        victims[i].cpl_cycle < fetched_at(victims[i]) + longint'(ticks - 1) * (prescale + 1))
      tb_error($sformatf("%s timed out %0d cycles after its first descriptor read, %0d ticks of %0d cycles set",
                         victims[i].describe(), victims[i].cpl_cycle - fetched_at(victims[i]),
                         ticks, prescale + 1));
  end

  // the rest of X's plane
  cfg.rd_hold_after[channel] = -1;
  released = cycle;
  kill_wait_completion(stalled, 20_000);
  if (stalled.completions == 0 || stalled.status != ST_OK)
    tb_error($sformatf("%s: %s %0d cycles after the rest of its plane was released, expected OK",
                       stalled.describe(),
                       stalled.completions == 0 ? "no completion" : status_name(stalled.status),
                       cycle - released));
  foreach (victims[i]) begin
    kill_wait_completion(victims[i], 20_000);
    if (victims[i].completions != 0 && victims[i].cpl_cycle > released)
      $display("%s completed %s %0d cycles after the release of the stopped plane",
               victims[i].describe(), status_name(victims[i].status),
               victims[i].cpl_cycle - released);
  end

  // the channel takes requests again; Z's and Y's planes are absorbed without a write
  cfg.rreq_ready_pct[channel] = 100;
  for (int waited = 0; waited < 20_000 && stall_requests(victims[1], started) == 0; waited++)
    wait_cycles(1);
  for (int waited = 0; waited < 20_000 && chan_open[channel].size() != 0; waited++)
    wait_cycles(1);
  wait_cycles(2000);
  if (chan_open[channel].size() != 0)
    tb_error($sformatf("channel %0d: %0d read requests still open after the release",
                       channel, chan_open[channel].size()));
  foreach (victims[i]) begin
    writes = kill_buffer_writes(victims[i]);
    if (writes != 0)
      tb_error($sformatf("%s: %0d writes to its buffers, %s with no plane of its own sent",
                         victims[i].describe(), writes, what));
  end
  foreach (victims[i])
    if (victims[i].completions != 1 || victims[i].status != kill_status)
      tb_error($sformatf("%s completed %0d times, last %s; expected once %s",
                         victims[i].describe(), victims[i].completions,
                         status_name(victims[i].status), status_name(kill_status)));
  if (stalled.completions != 1)
    tb_error($sformatf("%s completed %0d times, expected once", stalled.describe(),
                       stalled.completions));
  $display("kill with a plane stopped after 4 beats (%s): %s %0d and %0d cycles after the kills, the stopped read %s %0d cycles after its release",
           what, status_name(kill_status), longint'(victims[0].cpl_cycle) - longint'(killed[0]),
           longint'(victims[1].cpl_cycle) - longint'(killed[1]), status_name(stalled.status),
           longint'(stalled.cpl_cycle) - longint'(released));
  if (timeout) u_apb.write_ok(REG_TIMEOUT_HOST, 0);

  // a new read on the channel returns its own page
  next = new_read(RING_HOST, sources[3]);
  reads.push_back(next);
  fw_submit(next);
  fw_drain(100_000);
  if (next.status != ST_OK)
    tb_error($sformatf("%s after the kill completed %s", next.describe(), status_name(next.status)));
endtask

task automatic test_kill_stalled_plane();
  cel_tb_job written[$];
  cel_tb_job reads[$];
  int channel = NUM_CHANNELS - 1;
  reads_watched = 1;
  start_test(9, 4, 9);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();
  for (int die = 0; die < 4; die++) begin
    cel_tb_job job = new_write(RING_HOST, 0, channel, die, 16);
    written.push_back(job);
    fw_place(job);
  end
  fw_doorbell(RING_HOST);
  fw_drain(100_000);

  kill_stalled_plane(written, 0, reads);
  kill_stalled_plane(written, 1, reads);
  check_no_late_writes(reads);
  check_reads_ended(reads);
endtask
