// read requests of one frame of a job that its channel has taken
function automatic int frame_requests(cel_tb_job job, int frame);
  int count = 0;
  foreach (chan_reads[r]) if (read_of(chan_reads[r], job) && chan_reads[r].page[31] == frame) count++;
  return count;
endfunction

// One read with a frame-buffer storage fault in its frame 0, next to reads of other pages without
// one. A single error is corrected on every read of the word, and a double error fails the rung:
// the first on rung 0 reads it again at the same base, and a second ends the frame ECC_ERROR.
task automatic ecc_case(cel_tb_job source, int bits, int count, int expected,
                        cel_tb_job others[$], ref cel_tb_job reads[$]);
  cel_tb_job job = new_read(RING_HOST, source);
  logic [31:0] status;
  int frame_reads = 0;
  int other_reads = 0;
  int offset = -1000;
  job.allowed = mask_of(expected);
  reads.push_back(job);
  u_apb.write_ok(REG_IRQ_STATUS, 32'hFF);
  fb_fault_arm(job.channel, bits, 1, int'(job.tag), 0);
  fw_place(job);
  foreach (others[i]) begin
    cel_tb_job other = new_read(RING_HOST, others[i]);
    reads.push_back(other);
    fw_place(other);
  end
  fw_doorbell(RING_HOST);

  // each further fault is armed once the channel has taken the re-read, so it meets that plane
  for (int k = 1; k < count; k++) begin
    int waited = 0;
    while (frame_requests(job, 0) <= k && job.completions == 0 && waited < 50_000) begin
      wait_cycles(1);
      waited++;
    end
    fb_fault_arm(job.channel, bits, 1, int'(job.tag), 0);
  end
  fw_drain(200_000);
  if (fb_fault_left(job.channel) != 0)
    tb_error($sformatf("%s: %0d of %0d faults never placed", job.describe(),
                       fb_fault_left(job.channel), count));

  // rung-0 reads of the faulty frame, all at one offset
  foreach (chan_reads[r]) begin
    if (!read_of(chan_reads[r], job)) continue;
    if (chan_reads[r].page[31]) begin
      other_reads++;
      continue;
    end
    if (offset != -1000 && chan_reads[r].offset != offset)
      tb_error($sformatf("%s: frame 0 read again at offset %0d, first at %0d", job.describe(),
                         chan_reads[r].offset, offset));
    offset = chan_reads[r].offset;
    frame_reads++;
  end
  if (frame_reads != (bits == 2 ? 2 : 1) || other_reads != FRAMES_PER_SECTOR - 1)
    tb_error($sformatf("%s with %0d faults of %0d bits: frame 0 read %0d times, frame 1 %0d times",
                       job.describe(), count, bits, frame_reads, other_reads));

  // corrected and uncorrectable frame-buffer errors raise their interrupt causes
  u_apb.read_ok(REG_IRQ_STATUS, status);
  wait_cycles(2);
  if (status[5] != (bits == 1) || status[6] != (bits == 2))
    tb_error($sformatf("%s with %0d-bit faults: IRQ_STATUS %08x", job.describe(), bits, status));
  if (!irq) tb_error($sformatf("%s: o_irq low with IRQ_STATUS %08x", job.describe(), status));
  $display("read-ecc: %0d fault(s) of %0d bits on %s: %s, frame 0 read %0d times, IRQ_STATUS %08x",
           count, bits, job.describe(), status_name(job.status), frame_reads, status);
endtask

task automatic test_read_ecc();
  int code_ids[$] = '{0};
  int clean_die = 7;
  cel_tb_job written[$];
  cel_tb_job clean[$];
  cel_tb_job others[$];
  cel_tb_job reads[$];
  reads_watched = 1;
  start_test(6, 4, 6);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();
  u_apb.write_ok(REG_IRQ_ENABLE, 32'h60);

  // noisy pages on every die but the last, whose noiseless pages bypass the decoder
  for (int c = 0; c < NUM_CHANNELS; c++) flash[c].noiseless[clean_die] = 1;
  fw_write_pages(14 * NUM_CHANNELS, code_ids, 0, clean_die - 1, written);
  fw_write_pages(2 * NUM_CHANNELS, code_ids, clean_die, clean_die, clean);
  for (int c = 0; c < NUM_CHANNELS; c++)
    for (int d = 0; d < clean_die; d++) flash[c].retention[d] = 40.0;

  // single errors on a bypassed and on a decoded page, double errors on both that the re-read
  // clears, and two double errors
  for (int n = 0; n < 5; n++) begin
    int bits[5] = '{1, 1, 2, 2, 2};
    int count[5] = '{1, 1, 1, 1, 2};
    cel_tb_job source = (n == 0 || n == 2) ? clean[n] : written[n];
    others.delete();
    for (int i = 0; i < 2 * NUM_CHANNELS; i++)
      others.push_back(written[8 + 2 * NUM_CHANNELS * n + i]);
    ecc_case(source, bits[n], count[n], n == 4 ? ST_ECC_ERROR : ST_OK, others, reads);
  end
  if (sb.count_status(ST_ECC_ERROR) != 1)
    tb_error($sformatf("%0d ECC_ERROR completions, expected 1", sb.count_status(ST_ECC_ERROR)));
  foreach (reads[i])
    if (reads[i].allowed == mask_of(ST_OK) && reads[i].status != ST_OK)
      tb_error($sformatf("%s completed %s", reads[i].describe(), status_name(reads[i].status)));
  check_no_late_writes(reads);
  check_reads_ended(reads);
endtask
