task automatic test_bad_desc();
  cel_tb_job refused[$];
  cel_tb_job job;
  cel_tb_code short_code;
  start_test();
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(1, code_file("code_mb8.txt"));
  u_apb.write_ok(code_ctrl_reg(1), 0);

  // kb = 129 fits P up to 33,024 bits: metadata 24 fits, 32 does not
  short_code = code_file("code_mb9.txt").drop_columns(2);
  fw_load_code(2, short_code);

  for (int c = 0; c < 25; c++) begin
    job = new_write(c % 3 == 0 ? RING_GC : RING_HOST, 0, c % NUM_CHANNELS,
                    rng.below(DIES_PER_CHANNEL), 32);
    job.allowed = mask_of(ST_BAD_DESCRIPTOR);
    case (c)
      0: job.opcode = 0;
      1: job.opcode = 3;
      2: job.opcode = 8'hFF;
      3: job.channel = NUM_CHANNELS;
      4: job.channel = 8'hFF;
      5: job.die = DIES_PER_CHANNEL;
      6: job.die = 8'h80;
      7: job.meta_len = 72;
      8: job.meta_len = 12;
      9: job.meta_len = 8'hF8;
      10: job.data_addr += 16;
      11: job.data_addr += 1;
      12: job.meta_addr += 8;
      13: begin
        job.code_id  = 2;
        job.meta_len = 32;
      end
      14: begin
        job.code_id  = 2;
        job.meta_len = 64;
      end
      15: begin
        job.opcode  = OP_READ;
        job.channel = NUM_CHANNELS + 1;
      end
      16: begin
        job.opcode = OP_READ;
        job.soft_addr = mem.alloc(4096, 32) + 4;
      end
      17: begin
        job.opcode   = OP_READ;
        job.meta_len = 20;
      end
      18: begin
        job.opcode   = OP_READ;
        job.code_id  = 2;
        job.meta_len = 64;
      end
      19: begin
        job.code_id = 5;
        job.allowed = mask_of(ST_BAD_CODE);
      end
      20: begin
        job.code_id = 1;
        job.allowed = mask_of(ST_BAD_CODE);
      end
      21: begin
        job.opcode  = OP_READ;
        job.code_id = 6;
        job.allowed = mask_of(ST_BAD_CODE);
      end
      22: begin
        job.code_id = 8;
        job.allowed = mask_of(ST_BAD_DESCRIPTOR) | mask_of(ST_BAD_CODE);
      end
      23: begin
        job.opcode = OP_READ;
        job.die = 9;
      end
      24: begin
        job.opcode = OP_READ;
        job.data_addr += 8;
      end
      default: ;
    endcase
    if (job.opcode == OP_READ && job.soft_addr == 0) job.soft_addr = mem.alloc(4096, 32);
    refused.push_back(job);
    fw_submit(job);

    // good jobs in between, including an unaligned metadata address that must be ignored
    if (c % 4 == 0) begin
      job = new_write(RING_HOST, c % 8 == 0 ? 0 : 2, c % NUM_CHANNELS, 0, c % 8 == 0 ? 0 : 24);
      if (c % 8 == 0) job.meta_addr += 4;
      else job.must_log = 0;
      fw_submit(job);
    end
  end
  fw_drain(200_000);

  // refused jobs never touched their buffers nor reached a channel
  foreach (refused[i]) begin
    job = refused[i];
    if (mem.touches(
            job.data_addr, job.data_addr + SECTOR_BYTES + 32
        ) != 0 || mem.touches(
            job.meta_addr, job.meta_addr + META_MAX_BYTES + 32
        ) != 0 || (job.soft_addr != 0 && mem.touches(
            job.soft_addr, job.soft_addr + 4096
        ) != 0))
      tb_error($sformatf("refused %s accessed its buffers", job.describe()));
  end
endtask
