// cycles from the first to the last completion of a group of reads
function automatic longint unsigned completion_span(cel_tb_job reads[$]);
  longint unsigned first = 0;
  longint unsigned last = 0;
  foreach (reads[i]) begin
    if (reads[i].completions == 0) continue;
    if (first == 0 || reads[i].cpl_cycle < first) first = reads[i].cpl_cycle;
    if (reads[i].cpl_cycle > last) last = reads[i].cpl_cycle;
  end
  return last - first;
endfunction

// read-data cycles in which a channel offered a beat and the block held it off
longint unsigned codes_held[NUM_CHANNELS];

always @(posedge clk)
  for (int c = 0; c < NUM_CHANNELS; c++) if (rst_n && rd_tvalid[c] && !rd_tready[c]) codes_held[c]++;

// submits a group of reads at once and returns its completion span and the smallest share of it
// in which a channel was held off
task automatic timed_reads(cel_tb_job reads[$], output longint unsigned span, output real held);
  longint unsigned start[NUM_CHANNELS];
  longint unsigned first;
  foreach (start[c]) start[c] = codes_held[c];
  foreach (reads[i]) fw_place(reads[i]);
  fw_doorbell(RING_HOST);
  fw_drain(400_000);
  span = completion_span(reads);
  held = 1.0;
  for (int c = 0; c < NUM_CHANNELS; c++)
    if (real'(codes_held[c] - start[c]) / real'(span) < held)
      held = real'(codes_held[c] - start[c]) / real'(span);
endtask

task automatic test_read_codes();
  int code_ids[$];
  int per_channel = 16;
  int drift = 65;
  cel_tb_job written[$];
  cel_tb_job reads[$];
  cel_tb_job fresh[$];
  cel_tb_job timed[$];
  cel_tb_job single[$];
  cel_tb_job mixed[$];
  logic [31:0] ctrl;
  longint unsigned span_single;
  longint unsigned span_mixed;
  longint unsigned bound;
  longint unsigned engine_cycles;
  longint unsigned stalled;
  int decoded;
  int reload;
  int pass_cycles;
  real held_single;
  real held_mixed;
  void'($value$plusargs("CODES_DRIFT=%d", drift));
  start_test(7, 4, 7);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(1, code_file("code_mb16.txt"));
  fw_load_code(2, code_file("code_mb8.txt"));
  fw_load_code(3, code_file("code_mb9.txt"));
  fw_read_tables();

  // page i goes to channel i mod NUM_CHANNELS, so the codes alternate on every channel
  for (int i = 0; i < 2 * NUM_CHANNELS; i++) code_ids.push_back(i / NUM_CHANNELS);
  fw_write_pages(sectors(12 * NUM_CHANNELS), code_ids, 0, DIES_PER_CHANNEL - 1, written);

  // reads alternate between the two codes, back to back on every channel
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = 300;
  foreach (cfg.die_serial[c]) cfg.die_serial[c] = 0;
  foreach (written[i]) reads.push_back(new_read(RING_HOST, written[i]));
  fw_submit_reads(reads, 12);
  fw_drain(300_000);

  // code 2 is rewritten while reads on code 0 are in flight
  reads.delete();
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = 8000;
  for (int i = 0; i < written.size(); i++)
    if (written[i].code_id == 0) reads.push_back(new_read(RING_HOST, written[i]));
  fw_submit_reads(reads, 12);
  wait_cycles(500);
  u_apb.read_ok(code_ctrl_reg(0), ctrl);
  if (!ctrl[0] || ctrl[24:16] == 0)
    tb_error($sformatf("code 0 CODE_CTRL %08x while its reads are in flight", ctrl));
  fw_load_code(2, code_file("code_w5.txt"));
  foreach (reads[i])
    if (reads[i].completions != 0 && reads[i].cpl_cycle < cycle - 500)
      tb_error($sformatf("%s completed before the rewrite ended, so the overlap was not tested",
                         reads[i].describe()));
  fw_drain(300_000);

  // pages on the rewritten code read back
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = 400;
  code_ids = '{2};
  fw_write_pages(2 * NUM_CHANNELS, code_ids, 0, DIES_PER_CHANNEL - 1, fresh);
  reads.delete();
  foreach (fresh[i]) reads.push_back(new_read(RING_GC, fresh[i]));
  fw_submit_reads(reads, 4);
  fw_drain(200_000);
  if (sb.count_status(ST_OK) != sb.order.size())
    tb_error($sformatf("%0d of %0d jobs completed OK", sb.count_status(ST_OK), sb.order.size()));

  // Switch cost: the same noisy pages are read twice with every read queued at once, first all on
  // code 0, then alternating on every channel between code 0 and code 3, which holds the same
  // code. The reads, their noise and their decodes are identical, so any extra time in the second
  // group is spent switching codes.
  code_ids = '{0};
  fw_write_pages(per_channel * NUM_CHANNELS, code_ids, 0, DIES_PER_CHANNEL - 1, timed);
  cfg.full_rate();
  foreach (cfg.rreq_ready_pct[c]) begin
    cfg.rreq_ready_pct[c] = 100;
    cfg.rd_gap_pct[c] = 0;
  end
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = 300;
  for (int c = 0; c < NUM_CHANNELS; c++)
    for (int d = 0; d < DIES_PER_CHANNEL; d++) flash[c].retention[d] = real'(drift);
  foreach (timed[i]) begin
    cel_tb_job job = new_read(RING_HOST, timed[i]);
    job.allowed |= mask_of(ST_UNCORRECTABLE);
    single.push_back(job);
  end
  timed_reads(single, span_single, held_single);
  foreach (timed[i]) begin
    cel_tb_job job = new_read(RING_HOST, timed[i]);
    if ((i / NUM_CHANNELS) % 2 == 1) job.code_id = 3;
    job.allowed |= mask_of(ST_UNCORRECTABLE);
    mixed.push_back(job);
  end
  timed_reads(mixed, span_mixed, held_mixed);

  // both groups decode alike, page by page
  foreach (single[i])
    if (single[i].status != mixed[i].status || single[i].cpl_iterations != mixed[i].cpl_iterations
        || single[i].cpl_corrected != mixed[i].cpl_corrected)
      tb_error($sformatf("%s: %s, %0d passes, %0d corrected on code 0, then %s, %0d, %0d on code %0d",
                         timed[i].describe(), status_name(single[i].status),
                         single[i].cpl_iterations, single[i].cpl_corrected,
                         status_name(mixed[i].status), mixed[i].cpl_iterations,
                         mixed[i].cpl_corrected, mixed[i].code_id));

  // A reader that reloaded its copy of a code on a switch would stall for the broadcast of the
  // code, one entry per cycle. Frames reach the engines close to read order, so at least half of
  // the decoded ones would follow a frame of the other code on their engine. The bound allows a
  // quarter of that stall spread over the engines. It is only meaningful when such a stall would
  // have lengthened the first group beyond the bound, which the budget of the tier-1 chapter
  // ((passes + 1) N + D + G cycles per decoded frame, one decoded frame counted per sector)
  // checks below.
  reload = slot_code[0].count;
  pass_cycles = (reload + 7) / 8;
  engine_cycles = 0;
  decoded = 0;
  foreach (single[i])
    if (single[i].cpl_iterations != 0) begin
      engine_cycles += (single[i].cpl_iterations + 1) * pass_cycles + 8 + 6;
      decoded++;
    end
  bound = span_single + longint'(decoded) * reload / (8 * NUM_T1);
  stalled = (engine_cycles + longint'(decoded) * reload / 2) / NUM_T1;
  $display("read-codes: %0d reads at %0d mV, one code %0d cycles, alternating %0d cycles, bound %0d; channels held off %0.0f%% and %0.0f%%; %0d frames decoded, engine floor with a reload stall %0d cycles",
           single.size(), drift, span_single, span_mixed, bound, 100.0 * held_single,
           100.0 * held_mixed, decoded, stalled);
  if (span_mixed > bound)
    tb_error($sformatf("alternating codes took %0d cycles, one code %0d, bound %0d", span_mixed,
                       span_single, bound));
  if (stalled <= bound)
    tb_error($sformatf("a reload stall would give %0d cycles, within the bound %0d, so the groups cannot show it",
                       stalled, bound));
endtask
