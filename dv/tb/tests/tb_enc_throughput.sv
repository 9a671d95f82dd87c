task automatic test_enc_throughput();
  localparam int JOBS = 40;
  localparam int WARMUP = 8;
  cel_tb_code code = code_file("code_mb9.txt");
  longint unsigned finish[$];
  int payload_bits = 8 * (FRAME_DATA_BYTES + META_MAX_BYTES + CRC_BYTES);
  int ideal = (payload_bits + Z - 1) / Z + code.mb;
  real measured;
  start_test(6, 2, 7);
  cfg.full_rate();
  fw_load_code(0, code);
  for (int i = 0; i < JOBS; i++)
    fw_place(new_write(RING_HOST, 0, i % NUM_CHANNELS, i % DIES_PER_CHANNEL, META_MAX_BYTES));
  fw_doorbell(RING_HOST);
  fw_drain(100_000);

  // steady state: codewords finished per cycle over all channels, warm-up left out
  foreach (sb.packets[i]) finish.push_back(sb.packets[i].finish);
  finish.sort();
  if (finish.size() != JOBS) begin
    tb_error($sformatf("%0d codewords sent, expected %0d", finish.size(), JOBS));
  end else begin
    measured = real'(finish[JOBS-1] - finish[WARMUP-1]) / real'(JOBS - WARMUP);
    $display("RESULT enc_cycles_per_cw %0.1f", measured);
    $display("ideal %0d cycles per codeword (%0d payload and %0d parity columns)", ideal,
             ideal - code.mb, code.mb);
    if (measured > 1.1 * ideal)
      tb_error($sformatf("%0.1f cycles per codeword, more than 10%% above %0d", measured, ideal));
  end
endtask
