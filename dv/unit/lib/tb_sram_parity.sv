module tb_sram_parity;

  // one, three and four parity groups; the bench builds every array in flops to flip its bits
  localparam int unsigned NUM_CASES = 3;
  localparam int unsigned CASE_WIDTH[NUM_CASES] = '{40, 130, 200};
  localparam int unsigned CASE_DEPTH[NUM_CASES] = '{16, 24, 40};
  localparam int unsigned CYCLES = 4000;

  logic                 i_clk = 1'b0;
  logic                 i_rst_n = 1'b0;
  logic [NUM_CASES-1:0] done;
  int                   case_errors    [NUM_CASES];
  int                   case_flagged   [NUM_CASES];
  int                   errors = 0;

  always #5 i_clk = ~i_clk;

  for (genvar n = 0; n < NUM_CASES; n++) begin : g_case
    localparam int unsigned WIDTH = CASE_WIDTH[n];
    localparam int unsigned DEPTH = CASE_DEPTH[n];
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    localparam int unsigned GROUPS = (WIDTH + 63) / 64;
    localparam int unsigned STORED_W = WIDTH + GROUPS;

    logic                we;
    logic [  ADDR_W-1:0] waddr;
    logic [   WIDTH-1:0] wdata;
    logic                re;
    logic [  ADDR_W-1:0] raddr;
    logic [   WIDTH-1:0] rdata;
    logic                error;

    // stored words as the bench computes them, parity group g holding bits i with i mod G = g
    logic [STORED_W-1:0] model  [DEPTH];
    bit                  written[DEPTH];

    cel_sram_parity_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_dut (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (we),
        .i_waddr(waddr),
        .i_wdata(wdata),
        .i_re   (re),
        .i_raddr(raddr),
        .o_rdata(rdata),
        .o_error(error)
    );

    function automatic logic [STORED_W-1:0] encode(logic [WIDTH-1:0] data);
      logic [GROUPS-1:0] parity;
      parity = '0;
      for (int i = 0; i < WIDTH; i++) parity[i%GROUPS] ^= data[i];
      return {parity, data};
    endfunction

    function automatic bit odd_group(logic [STORED_W-1:0] word);
      return encode(word[WIDTH-1:0]) != word;
    endfunction

    initial begin
      logic [STORED_W-1:0] expect_word;
      bit                  expect_valid;
      foreach (written[a]) written[a] = 0;
      we = 0;
      re = 0;
      waddr = '0;
      raddr = '0;
      wdata = '0;
      expect_valid = 0;
      wait (i_rst_n);
      for (int cycle = 0; cycle < CYCLES; cycle++) begin
        @(negedge i_clk);

        // the read of the last cycle
        if (expect_valid) begin
          if (rdata != expect_word[WIDTH-1:0]) begin
            case_errors[n]++;
            if (case_errors[n] < 5) $display("case %0d: read data differs", n);
          end
          if (error != odd_group(expect_word)) begin
            case_errors[n]++;
            if (case_errors[n] < 5)
              $display("case %0d: error %0d, expected %0d", n, error, odd_group(expect_word));
          end
          if (odd_group(expect_word)) case_flagged[n]++;
        end else if (error) begin
          case_errors[n]++;
          $display("case %0d: error without a read", n);
        end

        // a flip of one or two stored bits in a written word, between its accesses
        if ($urandom_range(9) == 0) begin
          int a;
          int first;
          int second;
          a = $urandom_range(DEPTH - 1);
          if (written[a] && !(we && waddr == ADDR_W'(a))) begin
            first  = $urandom_range(STORED_W - 1);
            second = (first + 1 + $urandom_range(STORED_W - 2)) % STORED_W;
            model[a][first] ^= 1'b1;
            if ($urandom_range(1) == 1) model[a][second] ^= 1'b1;
            u_dut.u_ram.g_flops.mem_r[a] = model[a];
          end
        end

        we = $urandom_range(2) == 0;
        waddr = ADDR_W'($urandom_range(DEPTH - 1));
        wdata = WIDTH'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
        re = $urandom_range(1) == 0;
        raddr = ADDR_W'($urandom_range(DEPTH - 1));
        if (re && !written[raddr]) re = 0;

        // the read returns the old word, and the write lands at the edge
        expect_valid = re;
        if (re) expect_word = model[raddr];
        if (we) begin
          model[waddr]   = encode(wdata);
          written[waddr] = 1;
        end
      end
      done[n] = 1'b1;
    end
  end

  initial begin
    done = '0;
    foreach (case_errors[n]) begin
      case_errors[n]  = 0;
      case_flagged[n] = 0;
    end
    repeat (4) @(posedge i_clk);
    i_rst_n <= 1'b1;
    wait (done == '1);
    foreach (case_errors[n]) begin
      $display("case %0d: %0d x %0d bits, %0d flagged reads", n, CASE_DEPTH[n], CASE_WIDTH[n],
               case_flagged[n]);
      errors += case_errors[n];
      if (case_flagged[n] == 0) begin
        $display("case %0d: no error was ever flagged", n);
        errors++;
      end
    end
    if (errors != 0) begin
      $display("FAIL: tb_sram_parity: %0d errors", errors);
      $fatal(1);
    end
    $display("PASS: tb_sram_parity");
    $finish;
  end

endmodule
