int t2_full_skip_count[int unsigned];

// pops the log and counts the skips to tier 2 of each tag
task automatic t2_full_pop_log();
  logic [31:0] status;
  u_apb.read_ok(REG_LOG_STATUS, status);
  for (int i = 0; i < int'(status[15:0]); i++) begin
    log_entry_t entry;
    bit valid;
    log_read_head(entry, valid);
    u_apb.write_ok(REG_LOG_CTRL, 1);
    if (valid && entry.kind == LOG_SKIP && entry.detail == 0)
      t2_full_skip_count[entry.tag] = t2_full_skip_count.exists(entry.tag) ?
          t2_full_skip_count[entry.tag] + 1 : 1;
  end
endtask

function automatic int t2_full_skips(cel_tb_job job);
  return t2_full_skip_count.exists(job.tag) ? t2_full_skip_count[job.tag] : 0;
endfunction

// Tier 2 on codes that fill the code table, 704 circulants with nb 160: a syndrome weight of 16
// or more skips a first read to tier 2, so a page with 25 planted errors is decoded there.
task automatic test_t2_full_code();
  string files[2] = '{"code_full16.txt", "code_full9.txt"};
  logic [31:0] ctrl;
  cel_tb_job written[$];
  cel_tb_job reads[$];
  int die = 5;
  if ($test$plusargs("FULL_CODE_MB9_FIRST")) files = '{"code_full9.txt", "code_full16.txt"};
  start_test(5, 4, 6);
  fw_read_tables();
  u_apb.write_ok(REG_SKIP_THRESHOLD, 32'h0002_0010);
  for (int c = 0; c < NUM_CHANNELS; c++) flash[c].noiseless[die] = 1;
  foreach (files[k]) begin
    cel_tb_code code = code_file(files[k]);
    if (code.count != MAX_CIRC || code.nb != 160)
      tb_error($sformatf("%s: %0d circulants and nb %0d, expected %0d and 160", files[k],
                         code.count, code.nb, MAX_CIRC));
    fw_load_code(k, code);
    u_apb.read_ok(code_ctrl_reg(k), ctrl);
    if (ctrl[2:0] != 3'b001)
      tb_error($sformatf("code %0d (%s) CODE_CTRL %08x, expected enabled without refusal", k,
                         files[k], ctrl));
  end

  for (int k = 0; k < 2; k++)
    for (int c = 0; c < 2; c++) begin
      cel_tb_job job = new_write(RING_HOST, k, c, die, 16 * c);
      written.push_back(job);
      fw_place(job);
    end
  fw_doorbell(RING_HOST);
  fw_drain(200_000);
  t2_full_pop_log();

  // 25 errors in frame 0; frame 1 of a small-build sector reads clean
  foreach (written[i]) begin
    int planted[int];
    while (planted.size() < 25) planted[rng.below(written[i].frame_tx_bits())] = 1;
    foreach (planted[n]) flash[written[i].channel].plant_flip(die, written[i].page, n);
  end

  foreach (written[i]) begin
    cel_tb_job job = new_read(RING_HOST, written[i]);
    reads.push_back(job);
    fw_submit(job);
    fw_drain(200_000);
    wait_cycles(300);
    t2_full_pop_log();
    $display("%s on %s: %s at rung %0d, %0d passes, %0d corrected", job.describe(),
             slot_code[job.code_id].name, status_name(job.status), job.cpl_rung,
             job.cpl_iterations, job.cpl_corrected);
    if (t2_full_skips(job) != 1)
      tb_error($sformatf("%s: %0d skip entries decoded by tier 2 in the log, expected 1",
                         job.describe(), t2_full_skips(job)));
    if (job.status != ST_OK || job.cpl_rung != 0 || job.cpl_corrected != 25)
      tb_error($sformatf("%s: %s at rung %0d with %0d corrected bits, expected OK at rung 0 with 25",
                         job.describe(), status_name(job.status), job.cpl_rung, job.cpl_corrected));
  end
endtask
