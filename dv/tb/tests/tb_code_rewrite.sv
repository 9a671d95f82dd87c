task automatic test_code_rewrite();
  cel_tb_job job;
  cel_tb_job early[$];
  logic [31:0] ctrl;
  logic [31:0] entry_five;
  logic [31:0] version;
  cel_tb_code mb9 = code_file("code_mb9.txt");
  cel_tb_code mb16 = code_file("code_mb16.txt");
  int polls;
  start_test(5, 3, 5);
  fw_load_code(0, mb9);
  fw_load_code(1, code_file("code_mb8.txt"));
  foreach (cfg.wr_ready_pct[c]) cfg.wr_ready_pct[c] = 25;

  // code 0 busy on every channel
  for (int i = 0; i < 20; i++) begin
    job = new_write(RING_HOST, 0, i % NUM_CHANNELS, rng.below(DIES_PER_CHANNEL), 8 * (i % 9));
    early.push_back(job);
    fw_submit(job);
  end
  polls = 0;
  do begin
    wait_cycles(32);
    u_apb.read_ok(code_ctrl_reg(0), ctrl);
    polls++;
  end while (ctrl[24:16] == 0 && polls < 200);
  if (ctrl[24:16] == 0) tb_error("code 0 never counted a job in use");

  // an enabled code in use refuses writes and keeps its contents
  u_apb.read_ok(code_entry_reg(0, 5), entry_five);
  u_apb.expect_slverr(code_dims_reg(0), code_file("code_mb16.txt").dims_word());
  u_apb.expect_slverr(code_entry_reg(0, 5), entry_five ^ 32'h0000_0101);
  u_apb.expect_read(code_entry_reg(0, 5), 32'h000F_FFFF, entry_five, "entry of code 0");
  u_apb.expect_read(code_dims_reg(0), 32'h03FF_FF1F, mb9.dims_word(), "dimensions of code 0");
  u_apb.expect_slverr(code_entry_reg(1, 0), 32'h0);
  u_apb.expect_slverr(code_entry_reg(0, MAX_CIRC), 32'h0);

  // rewrite code 1 while code 0 jobs are in flight
  u_apb.read_ok(code_ctrl_reg(1), version);
  u_apb.write_ok(code_ctrl_reg(1), 0);
  u_apb.expect_read(code_ctrl_reg(1), 32'h1, 32'h0, "code 1 enable after disable");
  fw_write_code(1, mb16);
  u_apb.write_ok(code_ctrl_reg(1), 1);
  slot_code[1] = mb16;
  u_apb.read_ok(code_ctrl_reg(1), ctrl);
  if (ctrl[1]) begin
    u_apb.expect_slverr(code_ctrl_reg(1), 1);
    u_apb.expect_slverr(code_entry_reg(1, 3), mb16.entry_word(3));
  end else begin
    tb_error($sformatf("code 1 not loading right after enable, CODE_CTRL %08x", ctrl));
  end
  fw_wait_code(1, ctrl);
  if (!ctrl[0]) tb_error($sformatf("code 1 not enabled after rewrite, CODE_CTRL %08x", ctrl));
  if (ctrl[15:8] == version[15:8])
    tb_error($sformatf("code 1 version %0d unchanged by the rewrite", ctrl[15:8]));
  if (sb.count_status(ST_OK) == early.size())
    tb_error("every code 0 job completed entry_five the rewrite ended, nothing was in flight");

  // both codes run
  for (int i = 0; i < 24; i++) begin
    job = new_write(
        i % 3 == 0 ? RING_GC : RING_HOST,
        i % 2,
        i % NUM_CHANNELS,
        rng.below(
            DIES_PER_CHANNEL
        ),
        8 * rng.range(
            0, 8)
    );
    fw_submit(job);
  end

  // disable code 0 while in use: later jobs are refused, its entries stay locked
  u_apb.write_ok(code_ctrl_reg(0), 0);
  u_apb.read_ok(code_ctrl_reg(0), ctrl);
  if (ctrl[0] || ctrl[24:16] == 0)
    tb_error($sformatf("code 0 after disable in use reads CODE_CTRL %08x", ctrl));
  u_apb.expect_slverr(code_entry_reg(0, 5), entry_five ^ 32'h0000_0101);
  // a descriptor fetched around the disable may go either way
  foreach (sb.order[i]) begin
    longint fetched = fetched_at(sb.order[i]);
    if (sb.order[i].code_id == 0 && sb.order[i].completions == 0 &&
        (fetched < 0 || fetched + 300 > longint'(cycle)))
      sb.order[i].allowed |= mask_of(ST_BAD_CODE);
  end
  for (int i = 0; i < 2; i++) begin
    job = new_write(RING_HOST, 0, i, 0, 0);
    job.allowed = mask_of(ST_BAD_CODE);
    fw_submit(job);
  end
  foreach (cfg.wr_ready_pct[c]) cfg.wr_ready_pct[c] = 70;
  fw_drain(300_000);
  wait_cycles(300);

  // in-use counts fall to zero and the code can be written again
  for (int id = 0; id < 2; id++)
    u_apb.expect_read(code_ctrl_reg(id), 32'h01FF_0000, 32'h0, "in-use count after drain");
  u_apb.write_ok(code_entry_reg(0, 5), entry_five);
  u_apb.expect_read(code_entry_reg(0, 5), 32'h000F_FFFF, entry_five, "entry of code 0 rewritten");
endtask
