// sustained rate of corrected user data with a 50 us sensing time at 425 MHz
task automatic test_read_throughput();
  int code_ids[$] = '{0};
  int count = 400;
  int warmup = 100;
  int tr = 21_250;
  cel_tb_job written[$];
  cel_tb_job reads[$];
  longint unsigned first;
  longint unsigned last;
  longint unsigned raw_bits;
  longint unsigned raw_errors;
  real rate;
  int done;
  start_test(9, 4, 9);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();
  cfg.full_rate();
  foreach (cfg.rreq_ready_pct[c]) begin
    cfg.rreq_ready_pct[c] = 100;
    cfg.rd_gap_pct[c] = 0;
    cfg.die_serial[c] = 0;
  end
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = tr;

  // 57 mV of retention loss gives a raw bit error rate near 1e-3 over the three page types
  for (int c = 0; c < NUM_CHANNELS; c++)
    for (int d = 0; d < DIES_PER_CHANNEL; d++) flash[c].retention[d] = 57.0;
  cq_lag = 0;
  fw_write_pages(count, code_ids, 0, DIES_PER_CHANNEL - 1, written);
  u_apb.write_ok(REG_CHAN_CREDITS, 63);

  foreach (written[i]) reads.push_back(new_read(RING_HOST, written[i]));
  foreach (reads[i]) begin
    fw_place(reads[i]);
    if (i % 32 == 31 || i == count - 1) fw_doorbell(RING_HOST);
  end
  fw_drain(2_000_000);

  // rate over the completions after the warm-up, in completion order
  reads.sort(job) with (job.cpl_cycle);
  first = reads[warmup].cpl_cycle;
  last = reads[count-1].cpl_cycle;
  done = 0;
  for (int i = warmup + 1; i < count; i++) if (reads[i].status == ST_OK) done++;
  rate = real'(done) * SECTOR_BYTES / real'(last - first) * 425.0e6 / 1.0e9;

  // raw bit error rate of the hard reads
  raw_bits = 0;
  raw_errors = 0;
  foreach (reads[i]) begin
    longint unsigned key = flash[reads[i].channel].page_key(reads[i].die, reads[i].page);
    int up;
    int down;
    if (!flash[reads[i].channel].last_hard.exists(key)) continue;
    flash[reads[i].channel].raw_errors(reads[i].die, reads[i].page,
                                       flash[reads[i].channel].last_hard[key], up, down);
    raw_bits += flash[reads[i].channel].last_hard[key].size();
    raw_errors += up + down;
  end
  $display("read throughput: %0.2f GB/s of corrected data at 425 MHz, target 8.9 GB/s (%0d sectors in %0d cycles, raw BER %0.2e)",
           rate, done, last - first, raw_bits == 0 ? 0.0 : real'(raw_errors) / real'(raw_bits));
  if (rate < 8.9) tb_error($sformatf("read throughput %0.2f GB/s below 8.9 GB/s", rate));
endtask
