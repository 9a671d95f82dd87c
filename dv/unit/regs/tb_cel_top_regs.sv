module tb_cel_top_regs;
  import cel_pkg::*;

`ifdef CEL_SMALL
  localparam string TEST_NAME = "unit-top-regs-small";
  localparam logic [31:0] BUILD_EXPECTED = 32'h1252_4217;
`else
  localparam string TEST_NAME = "unit-top-regs-large";
  localparam logic [31:0] BUILD_EXPECTED = 32'h3481_5448;
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic irq;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  logic awvalid;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awlock;
  logic wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;
  logic bready;
  logic arvalid;
  logic [AXI_ID_W-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic [3:0] arcache;
  logic [2:0] arprot;
  logic arlock;
  logic rready;

  logic [NUM_CHANNELS-1:0] rreq_valid;
  logic [NUM_CHANNELS-1:0][REQ_ID_W-1:0] rreq_id;
  logic [NUM_CHANNELS-1:0][DIE_W-1:0] rreq_die;
  logic [NUM_CHANNELS-1:0][31:0] rreq_page;
  logic [NUM_CHANNELS-1:0][OFFSET_W-1:0] rreq_offset;
  logic [NUM_CHANNELS-1:0][SOFT_W-1:0] rreq_soft;
  logic [NUM_CHANNELS-1:0] rd_tready;
  logic [NUM_CHANNELS-1:0] wr_tvalid;
  logic [NUM_CHANNELS-1:0][CHAN_DATA_W-1:0] wr_tdata;
  logic [NUM_CHANNELS-1:0][CHAN_KEEP_W-1:0] wr_tkeep;
  logic [NUM_CHANNELS-1:0] wr_tlast;
  logic [NUM_CHANNELS-1:0][WR_USER_W-1:0] wr_tuser;

  int errors = 0;
  int checks = 0;
  string cases_dir;

  always #5 clk = ~clk;

  cel_top dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .o_irq        (irq),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (3'b000),
      .o_pready     (pready),
      .o_prdata     (prdata),
      .o_pslverr    (pslverr),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(1'b0),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_awsize (awsize),
      .o_axi_awburst(awburst),
      .o_axi_awcache(awcache),
      .o_axi_awprot (awprot),
      .o_axi_awlock (awlock),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (1'b0),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .i_axi_bvalid (1'b0),
      .o_axi_bready (bready),
      .i_axi_bid    ('0),
      .i_axi_bresp  ('0),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(1'b0),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .o_axi_arcache(arcache),
      .o_axi_arprot (arprot),
      .o_axi_arlock (arlock),
      .i_axi_rvalid (1'b0),
      .o_axi_rready (rready),
      .i_axi_rid    ('0),
      .i_axi_rdata  ('0),
      .i_axi_rresp  ('0),
      .i_axi_rlast  (1'b0),
      .o_rreq_valid (rreq_valid),
      .i_rreq_ready ('0),
      .o_rreq_id    (rreq_id),
      .o_rreq_die   (rreq_die),
      .o_rreq_page  (rreq_page),
      .o_rreq_offset(rreq_offset),
      .o_rreq_soft  (rreq_soft),
      .i_rd_tvalid  ('0),
      .o_rd_tready  (rd_tready),
      .i_rd_tdata   ('0),
      .i_rd_tlast   ('0),
      .i_rd_tid     ('0),
      .i_rd_tuser   ('0),
      .o_wr_tvalid  (wr_tvalid),
      .i_wr_tready  ('0),
      .o_wr_tdata   (wr_tdata),
      .o_wr_tkeep   (wr_tkeep),
      .o_wr_tlast   (wr_tlast),
      .o_wr_tuser   (wr_tuser)
  );

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    check(!pready, $sformatf("no wait state, addr %h", addr));
    @(negedge clk);
    check(pready, $sformatf("pready missing, addr %h", addr));
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, rdata, err);
    check(err == expect_err, $sformatf("write %h: pslverr %0b", addr, err));
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] mask,
                          input logic [31:0] expected);
    logic [31:0] rdata;
    logic err;
    apb(1'b0, addr, '0, rdata, err);
    check(!err && ((rdata & mask) == expected), $sformatf(
          "read %h = %h, expected %h under %h", addr, rdata, expected, mask));
  endtask

  // code 0 from a generated file, then a broken copy in code 1
  task automatic load_code(input int c, input string name, input bit corrupt);
    int fd;
    string line;
    int mb;
    int nb;
    int count;
    int row;
    int col;
    int shift;
    int e = 0;
    bit header = 1'b0;
    fd = $fopen({cases_dir, "/code_", name, ".txt"}, "r");
    if (fd == 0) begin
      $display("FAIL: %s: cannot open code_%s.txt", TEST_NAME, name);
      $fatal(1);
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#") begin
        continue;
      end
      if (!header) begin
        void'($sscanf(line, "%d %d %d", mb, nb, count));
        wr(16'h1000 + 16'(32 * c), 32'(mb) | (32'(nb) << 8) | (32'(count) << 16), 1'b0);
        header = 1'b1;
      end else if ($sscanf(line, "%d %d %d", row, col, shift) == 3) begin
        if (corrupt && e == 3) begin
          row = 15;
        end
        wr(16'h8000 + 16'(32'h1000 * c + 4 * e), (32'(row) << 16) | (32'(col) << 8) | 32'(shift),
           1'b0);
        e++;
      end
    end
    $fclose(fd);
    check(header && e == count, "code file read");
  endtask

  task automatic wait_loaded(input int c, output logic [31:0] value);
    logic err;
    int   polls = 0;
    do begin
      apb(1'b0, 16'h1004 + 16'(32 * c), '0, value, err);
      polls++;
    end while (value[1] && polls < 1000);
  endtask

  initial begin
    logic [31:0] value;
    if (!$value$plusargs("cases=%s", cases_dir)) begin
      cases_dir = "dv/tests/cases";
    end
    repeat (3) @(negedge clk);
    check(
        !pready && !irq && !awvalid && !wvalid && !arvalid && !rready && !bready
              && rreq_valid == '0 && rd_tready == '0 && wr_tvalid == '0,
        "outputs during reset");
    rst_n = 1'b1;

    // identity and reset values through the top
    rd_check(16'h000, 32'hFFFF_FFFF, 32'h4345_4C31);
    rd_check(16'h004, 32'hFFFF_FFFF, BUILD_EXPECTED);
    rd_check(16'h00C, 32'hFFFF_FFFF, 32'h0000_0008);
    rd_check(16'h038, 32'hFFFF_FFFF, 32'd32);
    rd_check(16'h200, 32'hFFFF_FFFF, 32'h0000_0504);
    rd_check(16'h214, 32'hFFFF_FFFF, 32'h0002_0000);

    // a code goes through the encoder's copy and comes back enabled
    load_code(0, "mb9", 1'b0);
    wr(16'h1004, 32'h1, 1'b0);
    wait_loaded(0, value);
    check(value[2:0] == 3'b001 && value[15:8] == 8'd1, $sformatf("code 0 ctrl %h", value));

    // a refused code raises the interrupt
    wr(16'h014, 32'h10, 1'b0);
    load_code(1, "mb9", 1'b1);
    wr(16'h1024, 32'h1, 1'b0);
    wait_loaded(1, value);
    check(value[2:0] == 3'b100 && value[7:4] == 4'd4, $sformatf("code 1 ctrl %h", value));
    check(irq, "irq after a refusal");
    rd_check(16'h010, 32'hFFFF_FFFF, 32'h10);
    wr(16'h010, 32'h10, 1'b0);
    check(!irq, "irq after clearing");
    rd_check(16'h1004, 32'h0000_0007, 32'h1);

    // entry reads during a broadcast leave gaps in the beat stream
    load_code(2, "mb16", 1'b0);
    wr(16'h1044, 32'h1, 1'b0);
    for (int e = 0; e < 40; e++) begin
      rd_check(16'h8000 + 16'(4 * e), 32'hFFF0_0000, 32'h0);
    end
    wait_loaded(2, value);
    check(value[2:0] == 3'b001 && value[15:8] == 8'd1, $sformatf("code 2 ctrl %h", value));

    if (errors == 0 && checks > 100) begin
      $display("PASS: %s (%0d checks)", TEST_NAME, checks);
      $finish;
    end else begin
      $display("FAIL: %s: %0d of %0d checks failed", TEST_NAME, errors, checks);
      $fatal(1);
    end
  end

  initial begin
    #20_000_000;
    $display("FAIL: %s: timeout", TEST_NAME);
    $fatal(1);
  end

endmodule
