task automatic test_read_buserr();
  int code_ids[$] = '{0, 1};
  cel_tb_job written[$];
  cel_tb_job reads[$];
  int failing = 0;
  start_test(6, 4, 6);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(1, code_file("code_mb8.txt"));
  fw_read_tables();

  // clean pages with metadata on every channel
  for (int i = 0; i < 6 * NUM_CHANNELS; i++) begin
    cel_tb_job job = new_write(rng.chance(25) ? RING_GC : RING_HOST, code_ids[i%2],
                               i % NUM_CHANNELS, rng.below(DIES_PER_CHANNEL), 8 * rng.range(1, 8));
    written.push_back(job);
    fw_place(job);
    if (i % 8 == 7) fw_doorbell(RING_HOST);
    if (i % 8 == 7 && sq_published[RING_GC] != sq_tail[RING_GC]) fw_doorbell(RING_GC);
  end
  fw_doorbell(RING_HOST);
  if (sq_published[RING_GC] != sq_tail[RING_GC]) fw_doorbell(RING_GC);
  fw_drain(200_000);

  // an error response on one data or metadata write beat of some reads, the others run around
  // them; the first data beat belongs to frame 0 and the middle one to the last frame
  foreach (written[i]) begin
    cel_tb_job job = new_read(rng.chance(25) ? RING_GC : RING_HOST, written[i]);
    case (i % 5)
      1: mem.add_error(job.data_addr + SECTOR_BYTES / 2, job.data_addr + SECTOR_BYTES / 2 + 32, 1'b1,
                       RESP_SLVERR);
      2: mem.add_error(job.meta_addr + job.meta_len - 8, job.meta_addr + job.meta_len, 1'b1,
                       RESP_DECERR);
      3: mem.add_error(job.data_addr + SECTOR_BYTES - 32, job.data_addr + SECTOR_BYTES, 1'b1,
                       RESP_SLVERR);
      4: mem.add_error(job.data_addr, job.data_addr + 32, 1'b1, RESP_DECERR);
      default: ;
    endcase
    if (i % 5 != 0) begin
      job.allowed = mask_of(ST_BUS_ERROR);
      failing++;
    end
    reads.push_back(job);
  end
  reads.shuffle();
  fw_submit_reads(reads, 5);
  fw_drain(300_000);

  if (sb.count_status(ST_BUS_ERROR) != failing)
    tb_error($sformatf("%0d BUS_ERROR completions, expected %0d", sb.count_status(ST_BUS_ERROR),
                       failing));
  foreach (reads[i])
    if (reads[i].allowed == mask_of(ST_OK) && reads[i].status != ST_OK)
      tb_error($sformatf("%s without an error response completed %s", reads[i].describe(),
                         status_name(reads[i].status)));
  check_no_late_writes(reads);
  $display("read-buserr: %0d BUS_ERROR, %0d OK of %0d reads", sb.count_status(ST_BUS_ERROR),
           sb.count_status(ST_OK) - written.size(), reads.size());
endtask
