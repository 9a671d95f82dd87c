module cel_tb_t2_fault
  import cel_pkg::*;
  import cel_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n
);

  // parts of 512 data bits in the APP (Z·8), message (Z·9) and hard-decision (Z) words
  localparam int unsigned PART_DATA_W = 512;
  localparam int unsigned APP_PARTS = (8 * Z + PART_DATA_W - 1) / PART_DATA_W;
  localparam int unsigned MESSAGE_PARTS = (9 * Z + PART_DATA_W - 1) / PART_DATA_W;
  localparam int unsigned HARD_PARTS = (Z + PART_DATA_W - 1) / PART_DATA_W;
  localparam int unsigned MESSAGE_ROWS = 3;
  localparam int unsigned TILE_D = 128;
  localparam int unsigned FLIP_SPAN = 8;
  localparam int unsigned FLIP_DELAY = 4;
  localparam int MAX_FLIPS = 2;

  typedef enum int {
    MEM_APP,
    MEM_MESSAGE,
    MEM_HARD
  } memory_e;

  // armed fault
  bit armed = 0;
  bit loading = 0;
  memory_e armed_memory;
  string armed_name;
  int armed_bank;
  int armed_part;
  int armed_word;
  int armed_bits;
  int armed_tag;
  int armed_frame;
  bit armed_relaxed;

  // flip due on a falling edge
  longint unsigned flip_due = '1;
  int flip_word;
  int flip_bit[MAX_FLIPS];
  int flips_queued = 0;
  int flips_applied = 0;
  int hits = 0;

  task automatic arm(string memory, int bank, int part, int word, int bits, int tag, int frame,
                     bit relaxed);
    int parts;
    if (memory == "app") begin
      armed_memory = MEM_APP;
      parts = APP_PARTS;
    end else if (memory == "message") begin
      armed_memory = MEM_MESSAGE;
      parts = MESSAGE_PARTS;
    end else if (memory == "hard") begin
      armed_memory = MEM_HARD;
      parts = HARD_PARTS;
    end else begin
      tb_error($sformatf("t2_fault_arm: no tier-2 memory %s", memory));
      return;
    end
    if (bank < 0 || bank > 1 || part < 0 || part >= parts || bits < 1 || bits > MAX_FLIPS) begin
      tb_error($sformatf("t2_fault_arm: %s bank %0d part %0d, %0d bits", memory, bank, part,
                         bits));
      return;
    end
    armed_name = memory;
    armed_bank = bank;
    armed_part = part;
    armed_word = word;
    armed_bits = bits;
    armed_tag = tag;
    armed_frame = frame;
    armed_relaxed = relaxed;
    loading = 0;
    armed = 1;
  endtask

  function automatic int left();
    return armed ? 1 : 0;
  endfunction

  function automatic void check_applied();
    if (flips_applied != flips_queued)
      tb_error($sformatf("t2 fault: %0d bit flips queued, %0d applied", flips_queued,
                         flips_applied));
  endfunction

  // Both bits lie in the first eight stored bits of the word. They belong to its first SECDED
  // group whether the check bits are stored after the data, before it or beside each group, so
  // two of them make one uncorrectable group.
  function automatic void hit(int word);
    int first = rng.range(0, FLIP_SPAN - 2);
    int second = rng.range(first + 1, FLIP_SPAN - 1);
    string positions = $sformatf("%0d", first);
    if (armed_bits == 2) positions = $sformatf("%0d %0d", first, second);
    flip_due = cycle + FLIP_DELAY;
    flip_word = word;
    flip_bit[0] = first;
    flip_bit[1] = armed_bits == 2 ? second : -1;
    flips_queued += armed_bits;
    hits++;
    armed = 0;
    $display("t2 fault: [%0d] tag %0d frame %0d, %s bank %0d part %0d word %0d bits %s, %s decode",
             cycle, armed_tag, armed_frame, armed_name, armed_bank, armed_part, word, positions,
             armed_relaxed ? "relaxed" : "normal");
    if (job_fd != 0)
      $fwrite(job_fd, "t2fault tag %0d frame %0d mem %s part %0d word %0d bits %s relaxed %0d cycle %0d\n",
              armed_tag, armed_frame, armed_name, 8 * armed_bank + armed_part, word, positions,
              armed_relaxed, cycle);
  endfunction

  // load of a frame in the armed mode
  always @(posedge i_clk)
    if (!i_rst_n) loading = 0;
    else if (armed && !loading && cel_tb_top.u_dut.u_t2_engine.i_load_valid &&
             cel_tb_top.u_dut.u_t2_engine.o_load_ready &&
             cel_tb_top.u_dut.u_t2_engine.i_load_job.relaxed == armed_relaxed)
      loading = 1;

  // writes of the armed part after the load started
  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar p = 0; p < APP_PARTS; p++) begin : g_app
      always @(posedge i_clk)
        if (i_rst_n && armed && loading && armed_memory == MEM_APP && armed_bank == b &&
            armed_part == p &&
            cel_tb_top.u_dut.u_t2_engine.g_bank[b].u_app.g_part[p].u_part.u_ram.i_we &&
            (armed_word < 0 || armed_word ==
             int'(cel_tb_top.u_dut.u_t2_engine.g_bank[b].u_app.g_part[p].u_part.u_ram.i_waddr)))
          hit(int'(cel_tb_top.u_dut.u_t2_engine.g_bank[b].u_app.g_part[p].u_part.u_ram.i_waddr));

      always @(negedge i_clk)
        if (flip_due == cycle && armed_memory == MEM_APP && armed_bank == b && armed_part == p)
          for (int i = 0; i < MAX_FLIPS; i++)
            if (flip_bit[i] >= 0) begin
              cel_tb_top.u_dut.u_t2_engine.g_bank[b].u_app.g_part[p].u_part.u_ram.g_macros.g_row[0].g_col[0].g_128x64.u_macro.mem_r[flip_word][flip_bit[i]] ^= 1'b1;
              flips_applied++;
            end
    end

    for (genvar p = 0; p < MESSAGE_PARTS; p++) begin : g_message
      always @(posedge i_clk)
        if (i_rst_n && armed && loading && armed_memory == MEM_MESSAGE && armed_bank == b &&
            armed_part == p &&
            cel_tb_top.u_dut.u_t2_engine.g_bank[b].u_store.g_part[p].u_part.u_ram.i_we &&
            (armed_word < 0 || armed_word ==
             int'(cel_tb_top.u_dut.u_t2_engine.g_bank[b].u_store.g_part[p].u_part.u_ram.i_waddr)))
          hit(int'(cel_tb_top.u_dut.u_t2_engine.g_bank[b].u_store.g_part[p].u_part.u_ram.i_waddr));

      for (genvar r = 0; r < MESSAGE_ROWS; r++) begin : g_row
        always @(negedge i_clk)
          if (flip_due == cycle && armed_memory == MEM_MESSAGE && armed_bank == b &&
              armed_part == p && flip_word / TILE_D == r)
            for (int i = 0; i < MAX_FLIPS; i++)
              if (flip_bit[i] >= 0) begin
                cel_tb_top.u_dut.u_t2_engine.g_bank[b].u_store.g_part[p].u_part.u_ram.g_macros.g_row[r].g_col[0].g_128x64.u_macro.mem_r[flip_word%TILE_D][flip_bit[i]] ^= 1'b1;
                flips_applied++;
              end
      end
    end

    for (genvar p = 0; p < HARD_PARTS; p++) begin : g_hard
      always @(posedge i_clk)
        if (i_rst_n && armed && loading && armed_memory == MEM_HARD && armed_bank == b &&
            armed_part == p &&
            cel_tb_top.u_dut.u_t2_engine.g_bank[b].u_hard.g_part[p].u_part.u_ram.i_we &&
            (armed_word < 0 || armed_word ==
             int'(cel_tb_top.u_dut.u_t2_engine.g_bank[b].u_hard.g_part[p].u_part.u_ram.i_waddr)))
          hit(int'(cel_tb_top.u_dut.u_t2_engine.g_bank[b].u_hard.g_part[p].u_part.u_ram.i_waddr));

      always @(negedge i_clk)
        if (flip_due == cycle && armed_memory == MEM_HARD && armed_bank == b && armed_part == p)
          for (int i = 0; i < MAX_FLIPS; i++)
            if (flip_bit[i] >= 0) begin
              cel_tb_top.u_dut.u_t2_engine.g_bank[b].u_hard.g_part[p].u_part.u_ram.g_macros.g_row[0].g_col[0].g_128x64.u_macro.mem_r[flip_word][flip_bit[i]] ^= 1'b1;
              flips_applied++;
            end
    end
  end

endmodule
