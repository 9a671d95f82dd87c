// drifted pages programmed straight into the nand model from the codec model's codewords
localparam logic [15:0] REG_TRACKER = 16'h21C;
localparam logic [15:0] REG_RL_OFFSET = 16'h600;
localparam int TRK_LEVELS = 4;
localparam int TRK_WARMUP = 16;
localparam int TRK_READS = 48;
localparam int TRK_SWEEP_LOW = -40;
localparam int TRK_SWEEP_HIGH = 24;
localparam int TRK_MIN_COUNTED = 1000;
localparam real TRK_TARGET = 0.95;

class cel_tb_trk_read;
  cel_tb_job job;
  int group;
  int index;
  int page_type;
  int best[$];
  int base;
endclass

function automatic logic [15:0] rl_offset_reg(int channel, int die);
  return REG_RL_OFFSET + 16'(4 * (8 * channel + die));
endfunction

function automatic real trk_retention(int group);
  real levels[TRK_LEVELS] = '{60.0, 120.0, 180.0, 240.0};
  return levels[group];
endfunction

function automatic int hex_digit(byte c);
  if (c >= "a" && c <= "f") return c - "a" + 10;
  if (c >= "A" && c <= "F") return c - "A" + 10;
  return c - "0";
endfunction

// sector data of a tracker page, as trk_pages.py writes it
function automatic void trk_expect(cel_tb_job job, longint unsigned data_seed);
  job.expect_bytes.delete();
  for (int b = 0; b < SECTOR_BYTES; b++) job.expect_bytes.push_back(8'(mix64(data_seed ^ 64'(b))));
  job.has_expect = 1;
endfunction

// Raw bit errors of one programmed frame at every offset of the sweep, as the die would sense
// it now. The page type's bit of a cell toggles each time a rising edge of one of its own levels
// passes the cell's voltage, so each cell adds to the error count over at most five intervals.
function automatic void trk_sweep(int channel, int die, bit [31:0] page, ref int errors[]);
  cel_tb_nand die_model = flash[channel];
  longint unsigned key = die_model.wordline_key(die, page);
  int page_type = int'(page[27:26]);
  int count = die_model.programmed_bits(die, page);
  int span = TRK_SWEEP_HIGH - TRK_SWEEP_LOW + 1;
  int change[] = new[span + 1];
  int own_levels[$];
  foreach (change[i]) change[i] = 0;
  for (int k = 1; k < 8; k++) if (GRAY[k][page_type] != GRAY[k-1][page_type]) own_levels.push_back(k);

  for (int n = 0; n < count; n++) begin
    bit [2:0] value = die_model.cells[key][n];
    real vth = die_model.threshold(key, n, die, value);
    int seen = 0;
    int toggles[$];
    int from;
    bit read_bit;
    toggles.delete();
    for (int k = 1; k < 8; k++)
      if (vth >= die_model.level[k] + TRK_SWEEP_LOW * die_model.level_step[k]) seen = k;
    read_bit = GRAY[seen][page_type];

    // highest offset at which the cell still senses at or above level k
    foreach (own_levels[i]) begin
      int k = own_levels[i];
      int last = int'($floor((vth - die_model.level[k]) / die_model.level_step[k]));
      if (vth >= die_model.level[k] + (last + 1) * die_model.level_step[k]) last++;
      else if (!(vth >= die_model.level[k] + last * die_model.level_step[k])) last--;
      if (last >= TRK_SWEEP_LOW && last < TRK_SWEEP_HIGH) toggles.push_back(last + 1 - TRK_SWEEP_LOW);
    end
    toggles.sort();

    from = 0;
    foreach (toggles[i]) begin
      if (read_bit != value[page_type]) begin
        change[from]++;
        change[toggles[i]]--;
      end
      read_bit = ~read_bit;
      from = toggles[i];
    end
    if (read_bit != value[page_type]) begin
      change[from]++;
      change[span]--;
    end
  end

  errors = new[span];
  errors[0] = change[0];
  for (int i = 1; i < span; i++) errors[i] = errors[i-1] + change[i];
endfunction

// offsets with the fewest raw bit errors over the frames of a sector
function automatic void trk_best(cel_tb_trk_read read);
  cel_tb_job job = read.job;
  int span = TRK_SWEEP_HIGH - TRK_SWEEP_LOW + 1;
  int total[] = new[span];
  int fewest;
  foreach (total[i]) total[i] = 0;
  for (int f = 0; f < FRAMES_PER_SECTOR; f++) begin
    int errors[];
    trk_sweep(job.channel, job.die, job.frame_page(f), errors);
    foreach (total[i]) total[i] += errors[i];
  end
  fewest = total[0];
  foreach (total[i]) if (total[i] < fewest) fewest = total[i];
  read.best.delete();
  foreach (total[i]) if (total[i] == fewest) read.best.push_back(i + TRK_SWEEP_LOW);
  if (read.best[0] == TRK_SWEEP_LOW || read.best[read.best.size()-1] == TRK_SWEEP_HIGH)
    tb_error($sformatf("%s: best offset %0d at the edge of the sweep", job.describe(), read.best[0]));
endfunction

// offset of the first hard read request of a job, or 999 when it made none
function automatic int trk_base(cel_tb_job job);
  foreach (chan_reads[r])
    if (read_of(chan_reads[r], job) && chan_reads[r].soft_count == 0) return chan_reads[r].offset;
  return 999;
endfunction

cel_tb_trk_read trk_sectors[TRK_LEVELS][DIES_PER_CHANNEL][$];

task automatic trk_load_pages(string path);
  int fd = $fopen(path, "r");
  string line;
  int frames = 0;
  if (fd == 0) begin
    tb_error($sformatf("cannot open the tracker pages %s", path));
    return;
  end
  while ($fgets(line, fd) != 0) begin
    int group;
    int channel;
    int die;
    int index;
    bit [31:0] page;
    longint unsigned data_seed;
    int frame;
    int count;
    string text;
    bit bits[];
    if ($sscanf(line, "page %d %d %d %d %h %d %d %d %s", group, channel, die, index, page, data_seed,
                frame, count, text) != 9 || group >= TRK_LEVELS || channel >= NUM_CHANNELS ||
        channel != group % NUM_CHANNELS || die >= DIES_PER_CHANNEL || frame >= FRAMES_PER_SECTOR ||
        text.len() != (count + 3) / 4) begin
      tb_error($sformatf("%s: cannot parse line %0d", path, frames + 1));
      break;
    end
    bits = new[count];
    for (int n = 0; n < count; n++) bits[n] = 1'(hex_digit(text[text.len()-1-n/4]) >> (n % 4));
    flash[channel].write_page(die, page | (32'(frame) << 31), bits, count);
    if (frame == 0) begin
      cel_tb_trk_read sector = new;
      cel_tb_job job = new_read_page(RING_HOST, 0, channel, die, 0, page);
      trk_expect(job, data_seed);
      job.allowed = mask_of(ST_OK) | mask_of(ST_UNCORRECTABLE);
      sector.job = job;
      sector.group = group;
      sector.index = index;
      sector.page_type = int'(page[27:26]);
      if (index != trk_sectors[group][die].size())
        tb_error($sformatf("%s: page %0d of group %0d die %0d out of order", path, index, group, die));
      trk_sectors[group][die].push_back(sector);
    end
    frames++;
  end
  $fclose(fd);
  $display("tracker run: %0d frames programmed from %s", frames, path);
endtask

task automatic test_rl_tracker();
  string pages_path;
  string trk_log;
  int trk_fd = 0;
  logic [31:0] tracker_word;
  int counted[TRK_LEVELS];
  int near_best[TRK_LEVELS];
  int type_counted[3] = '{0, 0, 0};
  int level_type_counted[TRK_LEVELS][3];
  int level_type_within[TRK_LEVELS][3];
  int all_counted = 0;
  int all_within = 0;
  real share;
  int reads_per_die = sectors(TRK_READS);
  int expected_counted = 0;
  int done = 0;
  int past_rung0 = 0;
  int uncorrectable = 0;
  int within_so_far = 0;
  int dies = DIES_PER_CHANNEL;
  reads_watched = 1;

  foreach (counted[g]) begin
    counted[g] = 0;
    near_best[g] = 0;
    foreach (level_type_counted[g][t]) begin
      level_type_counted[g][t] = 0;
      level_type_within[g][t] = 0;
    end
  end
  if ($value$plusargs("TRK_DIES=%d", dies) && (dies < 1 || dies > DIES_PER_CHANNEL)) begin
    tb_error($sformatf("+TRK_DIES=%0d outside 1 to %0d", dies, DIES_PER_CHANNEL));
    return;
  end
  if (!$value$plusargs("PAGES=%s", pages_path)) begin
    tb_error("no +PAGES file of tracker pages");
    return;
  end
  if (!$value$plusargs("TRACKER=%h", tracker_word)) begin
    tb_error("no +TRACKER word from the tracker model");
    return;
  end
  if ($value$plusargs("TRK_LOG=%s", trk_log)) trk_fd = $fopen(trk_log, "w");
  cfg.full_rate();
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = 150 + 10 * d;
  start_test(7, 3, 8);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();
  trk_load_pages(pages_path);
  u_apb.write_ok(REG_TRACKER, tracker_word);

  // the short run reads the first +SECTORS pages of the first +TRK_DIES dies of each channel
  for (int g = 0; g < TRK_LEVELS; g++)
    for (int d = 0; d < dies; d++) begin
      if (trk_sectors[g][d].size() < reads_per_die)
        tb_error($sformatf("%s holds %0d pages of group %0d die %0d, fewer than %0d", pages_path,
                           trk_sectors[g][d].size(), g, d, reads_per_die));
      else
        trk_sectors[g][d] = trk_sectors[g][d][0:reads_per_die-1];
      expected_counted += trk_sectors[g][d].size() > TRK_WARMUP ?
          trk_sectors[g][d].size() - TRK_WARMUP : 0;
    end

  for (int pass = 0; pass * NUM_CHANNELS < TRK_LEVELS; pass++) begin
    int next[TRK_LEVELS][DIES_PER_CHANNEL];
    cel_tb_trk_read open[TRK_LEVELS][DIES_PER_CHANNEL];
    int left = 0;
    for (int g = pass * NUM_CHANNELS; g < (pass + 1) * NUM_CHANNELS && g < TRK_LEVELS; g++)
      for (int d = 0; d < dies; d++) begin
        flash[g % NUM_CHANNELS].retention[d] = trk_retention(g);
        u_apb.write_ok(rl_offset_reg(g % NUM_CHANNELS, d), 0);
        next[g][d] = 0;
        open[g][d] = null;
        left += trk_sectors[g][d].size();
      end

    // one read per die in flight, so that every read sees the offset its predecessor left
    while (left > 0) begin
      bit placed = 0;
      for (int g = pass * NUM_CHANNELS; g < (pass + 1) * NUM_CHANNELS && g < TRK_LEVELS; g++)
        for (int d = 0; d < dies; d++) begin
          cel_tb_trk_read read = open[g][d];
          if (read != null && read.job.completions != 0) begin
            int distance = 999;
            read.base = trk_base(read.job);
            foreach (read.best[i])
              if ((read.base > read.best[i] ? read.base - read.best[i] : read.best[i] - read.base) <
                  distance)
                distance = read.base > read.best[i] ? read.base - read.best[i] :
                    read.best[i] - read.base;
            if (read.index >= TRK_WARMUP) begin
              counted[g]++;
              type_counted[read.page_type]++;
              level_type_counted[g][read.page_type]++;
              if (distance <= 1) begin
                near_best[g]++;
                level_type_within[g][read.page_type]++;
                within_so_far++;
              end
            end
            done++;
            if (read.job.cpl_rung != 0) past_rung0++;
            if (read.job.status == ST_UNCORRECTABLE) uncorrectable++;
            if (done % 64 == 0) begin
              $display("tracker run: pass %0d, %0d reads at cycle %0d, %0d past rung 0, %0d uncorrectable, %0d counted within one step",
                       pass, done, cycle, past_rung0, uncorrectable, within_so_far);
              $fflush();
            end
            if (trk_fd != 0) begin
              $fwrite(trk_fd, "trk tag %0d group %0d ch %0d die %0d index %0d type %0d base %0d best",
                      read.job.tag, g, read.job.channel, d, read.index, read.page_type, read.base);
              foreach (read.best[i]) $fwrite(trk_fd, " %0d", read.best[i]);
              $fwrite(trk_fd, "\n");
            end
            open[g][d] = null;
            left--;
          end
          if (open[g][d] == null && next[g][d] < trk_sectors[g][d].size()) begin
            read = trk_sectors[g][d][next[g][d]++];
            trk_best(read);
            fw_place(read.job);
            open[g][d] = read;
            placed = 1;
          end
        end
      if (placed) fw_doorbell(RING_HOST);
      wait_cycles(16);
    end
  end
  if (trk_fd != 0) $fclose(trk_fd);

  for (int g = 0; g < TRK_LEVELS; g++) begin
    $display("tracker run: %0.0f mV, %0d of %0d counted reads within one step", trk_retention(g),
             near_best[g], counted[g]);
    foreach (level_type_counted[g][t])
      $display("tracker run: %0.0f mV, page type %0d, %0d of %0d counted reads within one step",
               trk_retention(g), t, level_type_within[g][t], level_type_counted[g][t]);
    all_counted += counted[g];
    all_within += near_best[g];
  end
  $display("tracker run: %0d reads in %0d cycles, %0d past rung 0, %0d uncorrectable", done, cycle,
           past_rung0, uncorrectable);
  share = all_counted == 0 ? 0.0 : real'(all_within) / real'(all_counted);
  $display("tracker run: %0d of %0d counted reads within one step of the best level, %0.1f%% (target %0.0f%%)",
           all_within, all_counted, 100.0 * share, 100.0 * TRK_TARGET);
  if (all_counted != expected_counted)
    tb_error($sformatf("tracker run counted %0d reads, expected %0d", all_counted, expected_counted));
  if (reads_per_die == TRK_READS && all_counted < TRK_MIN_COUNTED)
    tb_error($sformatf("tracker run counted %0d reads, fewer than %0d", all_counted, TRK_MIN_COUNTED));
  foreach (type_counted[t])
    if (type_counted[t] == 0) tb_error($sformatf("tracker run counted no read of page type %0d", t));
  if (share < TRK_TARGET)
    tb_error($sformatf("tracker run: %0.1f%% of counted reads within one step, target %0.0f%%",
                       100.0 * share, 100.0 * TRK_TARGET));
endtask

function automatic bit trk_same(int a[$], int b[$]);
  if (a.size() != b.size()) return 0;
  foreach (a[i]) if (a[i] != b[i]) return 0;
  return 1;
endfunction

function automatic bit trk_member(int value, int set[$]);
  foreach (set[i]) if (set[i] == value) return 1;
  return 0;
endfunction

// hard and soft requests of one frame of a ladder job against its base and the retry table
function automatic void trk_check_ladder(cel_tb_job job, int frame, int retries, int retry_table[8]);
  int hard_offsets[$];
  int soft_offsets[$];
  int expected[$];
  hard_offsets.delete();
  soft_offsets.delete();
  expected.delete();
  foreach (chan_reads[r])
    if (read_of(chan_reads[r], job) && chan_reads[r].page[31] == 1'(frame)) begin
      if (chan_reads[r].soft_count == 0) hard_offsets.push_back(chan_reads[r].offset);
      else soft_offsets.push_back(chan_reads[r].offset);
    end
  if (hard_offsets.size() == 0) begin
    tb_error($sformatf("%s frame %0d: no hard read request", job.describe(), frame));
    return;
  end
  expected.push_back(hard_offsets[0]);
  for (int i = 0; i < retries; i++) begin
    int offset = hard_offsets[0] + retry_table[i%8];
    expected.push_back(offset > 127 ? 127 : offset < -128 ? -128 : offset);
  end
  if (!trk_same(hard_offsets, expected))
    tb_error($sformatf("%s frame %0d: hard reads at %p, expected base %0d and each retry once (%p)",
                       job.describe(), frame, hard_offsets, hard_offsets[0], expected));
  if (soft_offsets.size() != 1)
    tb_error($sformatf("%s frame %0d: %0d soft reads", job.describe(), frame, soft_offsets.size()));
  else if (!trk_member(soft_offsets[0], expected))
    tb_error($sformatf("%s frame %0d: soft read at %0d, not at one of the hard rungs %p",
                       job.describe(), frame, soft_offsets[0], expected));
  $display("ladder of %s frame %0d: hard reads %p, soft read %p", job.describe(), frame, hard_offsets, soft_offsets);
endfunction

// hard read requests of frame 0 of a job
function automatic int trk_hard_requests(cel_tb_job job);
  int count = 0;
  foreach (chan_reads[r])
    if (read_of(chan_reads[r], job) && chan_reads[r].soft_count == 0 && !chan_reads[r].page[31])
      count++;
  return count;
endfunction

// design review finding 10: the die's offset moves while a job climbs its ladder, first by a
// firmware write and then by the tracker's own rule
task automatic test_rl_tracker_ladder();
  localparam int DIE = 2;
  localparam int RETRIES = 4;
  int retry_table[8] = '{-2, -4, -6, -8, 2, 4, -10, 6};
  logic [31:0] tracker_word;
  logic [31:0] value;
  cel_tb_job sources[$];
  cel_tb_job ladder_reads[$];
  cel_tb_job lower_reads[$];
  int base;
  int moved = 0;
  reads_watched = 1;
  if (!$value$plusargs("TRACKER=%h", tracker_word)) begin
    tb_error("no +TRACKER word from the tracker model");
    return;
  end
  start_test(5, 4, 6);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();
  u_apb.write_ok(REG_LADDER, 32'(ladder_word(RETRIES)));

  // two ladder pages of the middle and upper types, then lower pages that move the tracker
  for (int i = 0; i < 10; i++) begin
    cel_tb_job job = new_write(RING_HOST, 0, 0, DIE, 0);
    job.page[27:26] = i < 2 ? 2'(i + 1) : 2'd0;
    sources.push_back(job);
    fw_place(job);
  end
  fw_doorbell(RING_HOST);
  fw_drain(400_000);
  u_apb.write_ok(REG_TRACKER, tracker_word);
  flash[0].retention[DIE] = 520.0;
  foreach (sources[i]) begin
    cel_tb_job job = new_read(RING_HOST, sources[i]);
    job.allowed = i < 2 ? mask_of(ST_UNCORRECTABLE) : mask_of(ST_OK) | mask_of(ST_UNCORRECTABLE);
    job.check_counts = 0;
    if (i < 2) ladder_reads.push_back(job);
    else lower_reads.push_back(job);
  end

  // firmware write once the first retry has been requested
  fw_submit(ladder_reads[0]);
  while (trk_hard_requests(ladder_reads[0]) < 2 && ladder_reads[0].completions == 0) wait_cycles(8);
  base = trk_base(ladder_reads[0]);
  u_apb.write_ok(rl_offset_reg(0, DIE), 32'(8'(base + 5)));
  u_apb.read_ok(rl_offset_reg(0, DIE), value);
  if (value[7:0] != 8'(base + 5))
    tb_error($sformatf("RL_OFFSET reads %02x after a write of %02x", value[7:0], 8'(base + 5)));
  if (trk_hard_requests(ladder_reads[0]) > RETRIES)
    tb_error($sformatf("%s issued every retry before the firmware write", ladder_reads[0].describe()));
  fw_drain(600_000);
  for (int f = 0; f < FRAMES_PER_SECTOR; f++) trk_check_ladder(ladder_reads[0], f, RETRIES, retry_table);

  // the lower pages' rung-0 reads move the offset while the second job retries
  fw_submit(ladder_reads[1]);
  while (trk_base(ladder_reads[1]) == 999 && ladder_reads[1].completions == 0) wait_cycles(8);
  base = trk_base(ladder_reads[1]);
  fw_submit_reads(lower_reads, 8);
  while (ladder_reads[1].completions == 0) begin
    int issued = trk_hard_requests(ladder_reads[1]);
    u_apb.read_ok(rl_offset_reg(0, DIE), value);
    if (int'($signed(value[7:0])) != base && issued <= RETRIES) moved++;
    wait_cycles(32);
  end
  fw_drain(1_500_000);
  for (int f = 0; f < FRAMES_PER_SECTOR; f++) trk_check_ladder(ladder_reads[1], f, RETRIES, retry_table);
  $display("tracker moved from the base %0d in %0d polls during the second ladder", base, moved);
  if (moved == 0)
    tb_error($sformatf("the tracker never left the base %0d of %s before its last retry", base,
                       ladder_reads[1].describe()));
  flash[0].retention[DIE] = 0.0;
endtask
