module tb_sram;

  // the first size stays in flops, every other one picks a different macro in one wrapper
  localparam int unsigned NUM_CASES = 9;
  localparam int unsigned CASE_WIDTH[NUM_CASES] = '{20, 35, 100, 103, 69, 65, 193, 241, 20};
  localparam int unsigned CASE_DEPTH[NUM_CASES] = '{24, 129, 41, 129, 385, 257, 129, 17, 8192};
  localparam int unsigned CYCLES = 4000;

  logic                 i_clk = 1'b0;
  logic                 i_rst_n = 1'b0;
  logic [NUM_CASES-1:0] done;
  int                   case_errors    [NUM_CASES];
  int                   case_collisions[NUM_CASES];
  int                   case_reads     [NUM_CASES];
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

    logic                     we;
    logic        [ADDR_W-1:0] waddr;
    logic        [ WIDTH-1:0] wdata;
    logic                     re;
    logic        [ADDR_W-1:0] raddr;
    logic        [ WIDTH-1:0] rdata;
    logic                     en;
    logic                     rw_we;
    logic        [ADDR_W-1:0] addr;
    logic        [ WIDTH-1:0] rw_wdata;
    logic        [ WIDTH-1:0] rw_rdata;
    logic        [ WIDTH-1:0] rdata_reg;
    logic        [ WIDTH-1:0] rw_rdata_reg;
    logic        [ WIDTH-1:0] model_2p      [DEPTH];
    logic        [ WIDTH-1:0] model_1p      [DEPTH];
    logic        [ WIDTH-1:0] expect_2p;
    logic        [ WIDTH-1:0] expect_1p;
    logic                     check_2p;
    logic                     check_1p;
    logic        [ WIDTH-1:0] expect_2p_reg;
    logic        [ WIDTH-1:0] expect_1p_reg;
    logic                     check_2p_reg;
    logic                     check_1p_reg;
    logic                     case_done;
    int unsigned              rng;
    int                       mismatches;
    int                       collisions;
    int                       reads;

    cel_sram_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_2p (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(rdata)
    );

    cel_sram_1rw #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_1p (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (en),
        .i_we   (rw_we),
        .i_addr (addr),
        .i_wdata(rw_wdata),
        .o_rdata(rw_rdata)
    );

    // the same traffic into wrappers with a registered request, one cycle later
    cel_sram_1r1w #(
        .WIDTH     (WIDTH),
        .DEPTH     (DEPTH),
        .GROUP_ROWS(2)
    ) u_2p_reg (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(rdata_reg)
    );

    cel_sram_1rw #(
        .WIDTH     (WIDTH),
        .DEPTH     (DEPTH),
        .GROUP_ROWS(2)
    ) u_1p_reg (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_en   (en),
        .i_we   (rw_we),
        .i_addr (addr),
        .i_wdata(rw_wdata),
        .o_rdata(rw_rdata_reg)
    );

    // words wider than one random draw take several
    function automatic logic [WIDTH-1:0] random_word(ref int unsigned s);
      logic [WIDTH+31:0] word;
      word = '0;
      for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
        word = {word[WIDTH-1:0], next_rand(s)};
      end
      return word[WIDTH-1:0];
    endfunction

    initial begin
      rng = 77 + n;
      mismatches = 0;
      collisions = 0;
      reads = 0;
      case_done = 1'b0;
      we = 1'b0;
      re = 1'b0;
      en = 1'b0;
      rw_we = 1'b0;
      check_2p = 1'b0;
      check_1p = 1'b0;
      check_2p_reg = 1'b0;
      check_1p_reg = 1'b0;
      wait (i_rst_n);

      // fill both, then random traffic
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
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge i_clk);
        if (check_2p && rdata !== expect_2p) begin
          if (mismatches < 5) begin
            $display("%0dx%0d 1r1w read %h expected %h", WIDTH, DEPTH, rdata, expect_2p);
          end
          mismatches++;
        end
        if (check_1p && rw_rdata !== expect_1p) begin
          if (mismatches < 5) begin
            $display("%0dx%0d 1rw read %h expected %h", WIDTH, DEPTH, rw_rdata, expect_1p);
          end
          mismatches++;
        end
        if (check_2p_reg && rdata_reg !== expect_2p_reg) begin
          if (mismatches < 5) begin
            $display("%0dx%0d registered 1r1w read %h expected %h", WIDTH, DEPTH, rdata_reg,
                     expect_2p_reg);
          end
          mismatches++;
        end
        if (check_1p_reg && rw_rdata_reg !== expect_1p_reg) begin
          if (mismatches < 5) begin
            $display("%0dx%0d registered 1rw read %h expected %h", WIDTH, DEPTH, rw_rdata_reg,
                     expect_1p_reg);
          end
          mismatches++;
        end
        we = next_rand(rng) % 2 == 0;
        re = next_rand(rng) % 3 != 0;
        waddr = ADDR_W'(next_rand(rng) % DEPTH);
        // a third of the reads hit the address being written
        raddr = (next_rand(rng) % 3 == 0) ? waddr : ADDR_W'(next_rand(rng) % DEPTH);
        wdata = random_word(rng);
        en = next_rand(rng) % 4 != 0;
        rw_we = next_rand(rng) % 2 == 0;
        addr = ADDR_W'(next_rand(rng) % DEPTH);
        rw_wdata = random_word(rng);
        @(posedge i_clk);
        expect_2p_reg = expect_2p;
        expect_1p_reg = expect_1p;
        check_2p_reg  = check_2p;
        check_1p_reg  = check_1p;
        // the old word is returned when read and write meet
        if (re) begin
          expect_2p = model_2p[raddr];
          collisions += int'(we && raddr == waddr);
          reads++;
        end
        check_2p = re || check_2p;
        if (we) model_2p[waddr] = wdata;
        if (en && !rw_we) expect_1p = model_1p[addr];
        check_1p = (en && !rw_we) || check_1p;
        if (en && rw_we) model_1p[addr] = rw_wdata;
      end
      case_done = 1'b1;
    end

    assign done[n] = case_done;
    assign case_errors[n] = mismatches;
    assign case_collisions[n] = collisions;
    assign case_reads[n] = reads;
  end

  initial begin
    repeat (2) @(posedge i_clk);
    i_rst_n = 1'b1;
    wait (&done);
    // let the counts of the last case settle
    #1;
    for (int n = 0; n < NUM_CASES; n++) begin
      if (case_errors[n] != 0 || case_collisions[n] < 200 || case_reads[n] < 2000) begin
        $display("%0dx%0d: %0d errors, %0d collisions, %0d reads", CASE_WIDTH[n], CASE_DEPTH[n],
                 case_errors[n], case_collisions[n], case_reads[n]);
        errors++;
      end
    end
    if (errors != 0) begin
      $display("FAIL: sram: %0d of %0d sizes failed", errors, NUM_CASES);
      $fatal(1);
    end
    $display("PASS: sram");
    $finish;
  end

endmodule
