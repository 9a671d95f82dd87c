
// memory numbers of the error log's ECC events
function automatic int t2_log_memory(string memory);
  if (memory == "app") return 13;
  if (memory == "message") return 14;
  return 15;
endfunction

task automatic log_empty();
  logic [31:0] status;
  u_apb.read_ok(REG_LOG_STATUS, status);
  for (int i = 0; i < 40 && status[15:0] != 0; i++) begin
    u_apb.write_ok(REG_LOG_CTRL, 32'h1);
    u_apb.read_ok(REG_LOG_STATUS, status);
  end
  u_apb.write_ok(REG_LOG_CTRL, 32'h2);
endtask

// ECC events of one kind and memory in the log, which is emptied
task automatic log_count(int kind, int memory, output int count);
  logic [31:0] status;
  logic [31:0] head;
  count = 0;
  u_apb.read_ok(REG_LOG_STATUS, status);
  for (int i = 0; i < 40 && status[15:0] != 0; i++) begin
    u_apb.read_ok(REG_LOG_HEAD0, head);
    if (int'(head[3:0]) == kind && int'(head[29:24]) == memory && head[7:4] == 4'd0) count++;
    u_apb.write_ok(REG_LOG_CTRL, 32'h1);
    u_apb.read_ok(REG_LOG_STATUS, status);
  end
endtask

// One read of a case page with a fault in a tier-2 memory word of frame 0, placed as the load of
// its decode in the given mode writes the word. A single flip is corrected and raises the
// corrected cause, two flips fail that decode and raise the uncorrectable cause.
task automatic t2_fault_case(ladder_case_t c, cel_tb_job source, string memory, int bits,
                             bit relaxed, int allowed);
  cel_tb_job job;
  logic [31:0] status;
  int kind = bits == 2 ? LOG_ECC_UNCORRECTABLE : LOG_ECC_CORRECTED;
  int events;
  ladder_settings(c.retries, c.t2_ctrl, c.retry_offsets);
  u_apb.write_ok(REG_IRQ_STATUS, 32'hFFFF);
  log_empty();
  flash[c.channel].retention[c.die] = real'(c.drift);
  job = new_read(RING_HOST, source);
  job.allowed = allowed;
  job.check_counts = 0;
  t2_fault_arm(memory, 0, 0, -1, bits, int'(job.tag), 0, relaxed);
  fw_submit(job);
  fw_drain(400_000);
  flash[c.channel].retention[c.die] = 0.0;
  if (t2_fault_left() != 0)
    tb_error($sformatf("%s: tier-2 %s fault never placed", job.describe(), memory));
  u_apb.read_ok(REG_IRQ_STATUS, status);
  if (status[5] != (bits == 1) || status[6] != (bits == 2))
    tb_error($sformatf("%s with a %0d-bit tier-2 %s fault: IRQ_STATUS %08x", job.describe(), bits,
                       memory, status));
  log_count(kind, t2_log_memory(memory), events);
  if (events == 0)
    tb_error($sformatf("%s: no error-log event of kind %0d for tier-2 memory %0d", job.describe(),
                       kind, t2_log_memory(memory)));
  $display("ladder case %s, %0d-bit tier-2 %s fault in the %s decode: %s rung %0d, IRQ_STATUS %08x",
           c.name, bits, memory, relaxed ? "relaxed" : "soft", status_name(job.status), job.cpl_rung,
           status);
endtask

task automatic test_read_ladder_ecc();
  ladder_case_t cases[$];
  cel_tb_job written[$];
  cel_tb_job job;
  int relaxed_case = -1;
  int soft_case = -1;
  reads_watched = 1;
  start_test(5, 4, 6);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();
  load_ladder_cases(cases);
  foreach (cases[i]) begin
    if (cases[i].name == "relaxed") relaxed_case = i;
    if (cases[i].name == "soft") soft_case = i;
  end
  if (relaxed_case < 0 || soft_case < 0) begin
    tb_error("ladder cases without a soft and a relaxed case");
    return;
  end
  foreach (cases[i]) begin
    ladder_program(cases[i], job);
    written.push_back(job);
  end
  fw_drain(400_000);
  u_apb.write_ok(REG_IRQ_ENABLE, 32'h60);

  // frame 0 of the relaxed case is decoded in relaxed mode only after its soft decode failed
  t2_fault_case(cases[relaxed_case], written[relaxed_case], "hard", 1, 1, mask_of(ST_OK));
  t2_fault_case(cases[relaxed_case], written[relaxed_case], "hard", 2, 1, mask_of(ST_UNCORRECTABLE));
  t2_fault_case(cases[relaxed_case], written[relaxed_case], "app", 2, 1, mask_of(ST_UNCORRECTABLE));

  // both frames of a small-build sector take the soft rung, so the frame is known only with one
  if (FRAMES_PER_SECTOR == 1)
    t2_fault_case(cases[soft_case], written[soft_case], "app", 2, 0,
                  mask_of(ST_OK) | mask_of(ST_UNCORRECTABLE));
  u_apb.write_ok(REG_IRQ_ENABLE, 32'h0);
endtask
