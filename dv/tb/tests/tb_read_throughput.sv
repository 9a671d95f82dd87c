// port activity inside the rate window, to place the time when the rate falls short
bit rate_window = 0;
longint unsigned rate_cycles;
longint unsigned rate_taken[NUM_CHANNELS];
longint unsigned rate_held[NUM_CHANNELS];
longint unsigned rate_requests[NUM_CHANNELS];
longint unsigned rate_write_beats;

always @(posedge clk)
  if (rate_window) begin
    rate_cycles++;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      if (rd_tvalid[c] && rd_tready[c]) rate_taken[c]++;
      if (rd_tvalid[c] && !rd_tready[c]) rate_held[c]++;
      if (rreq_valid[c] && rreq_ready[c]) rate_requests[c]++;
    end
    if (axi_wvalid && axi_wready) rate_write_beats++;
  end

// sustained rate of corrected user data with a 50 us sensing time at 425 MHz
task automatic test_read_throughput();
  int code_ids[$] = '{0};
  int count = 400;
  int warmup = 100;
  int tr = 21_250;
  cel_tb_job written[$];
  cel_tb_job reads[$];
  longint unsigned first;
  longint unsigned last;
  longint unsigned raw_bits;
  longint unsigned raw_errors;
  real rate;
  int done;
  start_test(9, 4, 9);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();
  cfg.full_rate();
  foreach (cfg.rreq_ready_pct[c]) begin
    cfg.rreq_ready_pct[c] = 100;
    cfg.rd_gap_pct[c] = 0;
    cfg.die_serial[c] = 0;
  end
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = tr;

  // 57 mV of retention loss gives a raw bit error rate near 1e-3 over the three page types
  for (int c = 0; c < NUM_CHANNELS; c++)
    for (int d = 0; d < DIES_PER_CHANNEL; d++) flash[c].retention[d] = 57.0;
  cq_lag = 0;
  fw_write_pages(count, code_ids, 0, DIES_PER_CHANNEL - 1, written);
  u_apb.write_ok(REG_CHAN_CREDITS, 63);

  // every read must end OK, so every sector counts in the rate
  foreach (written[i]) reads.push_back(new_read(RING_HOST, written[i]));
  foreach (reads[i]) begin
    fw_place(reads[i]);
    if (i % 32 == 31 || i == count - 1) fw_doorbell(RING_HOST);
  end

  // the window opens at the completion after the warm-up and closes at the last one
  rate_cycles = 0;
  rate_write_beats = 0;
  foreach (rate_taken[c]) begin
    rate_taken[c] = 0;
    rate_held[c] = 0;
    rate_requests[c] = 0;
  end
  while (sb.count_status(ST_OK) + sb.count_status(ST_UNCORRECTABLE) - count <= warmup &&
         cycle < 2_500_000)
    wait_cycles(1);
  rate_window = 1;
  fw_drain(2_000_000);
  rate_window = 0;

  // rate over the completions after the warm-up, in completion order
  reads.sort(job) with (job.cpl_cycle);
  first = reads[warmup].cpl_cycle;
  last = reads[count-1].cpl_cycle;
  done = 0;
  for (int i = warmup + 1; i < count; i++) if (reads[i].status == ST_OK) done++;
  rate = real'(done) * SECTOR_BYTES / real'(last - first) * 425.0e6 / 1.0e9;

  // raw bit error rate of the hard reads
  raw_bits = 0;
  raw_errors = 0;
  foreach (reads[i])
    for (int f = 0; f < FRAMES_PER_SECTOR; f++) begin
      bit [31:0] page = reads[i].frame_page(f);
      longint unsigned key = flash[reads[i].channel].page_key(reads[i].die, page);
      int up;
      int down;
      if (!flash[reads[i].channel].last_hard.exists(key)) continue;
      flash[reads[i].channel].raw_errors(reads[i].die, page, flash[reads[i].channel].last_hard[key],
                                         up, down);
      raw_bits += flash[reads[i].channel].last_hard[key].size();
      raw_errors += up + down;
    end
  $display("read throughput: %0.2f GB/s of corrected data at 425 MHz, target 8.9 GB/s (%0d sectors in %0d cycles, raw BER %0.2e)",
           rate, done, last - first, raw_bits == 0 ? 0.0 : real'(raw_errors) / real'(raw_bits));
  report_rate_window(reads, first, last);
  if (rate < 8.9) tb_error($sformatf("read throughput %0.2f GB/s below 8.9 GB/s", rate));
endtask

// where the window's cycles went: channel beats taken and held off, requests issued, data
// written, and the tier-1 budget of the completed decodes ((passes + 1) N + D + G per frame)
function automatic void report_rate_window(cel_tb_job reads[$], longint unsigned first,
                                           longint unsigned last);
  longint unsigned engine = 0;
  int decoded = 0;
  int passes = 0;
  int pass_cycles = (slot_code[0].count + 7) / 8;
  foreach (reads[i])
    if (reads[i].cpl_cycle > first && reads[i].cpl_cycle <= last && reads[i].cpl_iterations != 0) begin
      engine += FRAMES_PER_SECTOR * ((reads[i].cpl_iterations + 1) * pass_cycles + 8 + 6);
      passes += reads[i].cpl_iterations;
      decoded++;
    end
  $display("rate window: %0d cycles (%0d to %0d)", rate_cycles, first, last);
  for (int c = 0; c < NUM_CHANNELS; c++)
    $display("  channel %0d: beats taken %0.1f%%, held off %0.1f%%, idle %0.1f%%, %0d requests, up to %0d outstanding",
             c, 100.0 * rate_taken[c] / rate_cycles, 100.0 * rate_held[c] / rate_cycles,
             100.0 * (rate_cycles - rate_taken[c] - rate_held[c]) / rate_cycles,
             rate_requests[c], outstanding_max[c]);
  $display("  axi write beats %0.1f%% of cycles; %0d sectors decoded, %0.2f passes on average, tier-1 budget %0.1f%% of %0d engines",
           100.0 * rate_write_beats / rate_cycles, decoded,
           decoded == 0 ? 0.0 : real'(passes) / decoded, 100.0 * engine / (NUM_T1 * rate_cycles),
           NUM_T1);
endfunction
