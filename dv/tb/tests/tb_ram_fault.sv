// One fault of the RAM hook inside the first tier-1 engine, a hierarchical block of the bench,
// placed on the next read of any word. The reads run until the hook has placed it, and an
// uncorrectable fault must then raise IRQ_STATUS bit 6 through the engine's error output.
task automatic ram_fault_case(string ram, int bit_a, int bit_b, cel_tb_job written[$], ref int next,
                              ref cel_tb_job reads[$]);
  logic [31:0] status;
  int rounds = 0;
  u_apb.write_ok(REG_IRQ_STATUS, 32'hFF);
  if (!cel_tb_ram_fault_pkg::ram_flip_on_read(ram, -1, bit_a, bit_b)) return;
  while (cel_tb_ram_fault_pkg::ram_faults_open() != 0 && rounds < 8) begin
    for (int i = 0; i < 2 * NUM_CHANNELS; i++) begin
      cel_tb_job job = new_read(RING_HOST, written[next%written.size()]);
      job.allowed = (bit_b < 0) ? mask_of(ST_OK) : (mask_of(ST_OK) | mask_of(ST_UNCORRECTABLE));
      reads.push_back(job);
      fw_place(job);
      next++;
    end
    fw_doorbell(RING_HOST);
    fw_drain(200_000);
    rounds++;
  end
  if (cel_tb_ram_fault_pkg::ram_faults_open() != 0) begin
    tb_error($sformatf("ram-fault: %s not read by %0d rounds of reads", ram, rounds));
    return;
  end
  u_apb.read_ok(REG_IRQ_STATUS, status);
  if (bit_b >= 0 && !status[6])
    tb_error($sformatf(
             "ram-fault: %s bits %0d %0d placed, IRQ_STATUS %08x without bit 6",
             ram,
             bit_a,
             bit_b,
             status
             ));
  $display("ram-fault: %s bits %0d %0d placed after %0d round(s), IRQ_STATUS %08x", ram, bit_a,
           bit_b, rounds, status);
endtask

task automatic test_ram_fault();
  int code_ids[$] = '{0};
  int next = 0;
  int flips;
  string engine = "u_dut.g_t1[0].u_t1_engine";
  cel_tb_job written[$];
  cel_tb_job reads[$];
  reads_watched = 1;
  start_test(6, 4, 6);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();
  u_apb.write_ok(REG_IRQ_ENABLE, 32'h60);
  fw_write_pages(4 * NUM_CHANNELS, code_ids, 0, DIES_PER_CHANNEL - 1, written);
  for (int c = 0; c < NUM_CHANNELS; c++)
    for (int d = 0; d < DIES_PER_CHANNEL; d++) flash[c].retention[d] = 40.0;

  // parity groups of 64 bits interleave, so bits 0 and 1 fall in different groups
  flips = cel_tb_ram_fault_pkg::ram_flips_applied();
  ram_fault_case({engine, ".u_edges.g_bank[0].u_ram"}, 0, 1, written, next, reads);
  ram_fault_case({engine, ".u_mem.g_buf[0].g_bank[0].u_ram"}, 0, 1, written, next, reads);
  ram_fault_case({engine, ".u_mem.g_buf[1].g_bank[3].u_ram"}, 5, 6, written, next, reads);
  ram_fault_case({engine, ".u_code.u_words"}, 3, -1, written, next, reads);
  ram_fault_case({engine, ".u_code.u_starts"}, 2, -1, written, next, reads);

  // A single flip stays in the copy until the code is loaded again, and the next read of any word
  // may find that word again, where two more flips in its group are beyond SECDED. The copy is
  // therefore loaded afresh before the double error, which marks it bad until the next load.
  // Each reload waits for the in-use count, which lags the last completion seen in the ring.
  ecc_disable(0);
  fw_load_code(0, code_file("code_mb9.txt"));
  ram_fault_case({engine, ".u_code.u_words"}, 10, 11, written, next, reads);
  ecc_disable(0);
  fw_load_code(0, code_file("code_mb9.txt"));
  for (int i = 0; i < 4 * NUM_CHANNELS; i++) begin
    cel_tb_job job = new_read(RING_HOST, written[next % written.size()]);
    reads.push_back(job);
    fw_place(job);
    next++;
  end
  fw_doorbell(RING_HOST);
  fw_drain(200_000);
  if (cel_tb_ram_fault_pkg::ram_flips_applied() - flips != 10)
    tb_error($sformatf("ram-fault: %0d bits flipped, expected 10",
                       cel_tb_ram_fault_pkg::ram_flips_applied() - flips));
  foreach (reads[i])
    if (reads[i].completions != 1)
      tb_error($sformatf("%s completed %0d times", reads[i].describe(), reads[i].completions));
endtask
