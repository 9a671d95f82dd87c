task automatic place_writes(int ring, int count, ref cel_tb_job batch[$]);
  for (int i = 0; i < count; i++) begin
    cel_tb_job job = new_write(
        ring, 0, rng.below(NUM_CHANNELS), rng.below(DIES_PER_CHANNEL), 8 * rng.range(0, 8)
    );
    batch.push_back(job);
    fw_place(job);
  end
endtask

// polls STATUS until the given bit is set; at is the cycle it was seen, or -1
task automatic wait_status(int bit_index, int max_cycles, output longint at);
  logic [31:0] status;
  int waited = 0;
  at = -1;
  while (at < 0 && waited < max_cycles) begin
    u_apb.read_ok(REG_STATUS, status);
    if (status[bit_index]) at = longint'(cycle);
    else begin
      wait_cycles(16);
      waited += 16;
    end
  end
endtask

task automatic wait_for_jobs(cel_tb_job jobs[$], int max_cycles, string what);
  int open;
  int waited = 0;
  do begin
    open = 0;
    foreach (jobs[i]) if (jobs[i].completions == 0) open++;
    if (open != 0) begin
      wait_cycles(64);
      waited += 64;
    end
  end while (open != 0 && waited < max_cycles);
  if (open != 0)
    tb_error($sformatf(
             "%0d of %0d %s not completed after %0d cycles", open, jobs.size(), what, max_cycles));
endtask

task automatic expect_irq_status(logic [31:0] expected, string what);
  u_apb.expect_read(REG_IRQ_STATUS, 32'h0E, expected, what);
endtask

// a descriptor read of one ring fails on one beat
task automatic fetch_fault(int ring, bit [1:0] resp, int beat);
  int other = 1 - ring;
  int halted_bit = ring == RING_HOST ? 0 : 1;
  int fatal_bit = ring == RING_HOST ? IRQ_HOST_FATAL : IRQ_GC_FATAL;
  int ctrl_bit = ring == RING_HOST ? CTRL_HOST : CTRL_GC;
  int size = 1 << sq_log2[ring];
  string name = ring == RING_HOST ? "host ring" : "GC ring";
  cel_tb_job early[$];
  cel_tb_job later[$];
  cel_tb_job others[$];
  cel_tb_job bad[$];
  int bad_index;
  longint halted_at;
  logic [31:0] head;
  logic [31:0] status;

  // jobs ahead of the fault run normally
  place_writes(ring, 3, early);
  place_writes(other, 2, early);
  fw_doorbell(ring);
  fw_doorbell(other);
  fw_drain(60_000);

  bad_index = sq_tail[ring];
  place_writes(ring, 1, bad);
  mem.add_error(bad[0].desc_addr + beat * AXI_BEAT_BYTES,
                bad[0].desc_addr + (beat + 1) * AXI_BEAT_BYTES, 1'b0, resp);
  fw_doorbell(ring);
  wait_status(halted_bit, 10_000, halted_at);
  if (halted_at < 0) begin
    tb_error($sformatf("%s not halted after an error on a descriptor fetch", name));
    halted_at = longint'(cycle);
  end
  if (fetched_at(bad[0]) < 0) tb_error($sformatf("%s: failing descriptor never read", name));
  expect_irq_status(32'(1 << fatal_bit), $sformatf("IRQ_STATUS with the %s halted", name));
  expect_irq(1, $sformatf("with the %s fatal bit set", name));

  // the head either stays on the failing descriptor, which is then read again, or passes it
  u_apb.read_ok(sq_reg(ring, SQ_HEAD), head);
  if (head[11:0] == bad_index[11:0]) begin
    $display("%s halted with its head on the failing descriptor", name);
  end else if (head[11:0] == 12'((bad_index + 1) % size)) begin
    $display("%s halted with its head past the failing descriptor", name);
    bad[0].untaken = 1;
  end else begin
    tb_error($sformatf(
             "%s halted with head %0d, failing descriptor at %0d", name, head[11:0], bad_index));
  end

  // the halted ring takes nothing new while the other ring runs on
  place_writes(ring, 2, later);
  fw_doorbell(ring);
  place_writes(other, 4, others);
  fw_doorbell(other);
  wait_for_jobs(others, 60_000, $sformatf("jobs beside the halted %s", name));
  wait_cycles(500);
  u_apb.read_ok(REG_STATUS, status);
  if (!status[halted_bit]) tb_error($sformatf("%s left its halt without firmware", name));
  foreach (later[i])
    if (mem.touches(later[i].desc_addr, later[i].desc_addr + DESC_BYTES, halted_at, 0) != 0)
      tb_error($sformatf("%s fetched from the halted %s", later[i].describe(), name));
  if (mem.touches(bad[0].desc_addr, bad[0].desc_addr + DESC_BYTES, halted_at, 0) != 0)
    tb_error($sformatf("failing descriptor read again while the %s is halted", name));
  if (bad[0].completions != 0 || later[0].completions != 0 || later[1].completions != 0)
    tb_error($sformatf("a job of the halted %s completed", name));

  // firmware clears the cause and enables the ring again
  mem.error_ranges.delete();
  u_apb.write_ok(REG_IRQ_STATUS, 32'(1 << fatal_bit));
  expect_irq(0, $sformatf("after clearing the %s fatal bit", name));
  u_apb.write_ok(REG_CTRL, 32'b111 & ~(32'd1 << ctrl_bit));
  u_apb.write_ok(REG_CTRL, 32'b111);
  u_apb.read_ok(REG_STATUS, status);
  if (status[halted_bit]) tb_error($sformatf("%s still halted after it was enabled again", name));
  fw_drain(60_000);
  expect_irq_status(0, $sformatf("IRQ_STATUS after the %s resumed", name));
endtask

// the write of one completion entry fails
task automatic completion_fault();
  cel_tb_job batch[$];
  int size = 1 << cq_log2;
  int slot;
  longint unsigned slot_addr;
  longint halted_at;
  longint failed_at;
  longint unsigned enabled_at;
  logic [31:0] status;
  logic [31:0] tail;

  fw_drain(60_000);
  wait_cycles(100);

  // an entry two or three slots on, alone in its beat in either build
  slot = ((cq_head + 3) / 2 * 2) % size;
  slot_addr = cq_base + 64'(slot) * CPL_BYTES;
  mem.add_error(slot_addr, slot_addr + CPL_BYTES, 1'b1, RESP_SLVERR);
  place_writes(RING_HOST, 6, batch);
  place_writes(RING_GC, 4, batch);
  fw_doorbell(RING_HOST);
  fw_doorbell(RING_GC);
  wait_status(2, 60_000, halted_at);
  if (halted_at < 0) begin
    tb_error("completion ring not halted after an error on a completion write");
    halted_at = longint'(cycle);
  end
  failed_at = -1;
  foreach (u_mem.b_done[i])
    if (failed_at < 0 && u_mem.b_done[i].resp != RESP_OKAY && u_mem.b_done[i].addr <= slot_addr &&
        u_mem.b_done[i].addr + 16 * AXI_BEAT_BYTES > slot_addr)
      failed_at = longint'(u_mem.b_done[i].ready_at);
  if (failed_at < 0) begin
    tb_error("no error response was given on a completion write");
    failed_at = halted_at;
  end
  $display("completion slot %0d: error response at cycle %0d, halt seen at %0d", slot, failed_at,
           halted_at);
  expect_irq_status(32'(1 << IRQ_CPL_FATAL), "IRQ_STATUS with the completion ring halted");
  expect_irq(1, "with the completion ring fatal bit set");

  // the jobs finish inside the block and wait, with no entry written
  wait_cycles(4000);
  u_apb.read_ok(REG_STATUS, status);
  if (!status[2]) tb_error("completion ring left its halt without firmware");
  if (mem.touches(cq_base, cq_base + size * CPL_BYTES, failed_at + 16, 1) != 0)
    tb_error("completion ring written while halted");

  mem.error_ranges.delete();
  u_apb.write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_CPL_FATAL));
  expect_irq(0, "after clearing the completion ring fatal bit");
  enabled_at = cycle;
  u_apb.write_ok(REG_CTRL, 32'b011);
  u_apb.write_ok(REG_CTRL, 32'b111);
  u_apb.read_ok(REG_STATUS, status);
  if (status[2]) tb_error("completion ring still halted after it was enabled again");
  fw_drain(60_000);
  wait_cycles(200);
  if (mem.touches(slot_addr, slot_addr + CPL_BYTES, enabled_at, 1) == 0)
    tb_error($sformatf("completion slot %0d not written again after the ring was enabled", slot));
  u_apb.read_ok(REG_CQ_TAIL, tail);
  if (tail[11:0] != 12'(cq_head))
    tb_error($sformatf(
             "CQ_TAIL %0d after every completion was read up to slot %0d", tail[11:0], cq_head));
endtask

task automatic test_fatal();
  start_test(4, 4, 4);
  fw_load_code(0, code_file("code_mb9.txt"));
  u_apb.write_ok(REG_IRQ_ENABLE,
                 32'((1 << IRQ_HOST_FATAL) | (1 << IRQ_GC_FATAL) | (1 << IRQ_CPL_FATAL)));
  fetch_fault(RING_HOST, RESP_SLVERR, 1);
  fetch_fault(RING_GC, RESP_DECERR, 0);
  completion_fault();
  expect_irq(0, "at the end");
endtask
