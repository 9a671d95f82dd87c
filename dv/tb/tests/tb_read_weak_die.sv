// A host read on a healthy die may take at most twice the longest latency of the same reads
// without the weak die's load, plus this many cycles.
localparam int unsigned WEAK_DIE_SLACK = 2000;

function automatic longint unsigned longest_latency(cel_tb_job reads[$]);
  longint unsigned longest = 0;
  foreach (reads[i])
    if (reads[i].completions != 0 && reads[i].cpl_cycle - reads[i].doorbell_cycle > longest)
      longest = reads[i].cpl_cycle - reads[i].doorbell_cycle;
  return longest;
endfunction

// recovery slots of the build, from the interface chapter
localparam int RECOVERY_SLOTS = NUM_CHANNELS > 2 ? 8 : 2;

// A frame whose rung-0 plane ended this long before a moment, and whose retry came after it, had
// failed rung 0 by then and was waiting for a recovery slot. It covers the rung-0 decode with
// room to spare, since skips are off and tier 1 stops at its pass limit.
localparam longint unsigned QUEUE_MARGIN = 20_000;

// Largest number of frames that held a recovery slot at once, and the most frames seen waiting in
// the recovery queue while every slot was held. A frame holds its slot at least from the
// acceptance of its second read request, a retry, to the end of its last plane.
function automatic void recovery_overlap(cel_tb_job reads[$], output int best, output int queued);
  longint unsigned starts[$];
  longint unsigned ends[$];
  longint unsigned firsts[$];
  best = 0;
  queued = 0;
  foreach (reads[i]) begin
    for (int f = 0; f < FRAMES_PER_SECTOR; f++) begin
      int count = 0;
      longint unsigned first = 0;
      longint unsigned second = 0;
      longint unsigned last = 0;
      foreach (chan_reads[r]) begin
        if (!read_of(chan_reads[r], reads[i]) || chan_reads[r].page[31] != f) continue;
        count++;
        if (count == 1) first = chan_reads[r].ended;
        if (count == 2) second = chan_reads[r].accepted;
        if (chan_reads[r].ended > last) last = chan_reads[r].ended;
      end
      if (count >= 2 && last > second && first != 0) begin
        starts.push_back(second);
        ends.push_back(last);
        firsts.push_back(first);
      end
    end
  end
  foreach (starts[i]) begin
    int held = 0;
    int waiting = 0;
    foreach (starts[j]) begin
      if (starts[j] <= starts[i] && ends[j] > starts[i]) held++;
      if (firsts[j] + QUEUE_MARGIN < starts[i] && starts[j] > starts[i]) waiting++;
    end
    if (held > best) best = held;
    if (held == RECOVERY_SLOTS && waiting > queued) queued = waiting;
  end
endfunction

task automatic test_read_weak_die();
  int weak_die = 3;
  int weak_count = sectors(3 * NUM_CHANNELS * 4);
  cel_tb_job weak_pages[$];
  cel_tb_job host_pages[$];
  cel_tb_job alone[$];
  cel_tb_job loaded[$];
  cel_tb_job weak_reads[$];
  longint unsigned bound;
  int climbed = 0;
  int held;
  int queued;
  reads_watched = 1;
  start_test(7, 6, 8);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();

  // every recovery slot may go to the weak die's channel
  u_apb.write_ok(REG_LADDER, 32'((RECOVERY_SLOTS << 12) | (RECOVERY_SLOTS << 8) | LADDER_SOFT2 | 4));
  u_apb.write_ok(REG_GC_GUARD, 2);

  // each channel keeps its own part of the hard-read slots, as firmware sets it beside a weak die
  u_apb.write_ok(REG_HARD_SHARE, HARD_SLOTS / NUM_CHANNELS);

  // weak die on channel 0, healthy pages on the other channels
  for (int i = 0; i < weak_count; i++) begin
    cel_tb_job job = new_write(RING_GC, 0, 0, weak_die, 0);
    weak_pages.push_back(job);
    fw_place(job);
  end
  fw_doorbell(RING_GC);
  for (int i = 0; i < 24; i++) begin
    cel_tb_job job = new_write(RING_HOST, 0, 1 + i % (NUM_CHANNELS - 1), rng.range(0, 7), 8);
    host_pages.push_back(job);
    fw_place(job);
  end
  fw_doorbell(RING_HOST);
  fw_drain(600_000);

  // host reads alone
  foreach (host_pages[i]) alone.push_back(new_read(RING_HOST, host_pages[i]));
  fw_submit_reads(alone, 4);
  fw_drain(400_000);

  // the same host reads while GC reads of the weak die climb the ladder
  flash[0].retention[weak_die] = 210.0;
  foreach (weak_pages[i]) begin
    cel_tb_job job = new_read(RING_GC, weak_pages[i]);
    job.allowed |= mask_of(ST_UNCORRECTABLE);
    job.check_counts = 0;
    weak_reads.push_back(job);
  end
  fw_submit_reads(weak_reads, 8);
  wait_cycles(2000);
  foreach (host_pages[i]) loaded.push_back(new_read(RING_HOST, host_pages[i]));
  fw_submit_reads(loaded, 4);
  fw_drain(1_500_000);

  bound = 2 * longest_latency(alone) + WEAK_DIE_SLACK;
  foreach (weak_reads[i]) if (weak_reads[i].completions != 0 && weak_reads[i].cpl_rung > 0) climbed++;
  $display("weak die: %0d of %0d reads past rung 0; host reads took up to %0d cycles alone and %0d under load, bound %0d",
           climbed, weak_reads.size(), longest_latency(alone), longest_latency(loaded), bound);
  recovery_overlap(weak_reads, held, queued);
  $display("weak die: up to %0d frames held a recovery slot at once, %0d slots, and up to %0d waited behind them",
           held, RECOVERY_SLOTS, queued);
  if (held > RECOVERY_SLOTS)
    tb_error($sformatf("%0d frames held a recovery slot at once, above the %0d slots", held,
                       RECOVERY_SLOTS));
  if (held < RECOVERY_SLOTS)
    tb_error($sformatf("at most %0d of %0d recovery slots were seen busy at once", held,
                       RECOVERY_SLOTS));
  if (queued == 0)
    tb_error("no frame was seen waiting in the recovery queue while every slot was held");
  if (2 * climbed < weak_reads.size())
    tb_error($sformatf("only %0d of %0d weak-die reads climbed past rung 0", climbed,
                       weak_reads.size()));
  foreach (loaded[i])
    if (loaded[i].completions != 0 && loaded[i].cpl_cycle - loaded[i].doorbell_cycle > bound)
      tb_error($sformatf("%s took %0d cycles beside the weak die, bound %0d", loaded[i].describe(),
                         loaded[i].cpl_cycle - loaded[i].doorbell_cycle, bound));
  flash[0].retention[weak_die] = 0.0;
endtask
