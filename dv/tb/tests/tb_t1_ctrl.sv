localparam logic [15:0] REG_T1_CTRL = 16'h200;

task automatic t1_ctrl_write(logic [31:0] value);
  bit slverr;
  u_apb.write(REG_T1_CTRL, value, slverr);
  if (slverr) tb_error($sformatf("T1_CTRL write of %08x ended with pslverr", value));
  u_apb.expect_read(REG_T1_CTRL, 32'hFFFF_FFFF, value, "T1_CTRL read back");
endtask

// reads every page once and returns their completions' passes
task automatic t1_ctrl_reads(cel_tb_job written[$], ref cel_tb_job reads[$], ref int passes[$]);
  cel_tb_job group[$];
  foreach (written[i]) begin
    cel_tb_job job = new_read(RING_HOST, written[i]);
    job.allowed |= mask_of(ST_UNCORRECTABLE);
    group.push_back(job);
    reads.push_back(job);
  end
  fw_submit_reads(group, 4);
  fw_drain(400_000);
  passes.delete();
  foreach (group[i]) passes.push_back(group[i].cpl_iterations);
endtask

// T1_CTRL.k over its range: every value reads back as written, and pages with planted errors are
// read at k = 4 and again at k = 1. The read model checks the passes of every decode against the
// k in force, and the two groups must differ somewhere, so that the check tells the values apart.
task automatic test_t1_ctrl();
  cel_tb_job written[$];
  cel_tb_job reads[$];
  int at_k4[$];
  int at_k1[$];
  int differ = 0;
  int decoded = 0;
  start_test(6, 4, 6);
  u_apb.expect_read(REG_T1_CTRL, 32'hFFFF_FFFF, 32'h504, "T1_CTRL after reset");
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();
  for (int c = 0; c < NUM_CHANNELS; c++)
    for (int d = 0; d < DIES_PER_CHANNEL; d++) flash[c].noiseless[d] = 1;
  for (int i = 0; i < 4 * NUM_CHANNELS; i++) begin
    cel_tb_job job = new_write(RING_HOST, 0, i % NUM_CHANNELS, i / NUM_CHANNELS, 8 * (i % 3));
    written.push_back(job);
    fw_place(job);
  end
  fw_doorbell(RING_HOST);
  fw_drain(200_000);

  // one planted error per 250 to 700 bits in every frame
  foreach (written[i]) begin
    int length = written[i].frame_tx_bits();
    int spacing = 250 + 450 * i / written.size();
    for (int f = 0; f < FRAMES_PER_SECTOR; f++) begin
      int planted[int];
      while (planted.size() < length / spacing) planted[rng.below(length)] = 1;
      foreach (planted[n])
        flash[written[i].channel].plant_flip(written[i].die, written[i].frame_page(f), n);
    end
  end

  t1_ctrl_write(32'h504);
  t1_ctrl_reads(written, reads, at_k4);
  t1_ctrl_write(32'h501);
  t1_ctrl_reads(written, reads, at_k1);
  foreach (at_k4[i]) begin
    if (at_k4[i] != 0) decoded++;
    if (at_k4[i] != at_k1[i]) differ++;
  end
  $display("t1-ctrl: %0d pages, %0d decoded at k = 4, passes differ from k = 1 on %0d", at_k4.size(),
           decoded, differ);
  if (decoded == 0) tb_error("no page was decoded at k = 4");
  if (differ == 0)
    tb_error($sformatf("passes at k = 4 equal those at k = 1 on all %0d pages", at_k4.size()));

  t1_ctrl_write(32'h502);
  t1_ctrl_write(32'h503);
  t1_ctrl_write(32'h504);
endtask
