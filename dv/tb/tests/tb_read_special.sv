task automatic test_read_special();
  int lane = 37;
  int code_ids[$];
  cel_tb_job written[$];
  cel_tb_job reads[$];
  cel_tb_job bypass;
  cel_tb_job erased;
  cel_tb_job twin_both;
  cel_tb_job twin_one;
  cel_tb_job twin_mixed;
  cel_tb_job source;
  cel_tb_job drifted[$];
  int saturated = NUM_CHANNELS - 2;
  start_test(5, 4, 6);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(4, code_file("code_twin.txt"));
  fw_read_tables(1 << saturated);
  flash[0].noiseless[7] = 1;
  flash[1].noiseless[6] = 1;

  // clean page: zero syndrome, sent to the checker without a decode
  code_ids = '{0};
  fw_write_pages(1, code_ids, 7, 7, written);
  bypass = new_read(RING_HOST, written[0]);

  // pages on the twin code with planted errors in the twin columns 5 and 69
  written.delete();
  for (int i = 0; i < 3; i++) begin
    source = new_write(RING_HOST, 4, 1, 6, 8 * i);
    written.push_back(source);
    fw_submit(source);
  end
  fw_drain(100_000);
  flash[1].plant_flip(6, written[0].page, 5 * Z + lane);
  flash[1].plant_flip(6, written[0].page, 69 * Z + lane);
  flash[1].plant_flip(6, written[1].page, 5 * Z + lane + 1);
  flash[1].plant_flip(6, written[2].page, 69 * Z + lane + 2);
  flash[1].plant_flip(6, written[2].page, 20 * Z + 3);
  twin_both = new_read(RING_HOST, written[0]);
  twin_both.allowed = mask_of(ST_UNCORRECTABLE);
  twin_one = new_read(RING_HOST, written[1]);
  twin_mixed = new_read(RING_HOST, written[2]);
  foreach (written[i]) begin
    reads.push_back(i == 0 ? twin_both : i == 1 ? twin_one : twin_mixed);
    reads[i].may_miscorrect = 1;
    reads[i].allowed |= mask_of(ST_UNCORRECTABLE);
  end
  reads.push_back(bypass);

  // a page never programmed, judged erased from its ones count
  erased = new_read_page(RING_HOST, 0, NUM_CHANNELS - 1, 2, 0, {4'h0, 2'd1, 10'd900, 16'd77});
  erased.allowed = mask_of(ST_ERASED);
  u_apb.write_ok(16'h210, 32'(erased.frame_tx_bits() * 9 / 10));
  reads.push_back(erased);

  // saturated llr tables on one channel and ordinary ones on the last, on dies past the retry offsets
  written.delete();
  code_ids = '{0};
  for (int i = 0; i < 8; i++) begin
    source = new_write(RING_HOST, 0, saturated + i % 2, 4 + i / 4, 16);
    written.push_back(source);
    fw_submit(source);
  end
  fw_drain(100_000);
  for (int c = saturated; c < NUM_CHANNELS; c++) begin
    flash[c].retention[4] = 260.0;
    flash[c].retention[5] = 320.0;
  end
  foreach (written[i]) begin
    cel_tb_job job = new_read(RING_GC, written[i]);
    job.allowed |= mask_of(ST_UNCORRECTABLE);
    reads.push_back(job);
    drifted.push_back(job);
  end

  fw_submit_reads(reads, 3);
  fw_drain(600_000);

  if (bypass.status == ST_OK && (bypass.cpl_iterations != 0 || bypass.cpl_corrected != 0))
    tb_error($sformatf("clean page read with %0d passes and %0d corrections",
                       bypass.cpl_iterations, bypass.cpl_corrected));
  if (twin_both.completions != 0 && !twin_both.cpl_flags[2])
    tb_error($sformatf("twin codeword read completed %s without the miscorrection flag",
                       status_name(twin_both.status)));
  $display("twin pages: %s flags %02x, %s flags %02x, %s flags %02x", status_name(twin_both.status),
           twin_both.cpl_flags, status_name(twin_one.status), twin_one.cpl_flags, status_name(
           twin_mixed.status), twin_mixed.cpl_flags);
  foreach (drifted[i])
    $display("drifted page, channel %0d die %0d: %s rung %0d", drifted[i].channel, drifted[i].die,
             status_name(drifted[i].status), drifted[i].cpl_rung);
endtask
