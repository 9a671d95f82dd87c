// completion bound of an aborted or timed-out read on any rung, from the interface chapter
localparam int unsigned LADDER_KILL_BOUND = NUM_CHANNELS > 2 ? 9911 : 6012;

// first retry or soft read of a job taken by its channel, or 0
function automatic longint unsigned ladder_read_taken(cel_tb_job job, bit soft_read);
  foreach (chan_reads[r])
    if (read_of(chan_reads[r], job) && (chan_reads[r].soft_count != 0) == soft_read &&
        (soft_read || (chan_reads[r].accepted > job.doorbell_cycle + 16 &&
         chan_reads[r].offset != 0)))
      return chan_reads[r].accepted;
  return 0;
endfunction

task automatic wait_ladder_read(cel_tb_job jobs[$], bit soft_read, int max_cycles);
  for (int waited = 0; waited < max_cycles; waited += 16) begin
    foreach (jobs[i]) if (ladder_read_taken(jobs[i], soft_read) != 0) return;
    wait_cycles(16);
  end
  tb_error($sformatf("no %s read taken in %0d cycles", soft_read ? "soft" : "retry", max_cycles));
endtask

// A read whose timeout expires in a given rung: the rung's start and end are taken from a first
// read of the same page without a timeout, which the second repeats read for read.
task automatic ladder_timeout(cel_tb_job source, bit relaxed, int prescale);
  cel_tb_job first = new_read(RING_HOST, source);
  cel_tb_job timed;
  longint unsigned soft_taken;
  longint unsigned expiry;
  int ticks;
  first.allowed = mask_of(ST_UNCORRECTABLE);
  first.check_counts = 0;
  fw_submit(first);
  fw_drain(400_000);
  soft_taken = ladder_read_taken(first, 1);
  if (first.completions == 0 || soft_taken == 0) begin
    tb_error($sformatf("%s: no soft rung to time out in", first.describe()));
    return;
  end

  // soft rung: shortly after its planes arrive; relaxed rung: late in the last decode
  if (relaxed) ticks = int'((first.cpl_cycle - first.doorbell_cycle - 1500) / (prescale + 1));
  else ticks = int'((soft_taken - first.doorbell_cycle + 1500) / (prescale + 1));
  u_apb.write_ok(REG_TIMEOUT_PRESCALE, prescale);
  u_apb.write_ok(REG_TIMEOUT_HOST, ticks);
  timed = new_read(RING_HOST, source);
  timed.allowed = mask_of(ST_TIMEOUT);
  fw_submit(timed);
  fw_drain(400_000);
  u_apb.write_ok(REG_TIMEOUT_HOST, 0);
  expiry = timed.doorbell_cycle + longint'(ticks) * (prescale + 1);
  $display("timeout in the %s rung: soft read at +%0d, completed %s at +%0d, expiry at +%0d",
           relaxed ? "relaxed" : "soft", soft_taken - first.doorbell_cycle, status_name(
           timed.status), timed.cpl_cycle - timed.doorbell_cycle, expiry - timed.doorbell_cycle);
  if (timed.completions != 0) check_kill_time(timed, expiry, 0, LADDER_KILL_BOUND);
endtask

task automatic test_read_ladder_abort();
  cel_tb_job written[$];
  cel_tb_job reads[$];
  cel_tb_job victims[$];
  longint unsigned aborted_at;
  int hit;
  int pages = sectors(24);
  reads_watched = 1;
  start_test(7, 5, 7);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();
  u_apb.write_ok(REG_LADDER, 32'(ladder_word(4)));

  // pages on channels 0 and 1, read far past every hard rung
  for (int i = 0; i < pages; i++) begin
    cel_tb_job job = new_write(RING_HOST, 0, i % 2, i / 2 % DIES_PER_CHANNEL, 0);
    written.push_back(job);
    fw_place(job);
  end
  fw_doorbell(RING_HOST);
  fw_drain(400_000);
  for (int c = 0; c < 2; c++) foreach (flash[c].retention[d]) flash[c].retention[d] = 520.0;

  // abort channel 0 once one of its reads is in its retries
  foreach (written[i]) begin
    cel_tb_job job = new_read(RING_HOST, written[i]);
    job.allowed |= mask_of(ST_UNCORRECTABLE);
    job.check_counts = 0;
    reads.push_back(job);
    if (job.channel == 0) victims.push_back(job);
  end
  fw_submit_reads(reads, 8);
  wait_ladder_read(victims, 0, 200_000);
  hit = mark_read_abort(reads, 1, 0, 1);
  aborted_at = cycle;
  u_apb.write_ok(REG_ABORT_CHAN, 1);
  fw_drain(600_000);
  $display("abort in the retries: %0d reads of channel 0 in flight", hit);
  foreach (victims[i])
    if (victims[i].status == ST_ABORTED)
      check_kill_time(victims[i], aborted_at, 1, LADDER_KILL_BOUND);
  check_no_late_writes(reads);

  // timeouts in the soft and the relaxed rung, on a page of channel 1
  ladder_timeout(written[1], 0, 63);
  ladder_timeout(written[3], 1, 63);
  for (int c = 0; c < 2; c++) foreach (flash[c].retention[d]) flash[c].retention[d] = 0.0;
endtask
