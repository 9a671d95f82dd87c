task automatic test_read_reset();
  int code_ids[$] = '{0, 1};
  cel_tb_job written[$];
  cel_tb_job earlier[$];
  cel_tb_job later[$];
  logic [31:0] id;
  bit slverr;
  longint unsigned released;
  int waited;
  start_test(6, 4, 6);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(1, code_file("code_mb16.txt"));
  fw_read_tables();
  fw_write_pages(sectors(40), code_ids, 0, DIES_PER_CHANNEL - 1, written);

  // reads in flight on every channel, some done
  foreach (cfg.tr_cycles[c, d]) cfg.tr_cycles[c][d] = 1200 + 100 * d;
  foreach (written[i]) earlier.push_back(new_read(i % 3 == 2 ? RING_GC : RING_HOST, written[i]));
  fw_submit_reads(earlier, 10);
  waited = 0;
  while (sb.count_status(ST_OK) < written.size() + 6 && waited < 100_000) begin
    wait_cycles(16);
    waited += 16;
  end
  if (sb.outstanding() == 0) tb_error("every read finished before the reset");
  wait_cycles(rng.range(0, 200));
  while (u_apb.busy) @(posedge clk);

  // reset, then an apb access in the first cycle after it
  apply_reset(rng.range(2, 12));
  released = cycle;
  u_apb.read(REG_ID, id, slverr);
  if (slverr || id != ID_VALUE)
    tb_error($sformatf("first access after reset: ID %08x pslverr %0d", id, slverr));

  // the same pages again: every read returns its own page
  fw_setup_rings(6, 4, 6);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(1, code_file("code_mb16.txt"));
  fw_read_tables();
  foreach (written[i]) later.push_back(new_read(i % 3 == 0 ? RING_GC : RING_HOST, written[i]));
  later.shuffle();
  fw_submit_reads(later, 10);
  fw_drain(400_000);
  foreach (earlier[i]) begin
    int late = mem.touches(earlier[i].data_addr, earlier[i].data_addr + SECTOR_BYTES, released, 1) +
        mem.touches(earlier[i].meta_addr, earlier[i].meta_addr + META_MAX_BYTES, released, 1);
    if (late != 0)
      tb_error($sformatf("%s: %0d writes to its buffers after the reset", earlier[i].describe(),
                         late));
  end
  foreach (later[i])
    if (later[i].status != ST_OK)
      tb_error($sformatf("%s after the reset: %s", later[i].describe(), status_name(later[i].status)));
endtask
