// index of the first logged read from cycle since on that covers addr, or -1
function automatic int first_read_index(longint unsigned addr, longint unsigned since);
  foreach (mem.accesses[i]) begin
    if (!mem.accesses[i].write && mem.accesses[i].cycle >= since && mem.accesses[i].addr <= addr &&
        mem.accesses[i].addr + mem.accesses[i].beats * AXI_BEAT_BYTES > addr)
      return i;
  end
  return -1;
endfunction

// ring of each fetch while both rings hold work: guard host descriptors, then one gc descriptor;
// a guard of 0 alternates, starting with either ring
function automatic string guard_order(int guard, int hosts, int gcs, bit gc_first);
  string order = "";
  int limit = guard == 0 ? 1 : guard;
  int run = guard == 0 && gc_first ? limit : 0;
  while (hosts + gcs > 0) begin
    if (hosts == 0 || (gcs != 0 && run >= limit)) begin
      order = {order, "G"};
      gcs--;
      run = 0;
    end else begin
      order = {order, "H"};
      hosts--;
      run++;
    end
  end
  return order;
endfunction

// both rings filled while disabled, then enabled by one register write
task automatic guard_phase(int guard);
  cel_tb_job jobs[$];
  longint unsigned keys[$];
  longint unsigned enabled;
  int count[2];
  int last_seq[2];
  string seen = "";
  string expected;
  string alternative;

  u_apb.write_ok(REG_CTRL, 32'(1 << CTRL_CPL));
  u_apb.write_ok(REG_GC_GUARD, 32'(guard));
  u_apb.expect_read(REG_GC_GUARD, 32'hFF, 32'(guard), "GC_GUARD");
  for (int ring = 0; ring < 2; ring++) begin
    count[ring] = (1 << sq_log2[ring]) - 1;
    for (int i = 0; i < count[ring]; i++) begin
      cel_tb_job job = new_write(
          ring, 0, rng.below(NUM_CHANNELS), rng.below(DIES_PER_CHANNEL), 8 * rng.range(0, 8)
      );
      fw_place(job);
      jobs.push_back(job);
    end
    fw_doorbell(ring);
  end
  wait_cycles(200);
  enabled = cycle;
  u_apb.write_ok(REG_CTRL, 32'b111);
  fw_drain(300_000);

  // fetch order, by the read address handshake and then by address inside one burst
  foreach (jobs[i]) begin
    longint early = fetched_at(jobs[i]);
    int index = first_read_index(jobs[i].desc_addr, enabled);
    if (early >= 0 && early < longint'(enabled))
      tb_error($sformatf("%s fetched while its ring was disabled", jobs[i].describe()));
    if (index < 0) begin
      tb_error($sformatf("%s: descriptor never read", jobs[i].describe()));
      return;
    end
    keys.push_back((longint'(index) << 16) | longint'(jobs[i].seq));
  end
  for (int i = 1; i < jobs.size(); i++) begin
    for (int j = i; j > 0 && keys[j-1] > keys[j]; j--) begin
      longint unsigned key = keys[j];
      cel_tb_job job = jobs[j];
      keys[j]   = keys[j-1];
      jobs[j]   = jobs[j-1];
      keys[j-1] = key;
      jobs[j-1] = job;
    end
  end
  last_seq = '{-1, -1};
  foreach (jobs[i]) begin
    seen = {seen, jobs[i].ring == RING_HOST ? "H" : "G"};
    if (jobs[i].seq < last_seq[jobs[i].ring])
      tb_error($sformatf("%s fetched after a later descriptor of its ring", jobs[i].describe()));
    last_seq[jobs[i].ring] = jobs[i].seq;
  end

  expected = guard_order(guard, count[RING_HOST], count[RING_GC], 1'b0);
  alternative = guard == 0 ? guard_order(guard, count[RING_HOST], count[RING_GC], 1'b1) : expected;
  $display("GC_GUARD %0d: fetch order %s", guard, seen);
  if (seen != expected && seen != alternative)
    tb_error($sformatf(
             "GC_GUARD %0d: descriptors fetched in ring order %s, expected %s%s",
             guard,
             seen,
             expected,
             guard == 0 ? {" or ", alternative} : ""
             ));
endtask

task automatic test_gc_guard();
  int guards[3] = '{0, 1, 3};
  int host_log2 = sectors(46) < 46 ? 3 : 4;
  start_test(host_log2, host_log2 + 1, 6);
  fw_load_code(0, code_file("code_mb9.txt"));
  u_apb.expect_read(REG_GC_GUARD, 32'hFF, 32'd8, "GC_GUARD after reset");

  // more gc than host work, so every phase ends on a gc descriptor and the next starts afresh; a
  // short run fills rings of 8 and 16 entries instead of 16 and 32
  foreach (guards[p]) guard_phase(guards[p]);
endtask
