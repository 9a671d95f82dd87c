// Pops the log and matches each entry with the end of one killed write job: the kind, detail 1
// (write job), tier and rung 0 and the tag. A job ended before it was handed on carries channel,
// die and page 0, so those fields may be either zero or the job's own.
task automatic queued_kill_check(string scenario, int kind, cel_tb_job jobs[$]);
  logic [31:0] status;
  int held;
  cel_tb_job left[$] = jobs;
  wait_cycles(300);
  u_apb.read_ok(REG_LOG_STATUS, status);
  held = int'(status[15:0]);
  if (held != jobs.size())
    tb_error($sformatf("%s: log holds %0d entries, expected %0d", scenario, held, jobs.size()));
  for (int i = 0; i < held; i++) begin
    log_entry_t entry;
    bit valid;
    int match = -1;
    log_read_head(entry, valid);
    u_apb.write_ok(REG_LOG_CTRL, 1);
    if (!valid) begin
      tb_error($sformatf("%s: entry %0d of %0d not valid", scenario, i, held));
      continue;
    end
    foreach (left[j]) if (match < 0 && entry.tag == int'(left[j].tag)) match = j;
    if (match < 0) begin
      tb_error($sformatf("%s: entry of no killed write, %s", scenario, log_describe(entry)));
      continue;
    end
    if (entry.kind != kind || entry.detail != DETAIL_WRITE_JOB || entry.tier != 0 ||
        entry.rung != 0 || entry.memory != 0)
      tb_error($sformatf("%s: %s logged as %s, expected kind %0d detail %0d (write job), tier 0, rung 0",
                         scenario, left[match].describe(), log_describe(entry), kind,
                         DETAIL_WRITE_JOB));
    if (!(entry.channel == 0 && entry.die == 0 && entry.page == 0) &&
        !(entry.channel == left[match].channel && entry.die == left[match].die &&
          entry.page == left[match].page))
      tb_error($sformatf("%s: %s logged with channel %0d die %0d page %08x", scenario,
                         left[match].describe(), entry.channel, entry.die, entry.page));
    left.delete(match);
  end
  foreach (left[j]) tb_error($sformatf("%s: no entry for %s", scenario, left[j].describe()));
  $display("queued write kills, %s: %0d entries", scenario, held);
endtask

// Write jobs queued behind a codeword that their channel does not take are aborted, or time out,
// before they are handed on. Each end is logged as that of a write job.
task automatic test_log_queued_kill();
  int channel = NUM_CHANNELS - 1;
  cel_tb_job jobs[$];
  cel_tb_job killed[$];
  int waited;
  start_test(5, 4, 6);
  fw_load_code(0, code_file("code_mb9.txt"));
  u_apb.expect_read(REG_LOG_STATUS, 32'h1_FFFF, 0, "LOG_STATUS after reset");
  cfg.wr_ready_pct[channel] = 0;
  cfg.wr_stall_pct[channel] = 0;

  // five host writes, the fourth and fifth aborted once the first is presented
  for (int i = 0; i < 5; i++) begin
    cel_tb_job job = new_write(RING_HOST, 0, channel, i + 1, 8 * i);
    jobs.push_back(job);
    fw_place(job);
  end
  fw_doorbell(RING_HOST);
  waited = 0;
  while (!jobs[0].packet_open && waited < 20_000) begin
    wait_cycles(1);
    waited++;
  end
  if (!jobs[0].packet_open) tb_error($sformatf("%s never presented", jobs[0].describe()));
  wait_cycles(500);
  for (int i = 3; i < 5; i++) begin
    if (jobs[i].packet_open || jobs[i].packets != 0)
      tb_error($sformatf("%s presented behind a held codeword", jobs[i].describe()));
    jobs[i].allowed = mask_of(ST_ABORTED);
    jobs[i].abort_hit = 1;
    jobs[i].abort_cycle = cycle;
    killed.push_back(jobs[i]);
  end
  foreach (killed[i]) u_apb.write_ok(REG_ABORT_TAG, killed[i].tag);
  foreach (killed[i]) kill_wait_completion(killed[i], 20_000);
  queued_kill_check("abort", LOG_ABORTED, killed);

  // two GC writes queued behind the same codeword time out; the host jobs have no timeout
  killed.delete();
  u_apb.write_ok(REG_TIMEOUT_PRESCALE, 63);
  u_apb.write_ok(REG_TIMEOUT_GC, 20);
  for (int i = 0; i < 2; i++) begin
    cel_tb_job job = new_write(RING_GC, 0, channel, 6 + i, 16);
    job.allowed = mask_of(ST_TIMEOUT);
    job.timeout_cycles = 21 * 64 + 600;
    killed.push_back(job);
    jobs.push_back(job);
    fw_place(job);
  end
  fw_doorbell(RING_GC);
  foreach (killed[i]) kill_wait_completion(killed[i], 20_000);
  u_apb.write_ok(REG_TIMEOUT_GC, 0);
  queued_kill_check("timeout", LOG_TIMEOUT, killed);

  // the channel sends again: the first three complete OK and log nothing
  cfg.wr_ready_pct[channel] = 100;
  fw_drain(100_000);
  for (int i = 0; i < 3; i++)
    if (jobs[i].status != ST_OK)
      tb_error($sformatf("%s completed %s", jobs[i].describe(), status_name(jobs[i].status)));
  killed.delete();
  queued_kill_check("release", LOG_ABORTED, killed);
endtask
