// drift per die pair, in millivolts of retention loss at the top state
function automatic real drift_of(int die);
  real levels[4] = '{0.0, 50.0, 100.0, 160.0};
  return levels[die/2];
endfunction

task automatic test_read_all();
  int code_ids[$] = '{0, 1, 2, 3};
  cel_tb_job written[$];
  cel_tb_job reads[$];
  int ok_clean = 0;
  int reads_clean = 0;
  start_test(6, 4, 6);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(1, code_file("code_mb8.txt"));
  fw_load_code(2, code_file("code_mb16.txt"));
  fw_load_code(3, code_file("code_w5.txt"));
  fw_read_tables();
  u_apb.write_ok(REG_GC_GUARD, 2);
  cq_lag = 200;

  // program pages on every channel and die
  fw_write_pages(sectors(64), code_ids, 0, DIES_PER_CHANNEL - 1, written);

  // read them back in a shuffled order, at four drift levels
  for (int c = 0; c < NUM_CHANNELS; c++)
    for (int d = 0; d < DIES_PER_CHANNEL; d++) flash[c].retention[d] = drift_of(d);
  written.shuffle();
  foreach (written[i]) begin
    cel_tb_job job = new_read(rng.chance(25) ? RING_GC : RING_HOST, written[i]);
    if (drift_of(job.die) > 0.0) job.allowed |= mask_of(ST_UNCORRECTABLE);
    reads.push_back(job);
  end
  fw_submit_reads(reads);
  fw_drain(600_000);

  foreach (reads[i]) begin
    if (drift_of(reads[i].die) > 0.0) continue;
    reads_clean++;
    if (reads[i].status == ST_OK) ok_clean++;
  end
  $display("read-all: %0d of %0d reads without drift OK, %0d OK in all, %0d UNCORRECTABLE",
           ok_clean, reads_clean, sb.count_status(ST_OK) - written.size(), sb.count_status(
           ST_UNCORRECTABLE));
  if (ok_clean != reads_clean) tb_error("a read without drift did not complete OK");
  for (int c = 0; c < NUM_CHANNELS; c++)
    $display("channel %0d: up to %0d read requests outstanding", c, outstanding_max[c]);
endtask
