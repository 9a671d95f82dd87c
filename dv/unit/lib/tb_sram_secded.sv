module tb_sram_secded;
  import cel_macro_pkg::*;
  import cel_hsiao_pkg::*;

  // The first and last sizes stay in flops, the others pick every macro of both port kinds. The
  // width of 128 fills its groups, so no padding is decoded.
  localparam int unsigned NUM_CASES = 13;
  localparam int unsigned CASE_WIDTH[NUM_CASES] = '{
      20,
      27,
      57,
      65,
      87,
      61,
      57,
      169,
      61,
      209,
      84,
      128,
      100
  };
  localparam int unsigned CASE_DEPTH[NUM_CASES] = '{
      24,
      129,
      65,
      129,
      129,
      385,
      257,
      129,
      4100,
      17,
      41,
      40,
      8
  };
  localparam int unsigned TRAFFIC_CYCLES = 2000;
  localparam int unsigned FAULTS = 300;
  localparam int unsigned FLOP_MAX_BITS = 4096;

  logic                 i_clk = 1'b0;
  logic                 i_rst_n = 1'b0;
  logic [NUM_CASES-1:0] done;
  int                   case_errors    [NUM_CASES];
  int                   case_singles   [NUM_CASES];
  int                   case_doubles   [NUM_CASES];
  int                   case_flips     [NUM_CASES];
  int                   errors = 0;

  always #5 i_clk = ~i_clk;

  function automatic int unsigned next_rand(ref int unsigned s);
    s ^= s << 13;
    s ^= s >> 17;
    s ^= s << 5;
    return s;
  endfunction

  for (genvar n = 0; n < NUM_CASES; n++) begin : g_case
    localparam int unsigned WIDTH = CASE_WIDTH[n];
    localparam int unsigned DEPTH = CASE_DEPTH[n];
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    localparam int unsigned GROUPS = (WIDTH + SECDED_DATA_W - 1) / SECDED_DATA_W;
    localparam int unsigned STORED_W = WIDTH + GROUPS * SECDED_CHECK_W;
    localparam bit FLOPS = STORED_W * DEPTH <= FLOP_MAX_BITS;
    localparam macro_e MACRO_1P = cheapest_macro(1'b0, STORED_W, DEPTH);
    localparam macro_e MACRO_2P = cheapest_macro(1'b1, STORED_W, DEPTH);
    localparam bit OUT_REG_1P = n % 2 == 1;
    localparam bit OUT_REG_2P = n % 2 == 0;

    logic                     we;
    logic        [ADDR_W-1:0] waddr;
    logic        [ WIDTH-1:0] wdata;
    logic                     re;
    logic        [ADDR_W-1:0] raddr;
    logic        [ WIDTH-1:0] rdata;
    logic                     corrected_2p;
    logic                     uncorrectable_2p;
    logic                     en;
    logic                     rw_we;
    logic        [ADDR_W-1:0] addr;
    logic        [ WIDTH-1:0] rw_wdata;
    logic        [ WIDTH-1:0] rw_rdata;
    logic                     corrected_1p;
    logic                     uncorrectable_1p;
    logic        [ WIDTH-1:0] model_2p         [DEPTH];
    logic        [ WIDTH-1:0] model_1p         [DEPTH];
    logic                     case_done;
    int unsigned              rng;
    int                       mismatches;
    int                       singles;
    int                       doubles;
    int                       flips;

    // bench-only fault path into the stored words
    logic                     flip_1p;
    logic                     flip_2p;
    int unsigned              flip_addr;
    int unsigned              flip_bit;

    cel_sram_secded_1r1w #(
        .WIDTH  (WIDTH),
        .DEPTH  (DEPTH),
        .OUT_REG(OUT_REG_2P)
    ) u_2p (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_we           (we),
        .i_waddr        (waddr),
        .i_wdata        (wdata),
        .i_re           (re),
        .i_raddr        (raddr),
        .o_rdata        (rdata),
        .o_corrected    (corrected_2p),
        .o_uncorrectable(uncorrectable_2p)
    );

    cel_sram_secded_1rw #(
        .WIDTH  (WIDTH),
        .DEPTH  (DEPTH),
        .OUT_REG(OUT_REG_1P)
    ) u_1p (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_en           (en),
        .i_we           (rw_we),
        .i_addr         (addr),
        .i_wdata        (rw_wdata),
        .o_rdata        (rw_rdata),
        .o_corrected    (corrected_1p),
        .o_uncorrectable(uncorrectable_1p)
    );

    // The stored word is flipped on the falling edge, between the write and the read.
    if (FLOPS) begin : g_flip_flops
      always @(negedge i_clk) begin
        if (flip_1p) u_1p.u_ram.g_flops.mem_r[flip_addr][flip_bit] ^= 1'b1;
        if (flip_2p) u_2p.u_ram.g_flops.mem_r[flip_addr][flip_bit] ^= 1'b1;
      end
    end else begin : g_flip_macros
      localparam int unsigned D1 = MACRO_DEPTH[MACRO_1P];
      localparam int unsigned W1 = MACRO_WIDTH[MACRO_1P];
      localparam int unsigned D2 = MACRO_DEPTH[MACRO_2P];
      localparam int unsigned W2 = MACRO_WIDTH[MACRO_2P];

      for (genvar r = 0; r < tile_rows(MACRO_1P, DEPTH); r++) begin : g_row_1p
        for (genvar c = 0; c < tile_cols(MACRO_1P, STORED_W); c++) begin : g_col_1p
          logic hit;

          assign hit = flip_1p && flip_addr / D1 == r && flip_bit / W1 == c;

          case (MACRO_1P)
            RAM_64X21: begin : g_64x21
              always @(negedge i_clk)
                if (hit)
                  u_1p.u_ram.g_macros.g_row[r].g_col[c].g_64x21.u_macro.mem_r[flip_addr%D1][flip_bit%W1] ^= 1'b1;
            end
            RAM_64X25: begin : g_64x25
              always @(negedge i_clk)
                if (hit)
                  u_1p.u_ram.g_macros.g_row[r].g_col[c].g_64x25.u_macro.mem_r[flip_addr%D1][flip_bit%W1] ^= 1'b1;
            end
            RAM_64X28: begin : g_64x28
              always @(negedge i_clk)
                if (hit)
                  u_1p.u_ram.g_macros.g_row[r].g_col[c].g_64x28.u_macro.mem_r[flip_addr%D1][flip_bit%W1] ^= 1'b1;
            end
            RAM_128X64: begin : g_128x64
              always @(negedge i_clk)
                if (hit)
                  u_1p.u_ram.g_macros.g_row[r].g_col[c].g_128x64.u_macro.mem_r[flip_addr%D1][flip_bit%W1] ^= 1'b1;
            end
            RAM_256X32: begin : g_256x32
              always @(negedge i_clk)
                if (hit)
                  u_1p.u_ram.g_macros.g_row[r].g_col[c].g_256x32.u_macro.mem_r[flip_addr%D1][flip_bit%W1] ^= 1'b1;
            end
            RAM_256X34: begin : g_256x34
              always @(negedge i_clk)
                if (hit)
                  u_1p.u_ram.g_macros.g_row[r].g_col[c].g_256x34.u_macro.mem_r[flip_addr%D1][flip_bit%W1] ^= 1'b1;
            end
            RAM_256X256: begin : g_256x256
              always @(negedge i_clk)
                if (hit)
                  u_1p.u_ram.g_macros.g_row[r].g_col[c].g_256x256.u_macro.mem_r[flip_addr%D1][flip_bit%W1] ^= 1'b1;
            end
            RAM_2048X39: begin : g_2048x39
              always @(negedge i_clk)
                if (hit)
                  u_1p.u_ram.g_macros.g_row[r].g_col[c].g_2048x39.u_macro.mem_r[flip_addr%D1][flip_bit%W1] ^= 1'b1;
            end
            default:
            begin : g_none
              initial $fatal(1, "case %0d: single-port macro %0d has no fault path", n, MACRO_1P);
            end
          endcase
        end
      end

      for (genvar r = 0; r < tile_rows(MACRO_2P, DEPTH); r++) begin : g_row_2p
        for (genvar c = 0; c < tile_cols(MACRO_2P, STORED_W); c++) begin : g_col_2p
          logic hit;

          assign hit = flip_2p && flip_addr / D2 == r && flip_bit / W2 == c;

          case (MACRO_2P)
            REGFILE_32X46: begin : g_32x46
              always @(negedge i_clk)
                if (hit)
                  u_2p.u_ram.g_macros.g_row[r].g_col[c].g_32x46.u_macro.mem_r[flip_addr%D2][flip_bit%W2] ^= 1'b1;
            end
            REGFILE_64X64: begin : g_64x64
              always @(negedge i_clk)
                if (hit)
                  u_2p.u_ram.g_macros.g_row[r].g_col[c].g_64x64.u_macro.mem_r[flip_addr%D2][flip_bit%W2] ^= 1'b1;
            end
            REGFILE_128X64: begin : g_128x64
              always @(negedge i_clk)
                if (hit)
                  u_2p.u_ram.g_macros.g_row[r].g_col[c].g_128x64.u_macro.mem_r[flip_addr%D2][flip_bit%W2] ^= 1'b1;
            end
            default:
            begin : g_none
              initial $fatal(1, "case %0d: two-port macro %0d has no fault path", n, MACRO_2P);
            end
          endcase
        end
      end
    end

    function automatic logic [WIDTH-1:0] random_word(ref int unsigned s);
      logic [WIDTH+31:0] word;
      word = '0;
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        word = {word[WIDTH-1:0], next_rand(s)};
      end
      return word[WIDTH-1:0];
    endfunction

    // data bit d is in group d / 64, check bit k above the data in group k / 8
    function automatic int unsigned group_of(int unsigned stored_bit);
      return (stored_bit < WIDTH) ? stored_bit / SECDED_DATA_W :
          (stored_bit - WIDTH) / SECDED_CHECK_W;
    endfunction

    task automatic report(string port, logic [WIDTH-1:0] got, logic [WIDTH-1:0] expected,
                          logic got_corrected, logic got_uncorrectable, int flipped);
      if (mismatches < 5) begin
        $display("%0dx%0d %s after %0d flips: read %h expected %h, corrected %b uncorrectable %b",
                 WIDTH, DEPTH, port, flipped, got, expected, got_corrected, got_uncorrectable);
      end
      mismatches++;
    endtask

    // One read of each port. A port without the output register gives its data and flags in
    // the cycle after the read, the other one a cycle later.
    task automatic read_both(int unsigned read_addr, int flipped, bit same_group);
      logic [WIDTH-1:0] got_2p;
      logic [WIDTH-1:0] got_1p;
      logic c2, u2, c1, u1;
      @(negedge i_clk);
      we = 1'b0;
      re = 1'b1;
      raddr = ADDR_W'(read_addr);
      en = 1'b1;
      rw_we = 1'b0;
      addr = ADDR_W'(read_addr);
      @(negedge i_clk);
      re = 1'b0;
      en = 1'b0;
      if (!OUT_REG_2P) begin
        got_2p = rdata;
        c2 = corrected_2p;
        u2 = uncorrectable_2p;
      end
      if (!OUT_REG_1P) begin
        got_1p = rw_rdata;
        c1 = corrected_1p;
        u1 = uncorrectable_1p;
      end
      @(negedge i_clk);
      if (OUT_REG_2P) begin
        got_2p = rdata;
        c2 = corrected_2p;
        u2 = uncorrectable_2p;
      end else if (corrected_2p || uncorrectable_2p) begin
        report("1r1w late flag", got_2p, model_2p[read_addr], corrected_2p, uncorrectable_2p,
               flipped);
      end
      if (OUT_REG_1P) begin
        got_1p = rw_rdata;
        c1 = corrected_1p;
        u1 = uncorrectable_1p;
      end else if (corrected_1p || uncorrectable_1p) begin
        report("1rw late flag", got_1p, model_1p[read_addr], corrected_1p, uncorrectable_1p,
               flipped);
      end
      if (flipped == 2 && same_group) begin
        if (!u2 || c2) report("1r1w", got_2p, model_2p[read_addr], c2, u2, flipped);
        if (!u1 || c1) report("1rw", got_1p, model_1p[read_addr], c1, u1, flipped);
        doubles++;
      end else begin
        if (got_2p !== model_2p[read_addr] || c2 !== (flipped != 0) || u2 !== 1'b0) begin
          report("1r1w", got_2p, model_2p[read_addr], c2, u2, flipped);
        end
        if (got_1p !== model_1p[read_addr] || c1 !== (flipped != 0) || u1 !== 1'b0) begin
          report("1rw", got_1p, model_1p[read_addr], c1, u1, flipped);
        end
        singles += int'(flipped != 0);
      end
    endtask

    initial begin
      rng = 91 + n;
      mismatches = 0;
      singles = 0;
      doubles = 0;
      flips = 0;
      case_done = 1'b0;
      we = 1'b0;
      re = 1'b0;
      en = 1'b0;
      rw_we = 1'b0;
      flip_1p = 1'b0;
      flip_2p = 1'b0;
      wait (i_rst_n);

      // fill both
      for (int a = 0; a < DEPTH; a++) begin
        @(negedge i_clk);
        we = 1'b1;
        waddr = ADDR_W'(a);
        wdata = random_word(rng);
        en = 1'b1;
        rw_we = 1'b1;
        addr = ADDR_W'(a);
        rw_wdata = random_word(rng);
        @(posedge i_clk);
        model_2p[a] = wdata;
        model_1p[a] = rw_wdata;
      end
      @(negedge i_clk);
      we = 1'b0;
      en = 1'b0;

      // random traffic without faults, no flag may rise
      for (int cycle = 0; cycle < TRAFFIC_CYCLES; cycle++) begin
        @(negedge i_clk);
        if (corrected_2p || uncorrectable_2p || corrected_1p || uncorrectable_1p) begin
          report("flags", '0, '0, corrected_2p || corrected_1p,
                 uncorrectable_2p || uncorrectable_1p, 0);
        end
        we = next_rand(rng) % 2 == 0;
        re = next_rand(rng) % 3 != 0;
        waddr = ADDR_W'(next_rand(rng) % DEPTH);
        raddr = (next_rand(rng) % 3 == 0) ? waddr : ADDR_W'(next_rand(rng) % DEPTH);
        wdata = random_word(rng);
        en = next_rand(rng) % 4 != 0;
        rw_we = next_rand(rng) % 2 == 0;
        addr = ADDR_W'(next_rand(rng) % DEPTH);
        rw_wdata = random_word(rng);
        @(posedge i_clk);
        if (we) model_2p[waddr] = wdata;
        if (en && rw_we) model_1p[addr] = rw_wdata;
      end
      @(negedge i_clk);
      we = 1'b0;
      re = 1'b0;
      en = 1'b0;

      // clean reads, then one or two flipped stored bits in the same word
      for (int fault = 0; fault < FAULTS; fault++) begin
        int unsigned fault_addr;
        int unsigned first;
        int unsigned second;
        int flipped;
        fault_addr = next_rand(rng) % DEPTH;
        flipped = fault % 3;
        first = next_rand(rng) % STORED_W;
        second = next_rand(rng) % STORED_W;
        // most double flips share a group, a few are split across groups
        if (GROUPS > 1 && fault % 6 == 5) begin
          while (group_of(second) == group_of(first)) second = next_rand(rng) % STORED_W;
        end else begin
          while (second == first ||
                 group_of(second) != group_of(first)) begin second = next_rand(rng) % STORED_W;
              end
        end
        @(negedge i_clk);
        we = 1'b1;
        waddr = ADDR_W'(fault_addr);
        wdata = random_word(rng);
        en = 1'b1;
        rw_we = 1'b1;
        addr = ADDR_W'(fault_addr);
        rw_wdata = random_word(rng);
        model_2p[fault_addr] = wdata;
        model_1p[fault_addr] = rw_wdata;
        @(negedge i_clk);
        we = 1'b0;
        en = 1'b0;
        flip_addr = fault_addr;
        // flip requests change away from the falling edge that applies them
        #1;
        for (int k = 0; k < flipped; k++) begin
          flip_bit = (k == 0) ? first : second;
          flip_1p  = 1'b1;
          flip_2p  = 1'b1;
          @(negedge i_clk);
          #1;
          flip_1p = 1'b0;
          flip_2p = 1'b0;
          flips++;
        end
        // a double flip split across groups is two corrected singles
        read_both(fault_addr, (flipped == 2 && group_of(first) != group_of(second)) ? 1 : flipped,
                  group_of(first) == group_of(second));
      end
      case_done = 1'b1;
    end

    assign done[n] = case_done;
    assign case_errors[n] = mismatches;
    assign case_singles[n] = singles;
    assign case_doubles[n] = doubles;
    assign case_flips[n] = flips;
  end

  initial begin
    repeat (2) @(posedge i_clk);
    i_rst_n = 1'b1;
    wait (&done);
    // let the counts of the last case settle
    #1;
    for (int n = 0; n < NUM_CASES; n++) begin
      if (case_errors[n] != 0 || case_singles[n] < 100 || case_doubles[n] < 40) begin
        $display("%0dx%0d: %0d errors, %0d corrected reads, %0d uncorrectable reads",
                 CASE_WIDTH[n], CASE_DEPTH[n], case_errors[n], case_singles[n], case_doubles[n]);
        errors++;
      end
    end
    if (errors != 0) begin
      $display("FAIL: sram_secded: %0d of %0d sizes failed", errors, NUM_CASES);
      $fatal(1);
    end
    begin
      int singles;
      int doubles;
      singles = 0;
      doubles = 0;
      for (int n = 0; n < NUM_CASES; n++) begin
        singles += case_singles[n];
        doubles += case_doubles[n];
      end
      $display("%0d sizes: %0d corrected and %0d uncorrectable reads checked", NUM_CASES, singles,
               doubles);
    end
    $display("PASS: sram_secded");
    $finish;
  end

endmodule
