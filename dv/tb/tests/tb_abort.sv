// marks the jobs an abort reaches; returns how many were in flight without a packet
function automatic int mark_abort(int kind, int unsigned tag, int channels);
  int hit = 0;
  foreach (sb.order[i]) begin
    cel_tb_job job = sb.order[i];
    longint fetched = fetched_at(job);
    bit match = (kind == 0 && job.tag == tag) || (kind == 1 && channels[job.channel]) || kind == 2;
    if (!match || job.epoch != sb.epoch || job.completions != 0) continue;
    if (job.packets != 0 || job.packet_open || fetched < 0) continue;
    job.allowed |= mask_of(ST_ABORTED);
    if (fetched + 300 < longint'(cycle) && !job.abort_hit) begin
      job.abort_hit   = 1;
      job.abort_cycle = cycle;
      hit++;
    end
  end
  return hit;
endfunction

function automatic int aborted_among(cel_tb_job jobs[$]);
  int count = 0;
  foreach (jobs[i]) if (jobs[i].completions != 0 && jobs[i].status == ST_ABORTED) count++;
  return count;
endfunction

// marks the jobs first, because the completion can land before the register write returns
task automatic post_abort(int kind, int unsigned tag, int channels, output int hit);
  hit = mark_abort(kind, tag, channels);
  case (kind)
    0: u_apb.write_ok(REG_ABORT_TAG, tag);
    1: u_apb.write_ok(REG_ABORT_CHAN, channels);
    default: u_apb.write_ok(REG_FLUSH, 1);
  endcase
endtask

task automatic submit_batch(int count, int ring, ref cel_tb_job batch[$]);
  for (int i = 0; i < count; i++) begin
    cel_tb_job job = new_write(
        ring, i % 2, i % NUM_CHANNELS, rng.below(DIES_PER_CHANNEL), 8 * rng.range(0, 8)
    );
    batch.push_back(job);
    fw_place(job);
  end
  fw_doorbell(ring);
endtask

task automatic test_abort();
  cel_tb_job batch[$];
  cel_tb_job by_tag[$];
  cel_tb_job started;
  int hit;
  int stuck_timeouts = 0;
  int prescale = 15;
  int ticks = 150;
  int stuck = NUM_CHANNELS - 2;
  start_test(6, 4, 6);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(1, code_file("code_mb8.txt"));
  foreach (cfg.wr_ready_pct[c]) begin
    cfg.wr_ready_pct[c] = 8;
    cfg.wr_stall_pct[c] = 0;
  end

  // by tag: two waiting jobs and one whose packet has started
  submit_batch(24, RING_HOST, batch);
  submit_batch(4, RING_GC, batch);
  wait_cycles(2500);
  started = null;
  foreach (batch[i]) begin
    if (batch[i].packet_open && started == null) started = batch[i];
    else if (!batch[i].packet_open && batch[i].packets == 0 && by_tag.size() < 2 && i >= 8)
      by_tag.push_back(batch[i]);
  end
  foreach (by_tag[i]) begin
    post_abort(0, by_tag[i].tag, 0, hit);
    if (hit != 1) tb_error($sformatf("abort by tag %0d reached no job in flight", by_tag[i].tag));
  end
  if (started != null) u_apb.write_ok(REG_ABORT_TAG, started.tag);
  else tb_error("no packet had started when aborting by tag");
  u_apb.write_ok(REG_ABORT_TAG, 16'hFFFE);

  // by channel mask
  wait_cycles(800);
  post_abort(1, 0, 'b0010, hit);
  if (hit == 0) tb_error("channel abort reached no job in flight");

  // flush
  submit_batch(8, RING_HOST, batch);
  wait_cycles(1200);
  post_abort(2, 0, 0, hit);
  if (hit == 0) tb_error("flush reached no job in flight");

  // abort by tag and flush back to back
  submit_batch(6, RING_GC, batch);
  wait_cycles(1200);
  void'(mark_abort(2, 0, 0));
  u_apb.write_ok(REG_ABORT_TAG, batch[batch.size()-1].tag);
  u_apb.write_ok(REG_FLUSH, 1);

  foreach (cfg.wr_ready_pct[c]) cfg.wr_ready_pct[c] = 80;
  fw_drain(200_000);
  if (aborted_among(by_tag) != by_tag.size())
    tb_error(
        $sformatf(
        "%0d of %0d jobs aborted by tag completed ABORTED", aborted_among(by_tag), by_tag.size()));
  if (started != null && started.status != ST_OK)
    tb_error($sformatf("%s aborted after its packet started", started.describe()));

  // per-job timeout: host jobs stuck on one channel time out, gc jobs have none
  u_apb.write_ok(REG_TIMEOUT_PRESCALE, prescale);
  u_apb.write_ok(REG_TIMEOUT_HOST, ticks);
  u_apb.write_ok(REG_TIMEOUT_GC, 0);
  cfg.wr_ready_pct[stuck] = 2;
  batch.delete();
  for (int i = 0; i < 10; i++) begin
    cel_tb_job job = new_write(
        i < 8 ? RING_HOST : RING_GC, 0, i < 6 || i >= 8 ? stuck : i % 2, i % DIES_PER_CHANNEL, 32
    );
    if (job.ring == RING_HOST) begin
      job.allowed |= mask_of(ST_TIMEOUT);
      job.timeout_cycles = (ticks + 1) * (prescale + 1) + 400;
    end
    batch.push_back(job);
    fw_place(job);
  end
  fw_doorbell(RING_HOST);
  fw_doorbell(RING_GC);
  wait_cycles((ticks + 4) * (prescale + 1) + 1000);
  cfg.wr_ready_pct[stuck] = 80;
  fw_drain(200_000);
  foreach (batch[i]) begin
    if (batch[i].status != ST_TIMEOUT) continue;
    if (batch[i].channel == stuck && batch[i].ring == RING_HOST) stuck_timeouts++;
    if (batch[i].cpl_cycle < fetched_at(batch[i]) + (ticks - 1) * (prescale + 1))
      tb_error($sformatf(
               "%s timed out after %0d cycles, timeout is %0d ticks of %0d",
               batch[i].describe(),
               batch[i].cpl_cycle - fetched_at(
                   batch[i]
               ),
               ticks,
               prescale + 1
               ));
  end
  if (stuck_timeouts == 0) tb_error("no host job on the stalled channel timed out");
  $display("abort: %0d ABORTED, %0d TIMEOUT, %0d OK", sb.count_status(ST_ABORTED), sb.count_status(
           ST_TIMEOUT), sb.count_status(ST_OK));
endtask
