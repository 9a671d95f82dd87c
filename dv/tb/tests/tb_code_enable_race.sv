task automatic test_code_enable_race();
  string old_files[6] = '{
      "code_mb8.txt",
      "code_mb9.txt",
      "code_mb16.txt",
      "code_w5.txt",
      "code_mb8.txt",
      "code_twin.txt"
  };
  string new_files[6] = '{
      "code_mb9.txt",
      "code_mb8.txt",
      "code_w5.txt",
      "code_mb16.txt",
      "code_twin.txt",
      "code_mb8.txt"
  };
  int delay[6] = '{0, 0, 0, 60, 250, 600};
  cel_tb_job racing[$];
  cel_tb_job job;
  logic [31:0] ctrl;
  int refused = 0;
  start_test();
  fw_load_code(0, code_file("code_mb9.txt"));
  for (int s = 1; s <= 6; s++) fw_load_code(s, code_file(old_files[s-1]));

  // background traffic on code 0
  for (int i = 0; i < 8; i++) fw_submit(new_write(RING_GC, 0, i % NUM_CHANNELS, i % 8, 64));

  // every reader holds the old code when the new one is enabled under a waiting job
  for (int s = 1; s <= 6; s++) begin
    cel_tb_code code = code_file(new_files[s-1]);
    fw_write_code(s, code);
    slot_code[s] = code;
    job = new_write(RING_HOST, s, s % NUM_CHANNELS, s, 8 * (s + 2));
    job.allowed = mask_of(ST_OK) | mask_of(ST_BAD_CODE);
    racing.push_back(job);
    fw_place(job);
    u_apb.write_ok(code_ctrl_reg(s), 1);
    wait_cycles(delay[s-1]);
    fw_doorbell(RING_HOST);

    // once enabled is seen, a job on the code must run
    fw_wait_code(s, ctrl);
    if (!ctrl[0]) tb_error($sformatf("code %0d (%s) not enabled: %08x", s, code.name, ctrl));
    fw_submit(new_write(RING_HOST, s, (s + 1) % NUM_CHANNELS, s, 16));
  end
  fw_drain(200_000);
  foreach (racing[i]) if (racing[i].status == ST_BAD_CODE) refused++;
  $display("enable race: %0d of %0d racing jobs refused BAD_CODE, %0d ran on the new code",
           refused, racing.size(), racing.size() - refused);
endtask
