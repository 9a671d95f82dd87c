module tb_sram;

  localparam int unsigned WIDTH = 20;
  localparam int unsigned DEPTH = 24;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic                     i_clk = 1'b0;
  logic                     i_rst_n = 1'b0;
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
  logic        [ WIDTH-1:0] model_2p       [DEPTH];
  logic        [ WIDTH-1:0] model_1p       [DEPTH];
  logic        [ WIDTH-1:0] expect_2p;
  logic        [ WIDTH-1:0] expect_1p;
  logic                     check_2p;
  logic                     check_1p;
  int unsigned              rng = 77;
  int                       errors = 0;
  int                       collisions = 0;
  int                       reads = 0;

  always #5 i_clk = ~i_clk;

  function automatic int unsigned next_rand(ref int unsigned s);
    s ^= s << 13;
    s ^= s >> 17;
    s ^= s << 5;
    return s;
  endfunction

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

  initial begin
    we = 1'b0;
    re = 1'b0;
    en = 1'b0;
    rw_we = 1'b0;
    check_2p = 1'b0;
    check_1p = 1'b0;
    repeat (2) @(posedge i_clk);
    i_rst_n = 1'b1;
    // fill both, then random traffic
    for (int a = 0; a < DEPTH; a++) begin
      @(negedge i_clk);
      we = 1'b1;
      waddr = ADDR_W'(a);
      wdata = WIDTH'(next_rand(rng));
      en = 1'b1;
      rw_we = 1'b1;
      addr = ADDR_W'(a);
      rw_wdata = WIDTH'(next_rand(rng));
      @(posedge i_clk);
      model_2p[a] = wdata;
      model_1p[a] = rw_wdata;
    end
    for (int n = 0; n < 4000; n++) begin
      @(negedge i_clk);
      if (check_2p && rdata !== expect_2p) begin
        if (errors < 5) $display("1r1w read %h expected %h", rdata, expect_2p);
        errors++;
      end
      if (check_1p && rw_rdata !== expect_1p) begin
        if (errors < 5) $display("1rw read %h expected %h", rw_rdata, expect_1p);
        errors++;
      end
      we = next_rand(rng) % 2 == 0;
      re = next_rand(rng) % 3 != 0;
      waddr = ADDR_W'(next_rand(rng) % DEPTH);
      // a third of the reads hit the address being written
      raddr = (next_rand(rng) % 3 == 0) ? waddr : ADDR_W'(next_rand(rng) % DEPTH);
      wdata = WIDTH'(next_rand(rng));
      en = next_rand(rng) % 4 != 0;
      rw_we = next_rand(rng) % 2 == 0;
      addr = ADDR_W'(next_rand(rng) % DEPTH);
      rw_wdata = WIDTH'(next_rand(rng));
      @(posedge i_clk);
      // the old word is returned when read and write meet
      if (re) begin
        expect_2p = model_2p[raddr];
        collisions += (we && raddr == waddr);
        reads++;
      end
      check_2p = re || check_2p;
      if (we) model_2p[waddr] = wdata;
      if (en && !rw_we) expect_1p = model_1p[addr];
      check_1p = (en && !rw_we) || check_1p;
      if (en && rw_we) model_1p[addr] = rw_wdata;
    end
    if (errors != 0 || collisions < 200 || reads < 2000) begin
      $display("FAIL: sram: %0d errors, %0d collisions", errors, collisions);
      $fatal(1);
    end
    $display("PASS: sram");
    $finish;
  end

endmodule
