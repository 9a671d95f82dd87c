// accesses to the metadata buffer of a job, eight bytes before its address included
function automatic int meta_zero_touches(cel_tb_job job);
  return mem.touches(job.meta_addr - 8, job.meta_addr + META_MAX_BYTES, job.place_cycle);
endfunction

// A descriptor with meta_len 0 carries a meta_addr eight bytes off its alignment, which the block
// must ignore: a read of a page with two planted errors, then a write job, each on two channels.
task automatic test_meta_zero();
  cel_tb_job written[$];
  cel_tb_job jobs[$];
  start_test(5, 4, 6);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();
  for (int c = 0; c < 2; c++) flash[c].noiseless[2] = 1;
  for (int c = 0; c < 2; c++) begin
    cel_tb_job job = new_write(RING_HOST, 0, c, 2, 0);
    written.push_back(job);
    fw_place(job);
  end
  fw_doorbell(RING_HOST);
  fw_drain(100_000);
  foreach (written[i]) begin
    flash[written[i].channel].plant_flip(2, written[i].page, 100 + 37 * i);
    flash[written[i].channel].plant_flip(2, written[i].page, 3000 + 11 * i);
  end

  foreach (written[i]) begin
    cel_tb_job job = new_read(RING_HOST, written[i]);
    job.meta_addr += 8;
    jobs.push_back(job);
    fw_submit(job);
    fw_drain(100_000);
    if (job.status != ST_OK || job.cpl_corrected != 2)
      tb_error($sformatf("%s with meta_addr %h completed %s with %0d corrected bits, expected OK with 2",
                         job.describe(), job.meta_addr, status_name(job.status), job.cpl_corrected));
  end

  for (int c = 0; c < 2; c++) begin
    cel_tb_job job = new_write(RING_HOST, 0, c, 3, 0);
    job.meta_addr += 8;
    jobs.push_back(job);
    fw_submit(job);
    fw_drain(100_000);
    if (job.status != ST_OK)
      tb_error($sformatf("%s with meta_addr %h completed %s", job.describe(), job.meta_addr,
                         status_name(job.status)));
  end

  foreach (jobs[i])
    if (meta_zero_touches(jobs[i]) != 0)
      tb_error($sformatf("%s with meta_len 0: %0d accesses to its metadata buffer at %h",
                         jobs[i].describe(), meta_zero_touches(jobs[i]), jobs[i].meta_addr));
endtask
