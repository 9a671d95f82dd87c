// the tracker frozen while reads of its die are in flight, then the die's offset written by
// firmware while the next reads are in flight
task automatic test_trk_freeze();
  localparam int DIE = 3;
  localparam int PAGES = 12;
  localparam int WRITTEN = -3;
  logic [31:0] tracker_word;
  logic [31:0] value;
  cel_tb_job sources[$];
  cel_tb_job first_half[$];
  cel_tb_job second_half[$];
  int frozen;
  int base;
  cel_tb_job held;
  reads_watched = 1;
  if (!$value$plusargs("TRACKER=%h", tracker_word)) begin
    tb_error("no +TRACKER word from the tracker model");
    return;
  end
  start_test(5, 4, 6);
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_read_tables();

  // lower pages, the only type whose reads move the offset
  for (int i = 0; i < PAGES; i++) begin
    cel_tb_job job = new_write(RING_HOST, 0, 0, DIE, 0);
    job.page[27:26] = 2'd0;
    sources.push_back(job);
    fw_place(job);
  end
  fw_doorbell(RING_HOST);
  fw_drain(400_000);
  u_apb.write_ok(REG_TRACKER, tracker_word);
  flash[0].retention[DIE] = 160.0;
  foreach (sources[i]) begin
    cel_tb_job job = new_read(RING_HOST, sources[i]);
    job.allowed = mask_of(ST_OK) | mask_of(ST_UNCORRECTABLE);
    job.check_counts = 0;
    if (i < PAGES / 2) first_half.push_back(job);
    else second_half.push_back(job);
  end

  // freeze once the first read has been requested and the others wait behind it
  fw_submit_reads(first_half, PAGES);
  while (trk_base(first_half[0]) == 999 && first_half[0].completions == 0) wait_cycles(8);
  u_apb.write_ok(REG_TRACKER, tracker_word & ~32'h0001_0000);
  u_apb.read_ok(rl_offset_reg(0, DIE), value);
  frozen = int'($signed(value[7:0]));
  if (first_half[PAGES/2-1].completions != 0)
    tb_error($sformatf("%s completed before the freeze", first_half[PAGES/2-1].describe()));
  fw_drain(600_000);
  u_apb.read_ok(rl_offset_reg(0, DIE), value);
  if (int'($signed(value[7:0])) != frozen)
    tb_error($sformatf("RL_OFFSET moved from %0d to %0d while the tracker was frozen", frozen,
                       int'($signed(value[7:0]))));

  // firmware write while the first read of the next batch is in flight, the rest after it
  fw_submit(second_half[0]);
  while (trk_base(second_half[0]) == 999 && second_half[0].completions == 0) wait_cycles(8);
  if (second_half[0].completions != 0)
    tb_error($sformatf("%s completed before the firmware write", second_half[0].describe()));
  u_apb.write_ok(rl_offset_reg(0, DIE), 32'(8'(WRITTEN)));
  held = second_half.pop_front();
  fw_submit_reads(second_half, PAGES);
  fw_drain(600_000);
  u_apb.read_ok(rl_offset_reg(0, DIE), value);
  if (int'($signed(value[7:0])) != WRITTEN)
    tb_error($sformatf("RL_OFFSET reads %0d after a write of %0d with the tracker frozen",
                       int'($signed(value[7:0])), WRITTEN));

  // the read in flight keeps its base, and every later one reads at the written offset
  base = trk_base(held);
  if (base != frozen)
    tb_error($sformatf("%s read at %0d, frozen offset %0d", held.describe(), base, frozen));
  foreach (second_half[i]) begin
    base = trk_base(second_half[i]);
    if (base != WRITTEN)
      tb_error($sformatf("%s read at %0d after a write of %0d", second_half[i].describe(), base,
                         WRITTEN));
  end
  $display("trk-freeze: offset frozen at %0d, then written to %0d", frozen, WRITTEN);
  flash[0].retention[DIE] = 0.0;
endtask
