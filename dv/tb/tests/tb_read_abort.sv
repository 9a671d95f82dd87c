// read requests as the channels took them, with the cycles of their first beat and last plane
typedef struct {
  int channel;
  int die;
  bit [31:0] page;
  int id;
  int offset;
  int soft_count;
  longint unsigned accepted;
  longint unsigned first_beat;
  longint unsigned ended;
} chan_read_t;

bit reads_watched = 0;
chan_read_t chan_reads[$];
int chan_open[NUM_CHANNELS][$];

// the sequencer model returns planes in request order, so the head of each queue owns the plane
always @(posedge clk) begin
  if (!rst_n) begin
    foreach (chan_open[c]) chan_open[c].delete();
  end else if (reads_watched) begin
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (rd_tvalid[c] && rd_tready[c]) begin
        if (chan_open[c].size() == 0) begin
          tb_error($sformatf("channel %0d: read beat with no request outstanding", c));
        end else begin
          automatic int head = chan_open[c][0];
          if (int'(rd_tid[c]) != chan_reads[head].id)
            tb_error($sformatf("channel %0d: plane of id %0d, oldest request %0d", c, rd_tid[c],
                               chan_reads[head].id));
          if (chan_reads[head].first_beat == 0) chan_reads[head].first_beat = cycle;
          if (rd_tlast[c] && int'(rd_tuser[c][PLANE_W-1:0]) == chan_reads[head].soft_count) begin
            chan_reads[head].ended = cycle;
            void'(chan_open[c].pop_front());
          end
        end
      end
      if (rreq_valid[c] && rreq_ready[c]) begin
        chan_read_t read;
        read.channel = c;
        read.die = int'(rreq_die[c]);
        read.page = rreq_page[c];
        read.id = int'(rreq_id[c]);
        read.offset = int'($signed(rreq_offset[c]));
        read.soft_count = int'(rreq_soft[c]);
        read.accepted = cycle;
        read.first_beat = 0;
        read.ended = 0;
        chan_open[c].push_back(chan_reads.size());
        chan_reads.push_back(read);
      end
    end
  end
end

function automatic bit read_of(chan_read_t read, cel_tb_job job);
  return read.channel == job.channel && read.die == job.die && read.page[30:0] == job.page[30:0] &&
      job.doorbell_cycle != 0 && read.accepted >= job.doorbell_cycle &&
      (job.completions == 0 || read.accepted <= job.cpl_cycle);
endfunction

// read requests of a job taken by its channel and not yet ended by their last plane
function automatic int reads_outstanding(cel_tb_job job);
  int count = 0;
  foreach (chan_reads[r]) if (read_of(chan_reads[r], job) && chan_reads[r].ended == 0) count++;
  return count;
endfunction

// a read job that was not killed completes only after the last plane of every read it issued
function automatic void check_reads_ended(cel_tb_job reads[$]);
  foreach (reads[i]) begin
    if (reads[i].completions == 0 || reads[i].status == ST_ABORTED ||
        reads[i].status == ST_TIMEOUT)
      continue;
    foreach (chan_reads[r]) begin
      if (!read_of(chan_reads[r], reads[i])) continue;
      if (chan_reads[r].ended == 0 || chan_reads[r].ended >= reads[i].cpl_cycle)
        tb_error($sformatf("%s completed %s at %0d, its read taken at %0d ended at %0d",
                           reads[i].describe(), status_name(reads[i].status), reads[i].cpl_cycle,
                           chan_reads[r].accepted, chan_reads[r].ended));
    end
  end
endfunction

// An ABORTED or TIMEOUT read completes soon after its kill without waiting for reads that the
// channel has not started to return, but a plane already in transfer at the kill is still
// reported first. The bound is a generous allowance for the drop, the units that hold the frame
// and the completion write, since the chapters give none. A timeout's cycle is known only to a
// tick, so only the bound is checked there.
localparam int unsigned KILL_BOUND = 4000;

function automatic void check_kill_time(cel_tb_job job, longint unsigned killed, bit exact = 1,
                                         int unsigned bound = KILL_BOUND);
  longint unsigned limit = killed;
  foreach (chan_reads[r]) begin
    if (!read_of(chan_reads[r], job) || chan_reads[r].first_beat == 0 ||
        chan_reads[r].first_beat > killed || chan_reads[r].ended <= killed + 16)
      continue;
    if (exact && chan_reads[r].ended >= job.cpl_cycle)
      tb_error($sformatf("%s completed %s at %0d, before its plane in transfer ended at %0d",
                         job.describe(), status_name(job.status), job.cpl_cycle,
                         chan_reads[r].ended));
    if (chan_reads[r].ended > limit) limit = chan_reads[r].ended;
  end
  if (job.cpl_cycle > limit + bound)
    tb_error($sformatf("%s killed at %0d completed %s at %0d, more than %0d cycles after %0d",
                       job.describe(), killed, status_name(job.status), job.cpl_cycle, bound,
                       limit));
endfunction

// allows ABORTED for every read in flight that an abort reaches; returns how many
function automatic int mark_read_abort(cel_tb_job reads[$], int kind, int unsigned tag,
                                       int channels);
  int hit = 0;
  foreach (reads[i]) begin
    cel_tb_job job = reads[i];
    bit match = (kind == 0 && job.tag == tag) || (kind == 1 && channels[job.channel]) || kind == 2;
    if (!match || job.completions != 0 || job.doorbell_cycle == 0) continue;
    job.allowed |= mask_of(ST_ABORTED);
    if (!job.abort_hit) begin
      job.abort_hit = 1;
      job.abort_cycle = cycle;
    end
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
  cel_tb_job burst[$];
  int hit;
  int prescale = 31;
  int ticks = 120;
  int chan_mask = NUM_CHANNELS > 2 ? 'b0101 : 'b01;
  int slow = NUM_CHANNELS / 2;
  int pages = sectors(64);
  int aborted_end = pages * 5 / 8;
  int flushed_end = pages * 13 / 16;
  reads_watched = 1;
  start_test(7, 5, 7);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(1, code_file("code_mb8.txt"));
  fw_read_tables();
  fw_write_pages(pages, code_ids, 0, DIES_PER_CHANNEL - 1, written);

  // pairs of pages on one channel and two dies for the stale drop cases
  for (int i = 0; i < 4; i++) begin
    cel_tb_job job = new_write(RING_HOST, 0, 0, i % 2 == 0 ? 1 : 2, 16);
    written.push_back(job);
    fw_submit(job);
  end
  fw_drain(100_000);

  // long sensing times keep reads outstanding when the aborts arrive
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = 2500 + 300 * d;
  for (int i = 0; i < aborted_end; i++)
    reads.push_back(new_read(i % 5 == 4 ? RING_GC : RING_HOST, written[i]));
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
  hit = mark_read_abort(reads, 1, 0, chan_mask);
  u_apb.write_ok(REG_ABORT_CHAN, chan_mask);
  wait_cycles(rng.range(500, 3000));
  hit = mark_read_abort(reads, 2, 0, 0);
  u_apb.write_ok(REG_FLUSH, 1);
  if (hit == 0) tb_error("flush reached no read in flight");
  for (int i = aborted_end; i < flushed_end; i++)
    reads.push_back(new_read(RING_HOST, written[i]));
  for (int i = aborted_end; i < flushed_end; i++) fw_place(reads[i]);
  fw_doorbell(RING_HOST);
  wait_cycles(rng.range(1000, 2500));
  hit = mark_read_abort(reads, 2, 0, 0);
  u_apb.write_ok(REG_ABORT_TAG, reads[aborted_end + 5].tag);
  u_apb.write_ok(REG_FLUSH, 1);
  fw_drain(300_000);

  // timeouts: one channel senses slowly, so its host reads time out and GC reads wait
  u_apb.write_ok(REG_TIMEOUT_PRESCALE, prescale);
  u_apb.write_ok(REG_TIMEOUT_HOST, ticks);
  u_apb.write_ok(REG_TIMEOUT_GC, 0);
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = c == slow ? 6000 : 500;
  for (int i = flushed_end; i < pages; i++) begin
    cel_tb_job job = new_read(i % 4 == 0 ? RING_GC : RING_HOST, written[i]);
    if (job.ring == RING_HOST) job.allowed |= mask_of(ST_TIMEOUT);
    reads.push_back(job);
  end
  for (int i = flushed_end; i < pages; i++) fw_place(reads[i]);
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

  // stale drop: a read aborted before its data and one aborted in its first plane
  for (int i = 0; i < 2; i++) begin
    stale_drop_case(written[pages + 2 * i], written[pages + 1 + 2 * i], i == 1, reads);
    wait_cycles(rng.range(0, 300));
  end

  // the dropped reads left every credit of their channel: a burst fills them all
  fw_drain(20_000);
  u_apb.write_ok(REG_CHAN_CREDITS, 4);
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = 3000;
  burst.delete();
  foreach (written[i])
    if (i < pages && written[i].channel == 0 && burst.size() < 8)
      burst.push_back(new_read(RING_HOST, written[i]));
  foreach (burst[i]) fw_place(burst[i]);
  fw_doorbell(RING_HOST);
  wait_cycles(1500);
  if (chan_open[0].size() != 4)
    tb_error($sformatf("channel 0 holds %0d read requests in a burst with CHAN_CREDITS 4",
                       chan_open[0].size()));
  u_apb.write_ok(REG_CHAN_CREDITS, 32);
  fw_drain(200_000);
  foreach (burst[i]) reads.push_back(burst[i]);

  foreach (reads[i]) begin
    if (reads[i].status == ST_ABORTED) check_kill_time(reads[i], reads[i].abort_cycle);
    if (reads[i].status == ST_TIMEOUT)
      check_kill_time(reads[i], fetched_at(reads[i]) + (ticks + 1) * (prescale + 1), 0);
  end
  check_no_late_writes(reads);
  check_reads_ended(reads);
endtask

// A read job is aborted while its read is outstanding on a slow die, before its data or at the
// first beat of its first plane, with a small-build sector's second frame queued behind it. It
// completes without waiting for the data still to come, and the next read on the channel,
// submitted as soon as that completion is seen with nothing else in flight, can take the freed
// job slot while the old read is still outstanding and must return its own page.
task automatic stale_drop_case(cel_tb_job source, cel_tb_job next_source, bit in_plane,
                               ref cel_tb_job reads[$]);
  cel_tb_job aborted = new_read(RING_HOST, source);
  cel_tb_job next;
  int channel = source.channel;
  int waited = 0;
  int open;
  if (sb.outstanding() != 0) tb_error("stale drop case started with jobs in flight");
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = 300;
  cfg.tr_cycles[channel][source.die] = 3000;
  cfg.die_serial[channel] = 1;
  cfg.rd_gap_pct[channel] = in_plane ? 85 : 10;
  aborted.allowed = mask_of(ST_ABORTED);
  reads.push_back(aborted);
  fw_submit(aborted);

  // before its data, or once the first beat of its first plane has been taken
  while (waited < 20_000) begin
    bit reached = 0;
    foreach (chan_reads[r])
      if (read_of(chan_reads[r], aborted) &&
          (in_plane ? chan_reads[r].first_beat != 0 : cycle > chan_reads[r].accepted + 200))
        reached = 1;
    if (reached) break;
    wait_cycles(1);
    waited++;
  end
  open = reads_outstanding(aborted);
  if (open != FRAMES_PER_SECTOR)
    tb_error($sformatf("%s: %0d reads outstanding at the abort, expected %0d", aborted.describe(),
                       open, FRAMES_PER_SECTOR));
  aborted.abort_hit = 1;
  aborted.abort_cycle = cycle;
  u_apb.write_ok(REG_ABORT_TAG, aborted.tag);
  waited = 0;
  while (aborted.completions == 0 && waited < 100_000) begin
    wait_cycles(1);
    waited++;
  end
  if (aborted.completions != 0) check_kill_time(aborted, aborted.abort_cycle);

  next = new_read(RING_HOST, next_source);
  reads.push_back(next);
  fw_submit(next);
  fw_drain(100_000);
  cfg.rd_gap_pct[channel] = 10;
  $display("stale drop %s: %0d reads outstanding at the abort, completed %s after %0d cycles, next read %s",
           in_plane ? "in the first plane" : "before the data", open,
           status_name(aborted.status), waited, status_name(next.status));
endtask
