task automatic test_write_buserr();
  cel_tb_job job;
  int failing = 0;
  start_test();
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(1, code_file("code_mb8.txt"));

  // error on one payload beat of some jobs, the others run around them
  for (int i = 0; i < 20; i++) begin
    int meta_len = (i % 5 == 2 || i % 2 == 0) ? 64 : 8 * rng.range(0, 8);
    job = new_write(
        rng.chance(
            25
        ) ? RING_GC : RING_HOST,
        i % 2,
        i % NUM_CHANNELS,
        rng.below(
            DIES_PER_CHANNEL
        ),
        meta_len
    );
    case (i % 5)
      1: mem.add_error(job.data_addr + 2048, job.data_addr + 2048 + 32, 1'b0, RESP_SLVERR);
      2: mem.add_error(job.meta_addr + 32, job.meta_addr + 40, 1'b0, RESP_DECERR);
      3:
      mem.add_error(job.data_addr + SECTOR_BYTES - 32, job.data_addr + SECTOR_BYTES, 1'b0,
                    RESP_SLVERR);
      4: mem.add_error(job.data_addr, job.data_addr + 32, 1'b0, RESP_DECERR);
      default: ;
    endcase
    if (i % 5 != 0) begin
      job.allowed = mask_of(ST_BUS_ERROR);
      failing++;
    end
    fw_submit(job);
    wait_cycles(rng.range(0, 200));
  end
  fw_drain(200_000);
  if (sb.count_status(ST_BUS_ERROR) != failing)
    tb_error($sformatf(
             "%0d BUS_ERROR completions, expected %0d", sb.count_status(ST_BUS_ERROR), failing));
endtask
