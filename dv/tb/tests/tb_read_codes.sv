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

// submits a group of reads at once and returns its completion span, the cycles from the doorbell
// to its first completion and the smallest share of the span in which a channel was held off
task automatic timed_reads(cel_tb_job reads[$], output longint unsigned span,
                           output longint unsigned lead, output real held);
  longint unsigned start[NUM_CHANNELS];
  longint unsigned doorbell;
  foreach (start[c]) start[c] = codes_held[c];
  foreach (reads[i]) fw_place(reads[i]);
  doorbell = cycle;
  fw_doorbell(RING_HOST);
  fw_drain(400_000);
  span = completion_span(reads);
  lead = 0;
  foreach (reads[i])
    if (reads[i].completions != 0 && (lead == 0 || reads[i].cpl_cycle - doorbell < lead))
      lead = reads[i].cpl_cycle - doorbell;
  held = 1.0;
  for (int c = 0; c < NUM_CHANNELS; c++)
    if (real'(codes_held[c] - start[c]) / real'(span) < held)
      held = real'(codes_held[c] - start[c]) / real'(span);
endtask

// slots of one column's rows in a packed cycle whose taken slots are set in used, or -1
function automatic int codes_fit(int rows[$], int used, bit second);
  int order[3] = second ? '{2, 0, 1} : '{0, 2, 1};
  foreach (rows[i]) begin
    bit placed = 0;
    foreach (order[k]) begin
      int slot = (rows[i] + order[k]) % 8;
      if (!placed && !used[slot]) begin
        used[slot] = 1'b1;
        placed = 1;
      end
    end
    if (!placed) return -1;
  end
  return used;
endfunction

// cycles per pass N of a frame with the given payload columns, from the packing of the tier-1
// chapter: three open cycles, a column in the oldest one that has its bank free and a slot for
// every row, information and parity columns packed apart
function automatic int codes_pass_cycles(cel_tb_code code, int payload_columns);
  int info_reach = 0;
  int parity = 0;
  for (int segment = 0; segment < 2; segment++) begin
    int used[$];
    int banks[$];
    int top = -1;
    int reach = 0;
    for (int column = segment ? code.kb : 0; column < (segment ? code.nb : code.kb); column++) begin
      int rows[$];
      int chosen = -1;
      int fit = -1;
      int placed;
      foreach (code.col[e]) if (code.col[e] == column) rows.push_back(code.row[e]);
      rows.sort() with (16 * (item % 8) + item);
      foreach (used[o])
        if (chosen < 0 && !banks[o][column%8]) begin
          fit = codes_fit(rows, used[o], 0);
          if (fit < 0) fit = codes_fit(rows, used[o], 1);
          if (fit >= 0) chosen = o;
        end
      if (chosen < 0) begin
        if (used.size() == 3) begin
          void'(used.pop_front());
          void'(banks.pop_front());
        end
        used.push_back(0);
        banks.push_back(0);
        top++;
        chosen = used.size() - 1;
        fit = codes_fit(rows, 0, 0);
        if (fit < 0) fit = codes_fit(rows, 0, 1);
      end
      used[chosen] = fit;
      banks[chosen] |= 1 << (column % 8);
      placed = top - (used.size() - 1 - chosen);
      if (placed + 1 > reach) reach = placed + 1;
      if (!segment && column == payload_columns - 1) info_reach = reach;
    end
    if (segment) parity = top + 1;
  end
  return info_reach + parity;
endfunction

task automatic test_read_codes();
  int code_ids[$];
  // the large build shares the timed frames over four engines, so it reads more of them
  int per_channel = NUM_T1 == 1 ? 16 : 24;
  int error_rate = 500;
  int sense_cycles = 300;
  string timed_code = "code_w5.txt";
  cel_tb_job written[$];
  cel_tb_job reads[$];
  cel_tb_job fresh[$];
  cel_tb_job timed[$];
  cel_tb_job single[$];
  cel_tb_job mixed[$];
  logic [31:0] ctrl;
  longint unsigned span_single;
  longint unsigned span_mixed;
  longint unsigned lead_single;
  longint unsigned lead_mixed;
  longint unsigned bound;
  longint engine_cycles;
  longint early;
  longint stalled;
  int decoded;
  int reload;
  int beats;
  real held_single;
  real held_mixed;
  bit planted[int];
  void'($value$plusargs("CODES_PAGES=%d", per_channel));
  void'($value$plusargs("CODES_ERROR_RATE=%d", error_rate));
  void'($value$plusargs("CODES_TIMED=%s", timed_code));
  start_test(7, 4, 7);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(1, code_file("code_mb16.txt"));
  fw_load_code(2, code_file("code_mb8.txt"));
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

  // Switch cost: the same pages are read twice with every read queued at once, first all on
  // code 4 and then alternating on every channel between code 4 and code 5, which holds the same
  // code. The reads, their errors and their decodes are identical, so any extra time in the second
  // group is spent switching codes. A pass of the weight-5 code takes about 136 cycles, so the
  // engines and not the channels set the pace.
  fw_load_code(4, code_file(timed_code));
  fw_load_code(5, code_file(timed_code));
  code_ids = '{4};
  fw_write_pages(per_channel * NUM_CHANNELS, code_ids, 0, DIES_PER_CHANNEL - 1, timed);
  cfg.full_rate();
  foreach (cfg.rreq_ready_pct[c]) begin
    cfg.rreq_ready_pct[c] = 100;
    cfg.rd_gap_pct[c] = 0;
  end
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = sense_cycles;

  // The dies read without noise, and frame 0 of every page carries one planted error per
  // error_rate bits. Frame 1 of a small-build page reads clean and is not decoded, so that a
  // completion gives the passes of the only decode of its sector.
  for (int c = 0; c < NUM_CHANNELS; c++)
    for (int d = 0; d < DIES_PER_CHANNEL; d++) begin
      flash[c].noiseless[d] = 1;
      flash[c].retention[d] = 0.0;
    end
  beats = 0;
  foreach (timed[i]) begin
    int length = timed[i].frame_tx_bits();
    planted.delete();
    while (planted.size() < length / error_rate) planted[rng.below(length)] = 1;
    foreach (planted[n]) flash[timed[i].channel].plant_flip(timed[i].die, timed[i].page, n);
    if (beats == 0 || (length + CHAN_DATA_W - 1) / CHAN_DATA_W < beats)
      beats = (length + CHAN_DATA_W - 1) / CHAN_DATA_W;
  end

  foreach (timed[i]) begin
    cel_tb_job job = new_read(RING_HOST, timed[i]);
    job.allowed |= mask_of(ST_UNCORRECTABLE);
    single.push_back(job);
  end
  timed_reads(single, span_single, lead_single, held_single);
  foreach (timed[i]) begin
    cel_tb_job job = new_read(RING_HOST, timed[i]);
    if ((i / NUM_CHANNELS) % 2 == 1) job.code_id = 5;
    job.allowed |= mask_of(ST_UNCORRECTABLE);
    mixed.push_back(job);
  end
  timed_reads(mixed, span_mixed, lead_mixed, held_mixed);

  // both groups decode alike, page by page
  foreach (single[i])
    if (single[i].status != mixed[i].status || single[i].cpl_iterations != mixed[i].cpl_iterations
        || single[i].cpl_corrected != mixed[i].cpl_corrected)
      tb_error($sformatf("%s: %s, %0d passes, %0d corrected on code 4, then %s, %0d, %0d on code %0d",
                         timed[i].describe(), status_name(single[i].status),
                         single[i].cpl_iterations, single[i].cpl_corrected,
                         status_name(mixed[i].status), mixed[i].cpl_iterations,
                         mixed[i].cpl_corrected, mixed[i].code_id));

  // A reader that reloaded its copy of a code on a switch would stall for the broadcast of the
  // code, one entry per cycle. Frames reach the engines close to read order, so at least half of
  // the decoded ones would follow a frame of the other code on their engine. The bound allows a
  // quarter of that stall spread over the engines. It is only meaningful when such a stall would
  // have lengthened the first group beyond the bound. The check below takes the least time of
  // every decode, t + 1 + G with t at least passes N + D, and leaves out the work an engine may
  // have done before the first completion, which cannot start before a first plane has been
  // sensed and sent.
  reload = slot_code[4].count;
  engine_cycles = 0;
  decoded = 0;
  foreach (single[i])
    if (single[i].cpl_iterations != 0) begin
      int payload = 8 * (FRAME_DATA_BYTES + single[i].meta_len / FRAMES_PER_SECTOR + CRC_BYTES);
      int pass = codes_pass_cycles(slot_code[4], (payload + Z - 1) / Z);
      engine_cycles += single[i].cpl_iterations * pass + 8 + 1 + 6;
      decoded++;
    end
  bound = span_single + longint'(decoded) * reload / (8 * NUM_T1);
  early = longint'(lead_single) - sense_cycles - beats;
  stalled = (engine_cycles + longint'(decoded / 2) * reload) / NUM_T1 - early;
  $display("read-codes: %0d reads on %s, one code %0d cycles, alternating %0d cycles, bound %0d; first completions after %0d and %0d cycles; channels held off %0.0f%% and %0.0f%%; %0d frames decoded, least engine time with a reload stall %0d cycles",
           single.size(), timed_code, span_single, span_mixed, bound, lead_single, lead_mixed,
           100.0 * held_single, 100.0 * held_mixed, decoded, stalled);
  if (span_mixed > bound)
    tb_error($sformatf("alternating codes took %0d cycles, one code %0d, bound %0d", span_mixed,
                       span_single, bound));
  if (stalled <= longint'(bound))
    tb_error($sformatf("a reload stall would give at least %0d cycles, within the bound %0d, so the groups cannot show it",
                       stalled, bound));
endtask
