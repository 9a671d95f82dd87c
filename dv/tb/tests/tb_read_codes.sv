task automatic test_read_codes();
  int code_ids[$] = '{0, 1};
  cel_tb_job written[$];
  cel_tb_job reads[$];
  cel_tb_job fresh[$];
  logic [31:0] ctrl;
  start_test(6, 4, 6);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(1, code_file("code_mb16.txt"));
  fw_load_code(2, code_file("code_mb8.txt"));
  fw_read_tables();
  fw_write_pages(48, code_ids, 0, DIES_PER_CHANNEL - 1, written);

  // reads alternate between the two codes, back to back on every channel
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = 300;
  foreach (cfg.die_serial[c]) cfg.die_serial[c] = 0;
  foreach (written[i]) reads.push_back(new_read(RING_HOST, written[i]));
  fw_submit_reads(reads, 12);
  fw_drain(300_000);

  // code 2 is rewritten while reads on code 0 are in flight
  reads.delete();
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = 8000;
  for (int i = 0; i < 24; i += 2) reads.push_back(new_read(RING_HOST, written[i]));
  fw_submit_reads(reads, 12);
  wait_cycles(500);
  u_apb.read_ok(code_ctrl_reg(0), ctrl);
  if (!ctrl[0] || ctrl[24:16] == 0)
    tb_error($sformatf("code 0 CODE_CTRL %08x while its reads are in flight", ctrl));
  fw_load_code(2, code_file("code_w5.txt"));
  foreach (reads[i])
    if (reads[i].completions != 0 && reads[i].cpl_cycle < cycle - 500)
      tb_error($sformatf("%s completed before the rewrite ended, so the overlap was not tested",
                         reads[i].describe()));
  fw_drain(300_000);

  // pages on the rewritten code read back
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = 400;
  code_ids = '{2};
  fw_write_pages(8, code_ids, 0, DIES_PER_CHANNEL - 1, fresh);
  reads.delete();
  foreach (fresh[i]) reads.push_back(new_read(RING_GC, fresh[i]));
  fw_submit_reads(reads, 4);
  fw_drain(200_000);
  if (sb.count_status(ST_OK) != sb.order.size())
    tb_error($sformatf("%0d of %0d jobs completed OK", sb.count_status(ST_OK), sb.order.size()));
endtask
