task automatic test_read_dead();
  int code_ids[$] = '{0};
  int dead = NUM_CHANNELS - 1;
  int credits = 6;
  int prescale = 63;
  int ticks = 200;
  cel_tb_job written[$];
  cel_tb_job reads[$];
  cel_tb_job again[$];
  cel_tb_job spare[$];
  longint unsigned first_timeout;
  longint unsigned last_live;
  start_test(6, 4, 6);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();
  fw_write_pages(8 * NUM_CHANNELS, code_ids, 0, DIES_PER_CHANNEL - 1, written);

  // spare pages on the dead channel, read after the channel reset while stale planes still come
  for (int i = 0; i < 8; i++) begin
    cel_tb_job job = new_write(RING_HOST, 0, dead, i, 8 * i);
    spare.push_back(job);
    fw_submit(job);
  end
  fw_drain(100_000);

  // one sequencer stops returning data; its reads must time out once each
  u_apb.write_ok(REG_CHAN_CREDITS, credits);
  u_apb.write_ok(REG_TIMEOUT_PRESCALE, prescale);
  u_apb.write_ok(REG_TIMEOUT_HOST, ticks);
  cfg.dead[dead] = 1;
  foreach (written[i]) begin
    cel_tb_job job;
    if (i < 2 * NUM_CHANNELS && written[i].channel != dead) continue;
    job = new_read(RING_HOST, written[i]);
    if (job.channel == dead) job.allowed = mask_of(ST_TIMEOUT);
    reads.push_back(job);
  end
  fw_submit_reads(reads, 8);

  // the live channels keep reading while the dead one holds its credits
  for (int i = 0; i < 2 * NUM_CHANNELS; i++)
    if (written[i].channel != dead) begin
      cel_tb_job job = new_read(RING_HOST, written[i]);
      again.push_back(job);
    end
  wait_cycles(3000);
  foreach (again[i]) fw_place(again[i]);
  fw_doorbell(RING_HOST);
  fw_drain(200_000);

  first_timeout = 0;
  last_live = 0;
  foreach (reads[i])
    if (reads[i].channel == dead && (first_timeout == 0 || reads[i].cpl_cycle < first_timeout))
      first_timeout = reads[i].cpl_cycle;
  foreach (again[i]) if (again[i].cpl_cycle > last_live) last_live = again[i].cpl_cycle;
  if (last_live >= first_timeout)
    tb_error($sformatf("live channels finished at %0d, after the first timeout at %0d", last_live,
                       first_timeout));
  if (outstanding_max[dead] != credits)
    tb_error($sformatf("dead channel held %0d requests, CHAN_CREDITS is %0d",
                       outstanding_max[dead], credits));

  // channel reset, then the sequencer returns the stale planes of the old requests first
  u_apb.write_ok(REG_CHAN_RESET, 1 << dead);
  cfg.dead[dead] = 0;
  u_apb.write_ok(REG_TIMEOUT_HOST, 0);
  again.delete();
  foreach (spare[i]) again.push_back(new_read(RING_HOST, spare[i]));
  foreach (again[i]) fw_place(again[i]);
  fw_doorbell(RING_HOST);
  fw_drain(200_000);
  foreach (again[i])
    if (again[i].status != ST_OK)
      tb_error($sformatf("%s after the channel reset: %s", again[i].describe(), status_name(
               again[i].status)));
  $display("read-dead: %0d TIMEOUT on channel %0d, %0d reads OK", sb.count_status(ST_TIMEOUT),
           dead, sb.count_status(ST_OK) - written.size() - spare.size());
endtask
