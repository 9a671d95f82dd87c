// write and read jobs on a memory model whose awready, wready and arready wait for valid

// bits 0 to 2 of the monitor are the aw, w and ar channels
localparam int READY_WAIT_CHANNELS = 3;

function automatic string ready_wait_name(int k);
  return k == 0 ? "aw" : k == 1 ? "w" : "ar";
endfunction

logic [READY_WAIT_CHANNELS-1:0] ready_wait_valid_r = '0;
logic [READY_WAIT_CHANNELS-1:0] ready_wait_stalled = '0;
// valid raised after a cycle without it and met by ready low
int ready_wait_raised[READY_WAIT_CHANNELS];
// of those, transfers taken once ready rose
int ready_wait_taken[READY_WAIT_CHANNELS];
// ready high after a cycle with valid low, which the model must never give
int ready_wait_early[READY_WAIT_CHANNELS];

always @(posedge clk) begin
  automatic logic [READY_WAIT_CHANNELS-1:0] valid = {axi_arvalid, axi_wvalid, axi_awvalid};
  automatic logic [READY_WAIT_CHANNELS-1:0] ready = {axi_arready, axi_wready, axi_awready};
  if (!rst_n) begin
    ready_wait_valid_r <= '0;
    ready_wait_stalled <= '0;
  end else begin
    if (cfg.ready_waits_valid) begin
      for (int k = 0; k < READY_WAIT_CHANNELS; k++) begin
        if (ready[k] && !ready_wait_valid_r[k]) ready_wait_early[k]++;
        if (valid[k] && !ready[k] && !ready_wait_valid_r[k]) begin
          ready_wait_raised[k]++;
          ready_wait_stalled[k] <= 1'b1;
        end else if (valid[k] && ready[k] && ready_wait_stalled[k]) begin
          ready_wait_taken[k]++;
          ready_wait_stalled[k] <= 1'b0;
        end
      end
    end
    ready_wait_valid_r <= valid;
  end
end

// Writes count pages on channels 0 and 1, then reads them back, every third job from the GC ring.
// Every job must complete OK exactly once, and on every channel of the bus a transfer must have
// waited for ready.
task automatic ready_wait_round(string name, int count);
  cel_tb_job written[$];
  cel_tb_job reads[$];
  cel_tb_job jobs[$];
  foreach (ready_wait_raised[k]) begin
    ready_wait_raised[k] = 0;
    ready_wait_taken[k] = 0;
    ready_wait_early[k] = 0;
  end

  // pages
  for (int i = 0; i < count; i++) begin
    cel_tb_job job = new_write(i % 3 == 2 ? RING_GC : RING_HOST, i % 2, i % 2,
                               rng.below(DIES_PER_CHANNEL), 8 * rng.range(0, 8));
    written.push_back(job);
    jobs.push_back(job);
    fw_place(job);
  end
  fw_doorbells();
  fw_drain(100_000);

  // read back
  if (sb.outstanding() == 0) begin
    foreach (written[i]) begin
      cel_tb_job job = new_read(i % 3 == 0 ? RING_GC : RING_HOST, written[i]);
      reads.push_back(job);
      jobs.push_back(job);
    end
    fw_submit_reads(reads, 3);
    fw_drain(200_000);
  end

  foreach (jobs[i])
    if (jobs[i].completions != 1 || jobs[i].status != ST_OK)
      tb_error($sformatf("%s: %0d completions, %s, expected once OK", jobs[i].describe(),
                         jobs[i].completions, status_name(jobs[i].status)));
  for (int k = 0; k < READY_WAIT_CHANNELS; k++) begin
    $display("axi-ready-wait: %s: %s valid raised with ready low %0d times, %0d taken after it",
             name, ready_wait_name(k), ready_wait_raised[k], ready_wait_taken[k]);
    if (ready_wait_early[k] != 0)
      tb_error($sformatf("%s: %s ready high after a cycle with valid low %0d times", name,
                         ready_wait_name(k), ready_wait_early[k]));
    if (ready_wait_taken[k] == 0)
      tb_error($sformatf("%s: no %s transfer taken after waiting for ready", name,
                         ready_wait_name(k)));
  end
endtask

task automatic test_axi_ready_wait();
  cfg.ready_waits_valid = 1;
  start_test();
  fw_load_code(0, code_file("code_mb9.txt"));
  fw_load_code(1, code_file("code_mb8.txt"));
  fw_read_tables();

  // busy percentages, then ready one cycle after valid
  ready_wait_round("busy", 6);
  if (sb.outstanding() != 0) return;
  cfg.full_rate();
  ready_wait_round("full rate", 6);
endtask
