// pages of dv/tests/cases/ladder_cases.txt, each sector ending on a known rung at a known drift
typedef struct {
  string name;
  int channel;
  int die;
  bit [31:0] page;
  longint unsigned data_seed;
  int drift;
  int retries;
  int t2_ctrl;
  int retry_offsets[16];
  int frames;
  int rung[2];
  int ok[2];
} ladder_case_t;

localparam logic [15:0] REG_T2_CTRL = 16'h20C;
localparam logic [15:0] REG_LADDER = 16'h218;
localparam logic [15:0] REG_LLR_TABLE = 16'h400;
localparam logic [15:0] REG_RETRY_TABLE = 16'h500;
localparam int LADDER_SOFT2 = 2 << 4;

function automatic int ladder_word(int retries);
  int reset_value = NUM_CHANNELS > 2 ? 32'h2424 : 32'h2224;
  return (reset_value & ~32'h3F) | LADDER_SOFT2 | retries;
endfunction

function automatic void load_ladder_cases(ref ladder_case_t cases[$]);
  string path = {cases_dir, "/ladder_cases.txt"};
  string build = NUM_CHANNELS > 2 ? "large" : "small";
  string line;
  int fd = $fopen(path, "r");
  if (fd == 0) begin
    tb_error($sformatf("cannot open %s", path));
    return;
  end
  while ($fgets(line, fd) != 0) begin
    ladder_case_t c;
    string kind;
    int words = 0;
    if (line.len() < 2 || line[0] == "#") continue;
    for (int i = 0; i < line.len(); i++)
      if (line[i] != " " && line[i] != "\n" && (i == 0 || line[i-1] == " ")) words++;

    // $sscanf returns -1 here when the line ends before its format, so the words are counted
    c.frames = (words - 25) / 2;
    if (words != 27 && words != 29) begin
      tb_error($sformatf("%s: cannot parse %s", path, line));
      continue;
    end
    void'($sscanf(line,
                  "%s %s %d %d %h %d %d %d %h %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d",
                  kind, c.name, c.channel, c.die, c.page, c.data_seed, c.drift, c.retries,
                  c.t2_ctrl, c.retry_offsets[0], c.retry_offsets[1], c.retry_offsets[2],
                  c.retry_offsets[3], c.retry_offsets[4], c.retry_offsets[5], c.retry_offsets[6],
                  c.retry_offsets[7], c.retry_offsets[8], c.retry_offsets[9], c.retry_offsets[10],
                  c.retry_offsets[11], c.retry_offsets[12], c.retry_offsets[13],
                  c.retry_offsets[14], c.retry_offsets[15], c.rung[0], c.ok[0]));
    if (words == 29) begin
      string head;
      void'($sscanf(line, "%s %s %s %s %s %s %s %s %s %s %s %s %s %s %s %s %s %s %s %s %s %s %s %s %s %s %s %d %d",
                    head, head, head, head, head, head, head, head, head, head, head, head, head,
                    head, head, head, head, head, head, head, head, head, head, head, head, head,
                    head, c.rung[1], c.ok[1]));
    end
    if (kind == build && c.frames != FRAMES_PER_SECTOR) begin
      tb_error($sformatf("%s: %0d frames in %s", path, c.frames, line));
      continue;
    end
    if (kind == build) cases.push_back(c);
  end
  $fclose(fd);
  if (cases.size() == 0) tb_error($sformatf("%s holds no %s case", path, build));
endfunction

// write job of a case page: sector byte b is mix64(data_seed ^ b)
task automatic ladder_program(ladder_case_t c, output cel_tb_job job);
  job = new_write(RING_HOST, 0, c.channel, c.die, 0);
  job.page = c.page;
  for (int b = 0; b < SECTOR_BYTES; b++)
    mem.write_byte(job.data_addr + b, 8'(mix64(c.data_seed ^ 64'(b))));
  fw_submit(job);
endtask

task automatic ladder_settings(int retries, int t2_ctrl, int retry_offsets[16]);
  u_apb.write_ok(REG_LADDER, 32'(ladder_word(retries)));
  u_apb.write_ok(REG_T2_CTRL, 32'(t2_ctrl));
  for (int i = 0; i < 16; i++) u_apb.write_ok(REG_RETRY_TABLE + 16'(4 * i), 32'(8'(retry_offsets[i])));
endtask

function automatic int ladder_expected_status(ladder_case_t c);
  for (int f = 0; f < c.frames; f++) if (!c.ok[f]) return ST_UNCORRECTABLE;
  return ST_OK;
endfunction

function automatic int ladder_expected_rung(ladder_case_t c);
  int rung = 0;
  for (int f = 0; f < c.frames; f++) if (c.rung[f] > rung) rung = c.rung[f];
  return rung;
endfunction

// one read of a case page at its drift, alone on the block
task automatic ladder_read(ladder_case_t c, cel_tb_job source, int allowed, output cel_tb_job job);
  flash[c.channel].retention[c.die] = real'(c.drift);
  job = new_read(RING_HOST, source);
  job.allowed = allowed;
  job.check_counts = 0;
  fw_submit(job);
  fw_drain(400_000);
  flash[c.channel].retention[c.die] = 0.0;
endtask

// One read of a case page whose die drifts on by extra_drift once every hard rung of the read
// has been sensed, so plane 0 of its soft read disagrees with the hard read at the same offset.
task automatic ladder_disagree(ladder_case_t c, cel_tb_job source, int extra_drift);
  cel_tb_job job;
  bit hard[FRAMES_PER_SECTOR][];
  int hard_ended = 0;
  int differ = 0;
  ladder_settings(c.retries, c.t2_ctrl, c.retry_offsets);
  flash[c.channel].retention[c.die] = real'(c.drift);
  job = new_read(RING_HOST, source);
  job.allowed = mask_of(ST_OK) | mask_of(ST_UNCORRECTABLE);
  job.check_counts = 0;
  fw_submit(job);
  for (int waited = 0; waited < 200_000 && job.completions == 0; waited += 4) begin
    hard_ended = 0;
    foreach (chan_reads[r])
      if (read_of(chan_reads[r], job) && chan_reads[r].soft_count == 0 && chan_reads[r].ended != 0)
        hard_ended++;
    if (hard_ended == (c.retries + 1) * FRAMES_PER_SECTOR) break;
    wait_cycles(4);
  end
  if (hard_ended != (c.retries + 1) * FRAMES_PER_SECTOR || job.completions != 0) begin
    tb_error($sformatf("%s: %0d hard reads ended before the soft rung, expected %0d",
                       job.describe(), hard_ended, (c.retries + 1) * FRAMES_PER_SECTOR));
    fw_drain(400_000);
    flash[c.channel].retention[c.die] = 0.0;
    return;
  end
  for (int f = 0; f < FRAMES_PER_SECTOR; f++)
    hard[f] = flash[c.channel].last_hard[flash[c.channel].page_key(c.die, job.frame_page(f))];

  flash[c.channel].retention[c.die] = real'(c.drift + extra_drift);
  fw_drain(400_000);
  flash[c.channel].retention[c.die] = 0.0;
  if (ladder_read_taken(job, 1) == 0)
    tb_error($sformatf("%s: no soft read after the drift moved", job.describe()));
  for (int f = 0; f < FRAMES_PER_SECTOR; f++) begin
    bit sensed[] = flash[c.channel].last_hard[flash[c.channel].page_key(c.die, job.frame_page(f))];
    foreach (sensed[n]) if (n < hard[f].size() && sensed[n] != hard[f][n]) differ++;
  end
  $display("ladder case %s, soft read %0d mV further drifted: %0d bits differ from the hard read, %s rung %0d",
           c.name, extra_drift, differ, status_name(job.status), job.cpl_rung);
  if (differ == 0)
    tb_error($sformatf("%s: the soft read agrees with the hard read", job.describe()));
endtask

task automatic test_read_ladder();
  ladder_case_t cases[$];
  cel_tb_job written[$];
  cel_tb_job job;
  cel_tb_job twin;
  int lane = 21;
  int twin_retries = 2;
  int saturated = 0;
  int retry = -1;
  reads_watched = 1;
  start_test(5, 4, 6);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(4, code_file("code_twin.txt"));
  fw_read_tables();
  load_ladder_cases(cases);
  if (cases.size() == 0) return;

  // program every case page, then read each alone with its own ladder settings
  foreach (cases[i]) begin
    ladder_program(cases[i], job);
    written.push_back(job);
  end
  fw_drain(400_000);
  foreach (cases[i]) begin
    cel_tb_job read;
    ladder_settings(cases[i].retries, cases[i].t2_ctrl, cases[i].retry_offsets);
    ladder_read(cases[i], written[i], mask_of(ladder_expected_status(cases[i])), read);
    $display("ladder case %s: %s rung %0d iterations %0d, expected %s rung %0d", cases[i].name,
             status_name(read.status), read.cpl_rung, read.cpl_iterations, status_name(
             ladder_expected_status(cases[i])), ladder_expected_rung(cases[i]));
    if (read.completions == 1 && read.cpl_rung != ladder_expected_rung(cases[i]))
      tb_error($sformatf("ladder case %s: %s ended at rung %0d, expected %0d", cases[i].name,
                         read.describe(), read.cpl_rung, ladder_expected_rung(cases[i])));
    if (cases[i].name == "soft") saturated = i;
    if (cases[i].name == "retry") retry = i;
  end

  // a double frame-buffer error in the first retry's plane: that rung is read again
  if (retry >= 0) begin
    int requests = 0;
    flash[cases[retry].channel].retention[cases[retry].die] = real'(cases[retry].drift);
    ladder_settings(cases[retry].retries, cases[retry].t2_ctrl, cases[retry].retry_offsets);
    job = new_read(RING_HOST, written[retry]);
    job.allowed = mask_of(ST_OK);
    job.check_counts = 0;
    fw_submit(job);
    for (int waited = 0; waited < 100_000 && job.completions == 0; waited += 4) begin
      requests = 0;
      foreach (chan_reads[r]) if (read_of(chan_reads[r], job) && chan_reads[r].ended != 0) requests++;
      if (requests == FRAMES_PER_SECTOR) break;
      wait_cycles(4);
    end
    fb_fault_arm(job.channel, 2, 1, int'(job.tag), 0);
    fw_drain(400_000);
    flash[cases[retry].channel].retention[cases[retry].die] = 0.0;
    if (fb_fault_left(job.channel) != 0) tb_error($sformatf("%s: retry plane fault never placed",
                                                            job.describe()));
    $display("ladder case %s with a double error on rung 1: %s rung %0d", cases[retry].name,
             status_name(job.status), job.cpl_rung);
  end

  // the soft case again with saturated tables, whose -8 entries tier 2 takes as -7
  u_apb.write_ok(REG_LLR_TABLE + 16'(4 * (8 * cases[saturated].channel + cases[saturated].die)),
                 llr_word(1));
  ladder_settings(cases[saturated].retries, cases[saturated].t2_ctrl, cases[saturated].retry_offsets);
  ladder_read(cases[saturated], written[saturated], mask_of(ST_OK) | mask_of(ST_UNCORRECTABLE),
              job);
  $display("ladder case %s, saturated LLR table: %s rung %0d", cases[saturated].name, status_name(
           job.status), job.cpl_rung);
  u_apb.write_ok(REG_LLR_TABLE + 16'(4 * (8 * cases[saturated].channel + cases[saturated].die)),
                 llr_word(0));

  // the soft case with a soft read that disagrees with its hard read
  ladder_disagree(cases[saturated], written[saturated], 12);

  // a planted weight-2 codeword of twin on a noiseless die: every rung converges to it
  flash[0].noiseless[5] = 1;
  twin = new_write(RING_HOST, 4, 0, 5, 0);
  fw_submit(twin);
  fw_drain(100_000);
  flash[0].plant_flip(5, twin.page, 5 * Z + lane);
  flash[0].plant_flip(5, twin.page, 69 * Z + lane);
  ladder_settings(twin_retries, 32'h4114, cases[0].retry_offsets);
  job = new_read(RING_HOST, twin);
  job.may_miscorrect = 1;
  job.allowed = mask_of(ST_UNCORRECTABLE);
  fw_submit(job);
  fw_drain(400_000);
  if (job.completions == 1 && (!job.cpl_flags[2] || job.cpl_rung != twin_retries + 2))
    tb_error($sformatf("%s: twin codeword ended at rung %0d with flags %02x, expected rung %0d and the miscorrection flag",
                       job.describe(), job.cpl_rung, job.cpl_flags, twin_retries + 2));
endtask
