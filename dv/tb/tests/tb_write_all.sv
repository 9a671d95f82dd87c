task automatic test_write_all();
  string files[4] = '{"code_mb8.txt", "code_mb9.txt", "code_mb16.txt", "code_w5.txt"};
  int jobs = sectors(56);
  start_test(3, 2, 4);
  for (int id = 0; id < 4; id++) fw_load_code(id, code_file(files[id]));
  u_apb.write_ok(REG_GC_GUARD, 3);

  // completion heads released late, so the 16-entry completion ring fills; a small-build sector
  // takes two frames on one encoder, so its completions come at half the rate
  cq_lag = 10000 * FRAMES_PER_SECTOR;

  // every code with every metadata length, all channels, both rings
  for (int i = 0; i < jobs; i++) begin
    int code_id = i % 4;
    int meta_len = 8 * ((i / 4) % 9);
    int channel = (i + i / 4) % NUM_CHANNELS;
    int ring = rng.chance(30) ? RING_GC : RING_HOST;
    cel_tb_job job = new_write(ring, code_id, channel, rng.below(DIES_PER_CHANNEL), meta_len);
    fw_place(job);
    if (rng.chance(40) || i == jobs - 1) begin
      fw_doorbells();
      wait_cycles(rng.range(0, 300));
    end
  end
  fw_drain(300_000);
  $display("completion ring held up to %0d unreleased entries of %0d", cq_fill_max,
           (1 << cq_log2) - 1);
  if (cq_fill_max != (1 << cq_log2) - 1) tb_error("the completion ring never filled");
  if (sb.count_status(ST_OK) != jobs)
    tb_error($sformatf("%0d of %0d jobs completed OK", sb.count_status(ST_OK), jobs));
endtask
