// register file and code table through the top, with no job submitted
`ifdef CEL_SMALL
localparam logic [31:0] REGS_BUILD_VALUE = 32'h1252_4217;
`else
localparam logic [31:0] REGS_BUILD_VALUE = 32'h3481_5448;
`endif

int regs_checks = 0;

task automatic regs_check(bit condition, string what);
  regs_checks++;
  if (!condition) tb_error(what);
endtask

task automatic regs_expect(logic [15:0] addr, logic [31:0] mask, logic [31:0] value);
  logic [31:0] data;
  bit slverr;
  u_apb.read(addr, data, slverr);
  regs_check(
      !slverr && ((data & mask) == value), $sformatf(
      "read %04x = %08x, slverr %0b, expected %08x under %08x", addr, data, slverr, value, mask));
endtask

task automatic regs_write(logic [15:0] addr, logic [31:0] data);
  bit slverr;
  u_apb.write(addr, data, slverr);
  regs_check(!slverr, $sformatf("write %08x to %04x ended with pslverr", data, addr));
endtask

// the fourth entry of a broken copy names row 15, past the last row of every test code
task automatic regs_write_code(int id, cel_tb_code code, bit broken);
  regs_write(code_dims_reg(id), code.dims_word());
  for (int e = 0; e < code.count; e++) begin
    logic [31:0] entry = code.entry_word(e);
    if (broken && e == 3) entry[19:16] = 4'd15;
    regs_write(code_entry_reg(id, e), entry);
  end
endtask

task automatic regs_wait_code(int id, output logic [31:0] ctrl);
  int polls = 0;
  bit slverr;
  do begin
    u_apb.read(code_ctrl_reg(id), ctrl, slverr);
    polls++;
  end while (ctrl[1] && polls < 1000);
  regs_check(!ctrl[1], $sformatf("code %0d still loading after %0d polls", id, polls));
endtask

task automatic test_regs();
  logic [31:0] ctrl;
  cel_tb_code mb9 = code_file("code_mb9.txt");
  cel_tb_code mb16 = code_file("code_mb16.txt");

  // outputs in reset, from the third cycle
  repeat (2) @(negedge clk);
  regs_check(!rst_n, "reset released before the reset check");
  regs_check(
      !pready && !irq && !axi_awvalid && !axi_wvalid && !axi_arvalid && !axi_rready &&
             !axi_bready && rreq_valid == '0 && rd_tready == '0 && wr_tvalid == '0,
      "outputs during reset");
  apply_reset(20);
  @(posedge clk);

  // identity and reset values
  regs_expect(REG_ID, 32'hFFFF_FFFF, ID_VALUE);
  regs_expect(REG_BUILD, 32'hFFFF_FFFF, REGS_BUILD_VALUE);
  regs_expect(REG_STATUS, 32'hFFFF_FFFF, 32'h0000_0008);
  regs_expect(REG_CHAN_CREDITS, 32'hFFFF_FFFF, 32'd32);
  regs_expect(16'h200, 32'hFFFF_FFFF, 32'h0000_0504);
  regs_expect(16'h214, 32'hFFFF_FFFF, 32'h0002_0000);
  regs_expect(REG_HARD_SHARE, 32'hFFFF_FFFF, 32'(HARD_SLOTS));

  // code 0 goes through the encoder's copy and comes back enabled
  regs_write_code(0, mb9, 1'b0);
  regs_write(code_ctrl_reg(0), 32'h1);
  regs_wait_code(0, ctrl);
  regs_check(ctrl[2:0] == 3'b001 && ctrl[15:8] == 8'd1, $sformatf("code 0 ctrl %08x", ctrl));

  // a refused code raises the interrupt
  regs_write(REG_IRQ_ENABLE, 32'h10);
  regs_write_code(1, mb9, 1'b1);
  regs_write(code_ctrl_reg(1), 32'h1);
  regs_wait_code(1, ctrl);
  regs_check(ctrl[2:0] == 3'b100 && ctrl[7:4] == 4'd4, $sformatf("code 1 ctrl %08x", ctrl));
  regs_check(irq, "no irq after a refusal");
  regs_expect(REG_IRQ_STATUS, 32'hFFFF_FFFF, 32'h10);
  regs_write(REG_IRQ_STATUS, 32'h10);
  wait_cycles(2);
  regs_check(!irq, "irq after clearing");
  regs_expect(code_ctrl_reg(0), 32'h0000_0007, 32'h1);

  // entry reads during a broadcast leave gaps in the beat stream
  regs_write_code(2, mb16, 1'b0);
  regs_write(code_ctrl_reg(2), 32'h1);
  for (int e = 0; e < 40; e++) regs_expect(code_entry_reg(0, e), 32'hFFF0_0000, 32'h0);
  regs_wait_code(2, ctrl);
  regs_check(ctrl[2:0] == 3'b001 && ctrl[15:8] == 8'd1, $sformatf("code 2 ctrl %08x", ctrl));

  if (regs_checks <= 100) tb_error($sformatf("only %0d register checks ran", regs_checks));
  $display("register checks: %0d", regs_checks);
endtask
