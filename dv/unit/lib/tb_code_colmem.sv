module tb_code_colmem
  import cel_pkg::*;
;

  logic                           i_clk = 1'b0;
  logic                           i_rst_n = 1'b0;
  logic                           bcast_valid;
  cel_bcast_t                     bcast;
  logic           [          1:0] ack;
  logic                           rd_valid;
  logic           [   CODE_W-1:0] rd_code;
  logic           [    COL_W-1:0] rd_col;
  cel_col_word_t                  rd_word        [2];
  cel_code_dims_t [NUM_CODES-1:0] dims           [2];
  logic           [          1:0] rd_error;
  logic           [          1:0] rd_failed;
  logic           [          1:0] rd_corrected;
  logic           [NUM_CODES-1:0] bad            [2];

  always #5 i_clk = ~i_clk;

  for (genvar i = 0; i < 2; i++) begin : g_dut
    cel_code_colmem_ecc #(
        .RD_LATENCY(i + 1)
    ) dut (
        .i_clk         (i_clk),
        .i_rst_n       (i_rst_n),
        .i_bcast_valid (bcast_valid),
        .i_bcast       (bcast),
        .o_bcast_ack   (ack[i]),
        .i_rd_valid    (rd_valid),
        .i_rd_code     (rd_code),
        .i_rd_col      (rd_col),
        .o_rd_word     (rd_word[i]),
        .o_rd_error    (rd_error[i]),
        .o_rd_failed   (rd_failed[i]),
        .o_rd_corrected(rd_corrected[i]),
        .o_bad         (bad[i]),
        .o_dims        (dims[i])
    );
  end

  // reference copy: per code and column, the list of (row, shift)
  typedef struct {
    int unsigned count;
    int unsigned row[COL_WEIGHT_MAX];
    int unsigned shift[COL_WEIGHT_MAX];
  } column_t;

  column_t        model               [NUM_CODES]           [NB_MAX];
  cel_code_dims_t model_dims          [NUM_CODES];
  bit             readable            [NUM_CODES];
  int unsigned    rng = 32'hC0DE_0001;
  int             errors = 0;
  int             reads_checked = 0;
  int             acks                [        2] = '{0, 0};
  bit             reading = 1'b0;

  // faults placed in the stored words through the bench only; the stored word is the 65-bit
  // column word, then the check bits of bits 0 to 63 and of bit 64
  localparam int unsigned STORED_W = $bits(cel_col_word_t) + 16;
  bit single_word        [NUM_CODES]           [   NB_MAX];
  bit double_word        [NUM_CODES]           [   NB_MAX];
  bit model_bad          [        2]           [NUM_CODES];
  int corrected_seen     [        2] = '{0, 0};
  int error_seen         [        2] = '{0, 0};
  bit direct_read = 1'b0;
  int direct_code;
  int direct_col;

  function automatic int unsigned next_rand(ref int unsigned s);
    s ^= s << 13;
    s ^= s >> 17;
    s ^= s << 5;
    return s;
  endfunction

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      acks[0] += ack[0];
      acks[1] += ack[1];
    end
  end

  // reads: random code among the readable ones, every cycle while reading is set
  typedef struct {
    bit valid;
    int code;
    int col;
  } read_t;

  read_t issued[$];

  always @(negedge i_clk) begin
    rd_valid = 1'b0;
    if (direct_read) begin
      rd_valid = 1'b1;
      rd_code  = CODE_W'(direct_code);
      rd_col   = COL_W'(direct_col);
    end else if (reading && next_rand(rng) % 4 != 0) begin
      int unsigned code;
      code = next_rand(rng) % NUM_CODES;
      if (readable[code]) begin
        rd_valid = 1'b1;
        rd_code  = CODE_W'(code);
        rd_col   = COL_W'(next_rand(rng) % model_dims[code].nb);
      end
    end
  end

  // A flagged read needs no data check. The code stays bad from its first uncorrectable word,
  // which alone is reported as failed, and no corrected word of a bad code is reported.
  task automatic check_word(int which, int code, int col);
    cel_col_word_t w;
    bit expect_error;
    bit expect_corrected;
    w = rd_word[which];
    expect_error = double_word[code][col] || model_bad[which][code];
    if (rd_failed[which] !== (double_word[code][col] && !model_bad[which][code])) begin
      if (errors < 5)
        $display("colmem latency %0d: code %0d col %0d failed %b, bad %b", which + 1, code, col,
                 rd_failed[which], model_bad[which][code]);
      errors++;
    end
    expect_corrected = single_word[code][col] && !double_word[code][col] && !model_bad[which][code];
    if (rd_error[which] !== expect_error || rd_corrected[which] !== expect_corrected) begin
      if (errors < 5)
        $display(
            "colmem latency %0d: code %0d col %0d error %b corrected %b, expected %b %b",
            which + 1,
            code,
            col,
            rd_error[which],
            rd_corrected[which],
            expect_error,
            expect_corrected
        );
      errors++;
    end
    corrected_seen[which] += int'(rd_corrected[which]);
    error_seen[which] += int'(rd_error[which]);
    if (double_word[code][col]) model_bad[which][code] = 1'b1;
    if (expect_error) return;
    for (int k = 0; k < COL_WEIGHT_MAX; k++) begin
      bit bad;
      bad = (k < model[code][col].count) ?
          (w[k].valid !== 1'b1 || w[k].row !== ROW_W'(model[code][col].row[k]) ||
           w[k].shift !== SHIFT_W'(model[code][col].shift[k])) : (w[k].valid !== 1'b0);
      if (bad) begin
        if (errors < 5)
          $display("colmem latency %0d: code %0d col %0d slot %0d", which + 1, code, col, k);
        errors++;
      end
    end
  endtask

  read_t pipe1;
  read_t pipe2;

  always @(posedge i_clk) begin
    // latency 1 instance sees the read issued last cycle, latency 2 the one before
    if (pipe1.valid) check_word(0, pipe1.code, pipe1.col);
    if (pipe2.valid) begin
      check_word(1, pipe2.code, pipe2.col);
      reads_checked++;
    end
    pipe2 = pipe1;
    pipe1 = '{rd_valid, int'(rd_code), int'(rd_col)};
  end

  task automatic send_beat(cel_bcast_t beat);
    @(negedge i_clk);
    bcast_valid = 1'b1;
    bcast = beat;
    @(negedge i_clk);
    bcast_valid = 1'b0;
    bcast = cel_bcast_t'(next_rand(rng));
    // idle cycles between beats
    while (next_rand(rng) % 4 == 0) @(negedge i_clk);
    #0;
  endtask

  // one random code, entries column-major with ascending rows in a column
  task automatic broadcast(int unsigned code, bit commit);
    cel_bcast_t beat;
    int unsigned mb;
    int unsigned nb;
    int unsigned total;
    column_t fresh[NB_MAX];
    mb = MB_MIN + next_rand(rng) % (MB_MAX - MB_MIN + 1);
    nb = mb + 1 + next_rand(rng) % (NB_MAX - mb);
    total = 0;
    for (int unsigned c = 0; c < nb; c++) begin
      int unsigned weight;
      int unsigned row;
      weight = 2 + next_rand(rng) % (COL_WEIGHT_MAX - 1);
      fresh[c].count = 0;
      row = next_rand(rng) % 3;
      for (int unsigned k = 0; k < weight && row < mb; k++) begin
        fresh[c].row[k]   = row;
        fresh[c].shift[k] = next_rand(rng) % 256;
        fresh[c].count++;
        row += 1 + next_rand(rng) % 3;
      end
      total += fresh[c].count;
    end

    beat = '0;
    beat.kind = BC_HEADER;
    beat.code = CODE_W'(code);
    beat.mb = MB_W'(mb);
    beat.nb = COL_W'(nb);
    beat.count = CIRC_W'(total);
    send_beat(beat);
    for (int unsigned c = 0; c < nb; c++) begin
      for (int unsigned k = 0; k < fresh[c].count; k++) begin
        beat = cel_bcast_t'(next_rand(rng));
        beat.kind = BC_ENTRY;
        beat.code = CODE_W'(code);
        beat.row = ROW_W'(fresh[c].row[k]);
        beat.col = COL_W'(c);
        beat.shift = SHIFT_W'(fresh[c].shift[k]);
        send_beat(beat);
      end
    end
    beat = cel_bcast_t'(next_rand(rng));
    beat.kind = commit ? BC_COMMIT : BC_CANCEL;
    beat.code = CODE_W'(code);
    send_beat(beat);
    repeat (3) @(negedge i_clk);
    if (commit) begin
      for (int unsigned c = 0; c < NB_MAX; c++) begin
        single_word[code][c] = 1'b0;
        double_word[code][c] = 1'b0;
      end
      model_bad[0][code] = 1'b0;
      model_bad[1][code] = 1'b0;
      for (int unsigned c = 0; c < nb; c++) model[code][c] = fresh[c];
      model_dims[code].mb = MB_W'(mb);
      model_dims[code].nb = COL_W'(nb);
      model_dims[code].count = CIRC_W'(total);
      readable[code] = 1'b1;
    end
  endtask

  task automatic check_dims();
    for (int i = 0; i < 2; i++) begin
      for (int c = 0; c < NUM_CODES; c++) begin
        if (readable[c] && dims[i][c] !== model_dims[c]) begin
          $display("colmem latency %0d: dims of code %0d", i + 1, c);
          errors++;
        end
      end
    end
  endtask

  function automatic int unsigned group0_bit();
    int unsigned b;
    b = next_rand(rng) % 72;
    return (b < 64) ? b : b + 1;
  endfunction

  task automatic flip_both(int code, int col, int unsigned bit_index);
    @(negedge i_clk);
    g_dut[0].dut.u_ram.u_ram.g_flops.mem_r[code*NB_MAX+col][bit_index] ^= 1'b1;
    g_dut[1].dut.u_ram.u_ram.g_flops.mem_r[code*NB_MAX+col][bit_index] ^= 1'b1;
  endtask

  task automatic read_directed(int code, int col);
    @(negedge i_clk);
    direct_code = code;
    direct_col  = col;
    direct_read = 1'b1;
    @(negedge i_clk);
    direct_read = 1'b0;
    repeat (3) @(negedge i_clk);
  endtask

  initial begin
    int expected_acks;
    bcast_valid = 1'b0;
    bcast = '0;
    rd_valid = 1'b0;
    rd_code = '0;
    rd_col = '0;
    pipe1 = '{0, 0, 0};
    pipe2 = '{0, 0, 0};
    foreach (readable[c]) readable[c] = 1'b0;
    repeat (3) @(posedge i_clk);
    i_rst_n = 1'b1;

    // one code, then reads
    broadcast(2, 1'b1);
    expected_acks = 1;
    check_dims();
    reading = 1'b1;
    repeat (600) @(posedge i_clk);

    // more codes broadcast while the others are read
    broadcast(5, 1'b1);
    broadcast(0, 1'b1);
    expected_acks += 2;
    check_dims();
    repeat (600) @(posedge i_clk);

    // a cancelled broadcast leaves no ack and touches no other code
    broadcast(7, 1'b0);
    check_dims();
    repeat (600) @(posedge i_clk);

    // rewrite of a code while the others are read
    readable[5] = 1'b0;
    repeat (3) @(posedge i_clk);
    broadcast(5, 1'b1);
    broadcast(7, 1'b1);
    expected_acks += 2;
    check_dims();
    repeat (500) @(posedge i_clk);
    reading = 1'b0;
    repeat (4) @(posedge i_clk);

    // one flipped bit in a quarter of the columns of every readable code, under random reads
    for (int c = 0; c < NUM_CODES; c++) begin
      if (!readable[c]) continue;
      for (int col = 0; col < model_dims[c].nb; col += 4) begin
        flip_both(c, col, next_rand(rng) % STORED_W);
        single_word[c][col] = 1'b1;
      end
    end
    reading = 1'b1;
    repeat (1500) @(posedge i_clk);
    reading = 1'b0;
    repeat (4) @(posedge i_clk);
    if (corrected_seen[0] < 100 || corrected_seen[1] < 100 || error_seen != '{0, 0}) begin
      $display("FAIL: code_colmem: %0d and %0d corrected reads, %0d and %0d errors",
               corrected_seen[0], corrected_seen[1], error_seen[0], error_seen[1]);
      $fatal(1);
    end

    // two flipped bits in one clean column of code 2: that read and every later read of code 2
    // are flagged, other codes are not, and a new broadcast clears the mark
    begin
      int unsigned first;
      int unsigned second;
      first  = group0_bit();
      second = group0_bit();
      while (second == first) second = group0_bit();
      flip_both(2, 1, first);
      flip_both(2, 1, second);
      double_word[2][1] = 1'b1;
    end
    read_directed(2, 0);
    read_directed(2, 1);
    read_directed(2, 2);
    read_directed(5, 1);
    if (bad[0] != 8'b0000_0100 || bad[1] != 8'b0000_0100 || error_seen != '{2, 2}) begin
      $display("FAIL: code_colmem: bad %b %b, %0d and %0d errors", bad[0], bad[1], error_seen[0],
               error_seen[1]);
      $fatal(1);
    end
    reading = 1'b1;
    repeat (600) @(posedge i_clk);
    reading = 1'b0;
    repeat (4) @(posedge i_clk);
    readable[2] = 1'b0;
    broadcast(2, 1'b1);
    expected_acks += 1;
    if (bad[0] != '0 || bad[1] != '0) begin
      $display("FAIL: code_colmem: bad %b %b after the broadcast", bad[0], bad[1]);
      $fatal(1);
    end
    reading = 1'b1;
    repeat (600) @(posedge i_clk);
    reading = 1'b0;
    repeat (4) @(posedge i_clk);
    $display("corrected reads %0d and %0d, flagged reads %0d and %0d", corrected_seen[0],
             corrected_seen[1], error_seen[0], error_seen[1]);

    if (acks[0] != expected_acks || acks[1] != expected_acks) begin
      $display("FAIL: code_colmem: %0d and %0d acks, expected %0d", acks[0], acks[1],
               expected_acks);
      $fatal(1);
    end
    if (errors != 0 || reads_checked < 1000) begin
      $display("FAIL: code_colmem: %0d errors in %0d reads", errors, reads_checked);
      $fatal(1);
    end
    $display("PASS: code_colmem");
    $finish;
  end

endmodule
