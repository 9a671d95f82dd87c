task automatic test_reset();
  cel_tb_job job;
  cel_tb_job refused[$];
  cel_tb_job earlier[$];
  longint unsigned old_cq;
  int old_cq_bytes;
  longint unsigned old_sq[2];
  int old_sq_bytes[2];
  bit [7:0] old_ring[$];
  longint unsigned reset_at;
  longint unsigned released;
  longint unsigned new_cq;
  int waited;
  start_test(4, 3, 4);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(1, code_file("code_mb16.txt"));

  // traffic until codewords are both done and in flight
  for (int i = 0; i < 24; i++) begin
    job = new_write(
        i % 4 == 3 ? RING_GC : RING_HOST,
        i % 2,
        i % NUM_CHANNELS,
        rng.below(
            DIES_PER_CHANNEL
        ),
        8 * rng.range(
            0, 8)
    );
    earlier.push_back(job);
    fw_place(job);
    if (i % 6 == 5) begin
      fw_doorbell(RING_HOST);
      fw_doorbell(RING_GC);
    end
  end
  waited = 0;
  while (sb.count_status(
      ST_OK
  ) < 6 && waited < 40_000) begin
    wait_cycles(16);
    waited += 16;
  end
  if (sb.outstanding() == 0) tb_error("every job finished earlier the reset");
  wait_cycles(rng.range(0, 100));
  while (u_apb.busy) @(posedge clk);

  // the old completion ring must stay as it is
  old_cq = cq_base;
  old_cq_bytes = CPL_BYTES << cq_log2;
  old_sq = sq_base;
  foreach (old_sq_bytes[r]) old_sq_bytes[r] = DESC_BYTES << sq_log2[r];
  for (int b = 0; b < old_cq_bytes; b++) old_ring.push_back(mem.read_byte(old_cq + b));

  // after the reset the host ring stays at its reset base 0 with four entries
  new_cq = mem.alloc(CPL_BYTES << 4, 4096);
  mem.clear(new_cq, CPL_BYTES << 4);
  sq_base[RING_HOST] = 0;
  sq_log2[RING_HOST] = 2;
  sq_tail[RING_HOST] = 0;
  sq_head[RING_HOST] = 0;
  sq_published[RING_HOST] = 0;

  reset_at = cycle;
  apply_reset(rng.range(2, 12));
  released = cycle;

  // a submission in the first cycle after reset, on a code that the reset disabled
  for (int i = 0; i < 3; i++) begin
    job = new_write(RING_HOST, i, i % NUM_CHANNELS, 0, 0);
    job.allowed = mask_of(ST_BAD_CODE);
    refused.push_back(job);
    fw_place(job);
  end
  fw_doorbell(RING_HOST);
  u_apb.write_ok(REG_CQ_BASE_LO, new_cq[31:0]);
  u_apb.write_ok(REG_CQ_BASE_HI, new_cq[63:32]);
  u_apb.write_ok(REG_CQ_SIZE, 4);
  cq_base = new_cq;
  cq_log2 = 4;
  cq_head = 0;
  cq_phase = 1;
  cq_released = 0;
  cq_active = 1;
  u_apb.write_ok(REG_CTRL, 32'b101);

  // reset values
  u_apb.expect_read(sq_reg(RING_GC, SQ_SIZE), 32'hF, 32'h2, "GC ring size after reset");
  u_apb.expect_read(REG_IRQ_ENABLE, 32'hFF, 32'h0, "IRQ_ENABLE after reset");
  u_apb.expect_read(REG_TIMEOUT_PRESCALE, 32'hFFFF, 32'h1000, "TIMEOUT_PRESCALE after reset");
  for (int id = 0; id < NUM_CODES; id++)
    u_apb.expect_read(code_ctrl_reg(id), 32'hFFFF_FFFF, 32'h0, "CODE_CTRL after reset");
  fw_drain(20_000);

  // the codes again, then traffic on both rings
  sq_base[RING_GC] = mem.alloc(DESC_BYTES << 3, 4096);
  sq_log2[RING_GC] = 3;
  sq_tail[RING_GC] = 0;
  sq_head[RING_GC] = 0;
  sq_published[RING_GC] = 0;
  u_apb.write_ok(sq_reg(RING_GC, SQ_BASE_LO), sq_base[RING_GC][31:0]);
  u_apb.write_ok(sq_reg(RING_GC, SQ_BASE_HI), sq_base[RING_GC][63:32]);
  u_apb.write_ok(sq_reg(RING_GC, SQ_SIZE), 3);
  u_apb.write_ok(REG_CTRL, 32'b111);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(1, code_file("code_mb16.txt"));
  for (int i = 0; i < 16; i++) begin
    job = new_write(
        i % 4 == 3 ? RING_GC : RING_HOST,
        i % 2,
        i % NUM_CHANNELS,
        rng.below(
            DIES_PER_CHANNEL
        ),
        8 * rng.range(
            0, 8)
    );
    fw_submit(job);
  end
  fw_drain(200_000);

  // nothing from before the reset
  for (int b = 0; b < old_cq_bytes; b++) begin
    if (mem.read_byte(old_cq + b) != old_ring[b]) begin
      tb_error($sformatf("old completion ring written after the reset at byte %0d", b));
      break;
    end
  end
  foreach (earlier[i]) begin
    if (mem.touches(
            earlier[i].data_addr, earlier[i].data_addr + SECTOR_BYTES, released
        ) != 0 || mem.touches(
            earlier[i].meta_addr, earlier[i].meta_addr + META_MAX_BYTES, released
        ) != 0)
      tb_error($sformatf("%s from earlier the reset read after it", earlier[i].describe()));
  end
  for (int r = 0; r < 2; r++)
    if (mem.touches(old_sq[r], old_sq[r] + old_sq_bytes[r], released) != 0)
      tb_error("old submission ring fetched after the reset");
  if (mem.touches(old_cq, old_cq + old_cq_bytes, released) != 0)
    tb_error("old completion ring accessed after the reset");
endtask
