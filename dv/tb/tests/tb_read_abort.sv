// allows ABORTED for every read in flight that an abort reaches; returns how many
function automatic int mark_read_abort(cel_tb_job reads[$], int kind, int unsigned tag,
                                       int channels);
  int hit = 0;
  foreach (reads[i]) begin
    cel_tb_job job = reads[i];
    bit match = (kind == 0 && job.tag == tag) || (kind == 1 && channels[job.channel]) || kind == 2;
    if (!match || job.completions != 0 || job.doorbell_cycle == 0) continue;
    job.allowed |= mask_of(ST_ABORTED);
    hit++;
  end
  return hit;
endfunction

// no data, metadata or soft write of a read may land after its completion
function automatic void check_no_late_writes(cel_tb_job reads[$]);
  foreach (reads[i]) begin
    cel_tb_job job = reads[i];
    int late;
    if (job.completions == 0) continue;
    late = mem.touches(job.data_addr, job.data_addr + SECTOR_BYTES, job.cpl_cycle + 1, 1) +
        mem.touches(job.meta_addr, job.meta_addr + META_MAX_BYTES, job.cpl_cycle + 1, 1) +
        mem.touches(job.soft_addr, job.soft_addr + job.soft_bytes(), job.cpl_cycle + 1, 1);
    if (late != 0)
      tb_error($sformatf("%s: %0d writes after its %s completion", job.describe(), late,
                         status_name(job.status)));
  end
endfunction

task automatic test_read_abort();
  int code_ids[$] = '{0, 1};
  cel_tb_job written[$];
  cel_tb_job reads[$];
  cel_tb_job ended[$];
  cel_tb_job reuse;
  int hit;
  int prescale = 31;
  int ticks = 120;
  start_test(7, 5, 7);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(1, code_file("code_mb8.txt"));
  fw_read_tables();
  fw_write_pages(64, code_ids, 0, DIES_PER_CHANNEL - 1, written);

  // long sensing times keep reads outstanding when the aborts arrive
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = 2500 + 300 * d;
  for (int i = 0; i < 40; i++) reads.push_back(new_read(i % 5 == 4 ? RING_GC : RING_HOST, written[i]));
  fw_submit_reads(reads, 8);
  wait_cycles(rng.range(1500, 3000));

  // by tag, a few at random
  for (int n = 0; n < 5; n++) begin
    cel_tb_job job = reads[rng.below(reads.size())];
    hit = mark_read_abort(reads, 0, job.tag, 0);
    u_apb.write_ok(REG_ABORT_TAG, job.tag);
    wait_cycles(rng.range(0, 400));
  end

  // by channel mask, then a flush, then a tag abort and a flush back to back
  wait_cycles(rng.range(200, 2000));
  hit = mark_read_abort(reads, 1, 0, 'b0101);
  u_apb.write_ok(REG_ABORT_CHAN, 'b0101);
  wait_cycles(rng.range(500, 3000));
  hit = mark_read_abort(reads, 2, 0, 0);
  u_apb.write_ok(REG_FLUSH, 1);
  if (hit == 0) tb_error("flush reached no read in flight");
  for (int i = 40; i < 52; i++)
    reads.push_back(new_read(RING_HOST, written[i]));
  for (int i = 40; i < 52; i++) fw_place(reads[i]);
  fw_doorbell(RING_HOST);
  wait_cycles(rng.range(1000, 2500));
  hit = mark_read_abort(reads, 2, 0, 0);
  u_apb.write_ok(REG_ABORT_TAG, reads[45].tag);
  u_apb.write_ok(REG_FLUSH, 1);
  fw_drain(300_000);

  // timeouts: channel 2 senses slowly, so its host reads time out and GC reads wait
  u_apb.write_ok(REG_TIMEOUT_PRESCALE, prescale);
  u_apb.write_ok(REG_TIMEOUT_HOST, ticks);
  u_apb.write_ok(REG_TIMEOUT_GC, 0);
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = c == 2 ? 6000 : 500;
  for (int i = 52; i < 64; i++) begin
    cel_tb_job job = new_read(i % 4 == 0 ? RING_GC : RING_HOST, written[i]);
    if (job.ring == RING_HOST) job.allowed |= mask_of(ST_TIMEOUT);
    reads.push_back(job);
  end
  for (int i = 52; i < 64; i++) fw_place(reads[i]);
  fw_doorbell(RING_HOST);
  fw_doorbell(RING_GC);
  fw_drain(400_000);

  hit = 0;
  foreach (reads[i]) begin
    if (reads[i].status == ST_ABORTED || reads[i].status == ST_TIMEOUT) ended.push_back(reads[i]);
    if (reads[i].status != ST_TIMEOUT) continue;
    hit++;
    if (reads[i].cpl_cycle < fetched_at(reads[i]) + (ticks - 1) * (prescale + 1))
      tb_error($sformatf("%s timed out after %0d cycles", reads[i].describe(),
                         reads[i].cpl_cycle - fetched_at(reads[i])));
  end
  if (hit == 0) tb_error("no host read on the slow channel timed out");
  if (sb.count_status(ST_ABORTED) == 0) tb_error("no read was aborted");
  $display("read-abort: %0d ABORTED, %0d TIMEOUT, %0d reads OK", sb.count_status(ST_ABORTED),
           sb.count_status(ST_TIMEOUT), sb.count_status(ST_OK) - written.size());

  // firmware reuses the buffers of ended reads for write jobs, whose codewords must carry the new
  // data only; the encoder log check compares them with the memory at the end of the test
  u_apb.write_ok(REG_TIMEOUT_HOST, 0);
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = 500;
  foreach (ended[i]) begin
    if (i >= 12) break;
    reuse = new_write(RING_HOST, 0, ended[i].channel, ended[i].die, 0);
    reuse.data_addr = ended[i].data_addr;
    mem.fill(reuse.data_addr, SECTOR_BYTES, rng);
    fw_submit(reuse);
  end
  fw_drain(200_000);
  check_no_late_writes(reads);
endtask
