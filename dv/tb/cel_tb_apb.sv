module cel_tb_apb
  import cel_pkg::*;
  import cel_tb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    output logic                  o_psel,
    output logic                  o_penable,
    output logic                  o_pwrite,
    output logic [APB_ADDR_W-1:0] o_paddr,
    output logic [APB_DATA_W-1:0] o_pwdata,
    output logic [           3:0] o_pstrb,
    output logic [           2:0] o_pprot,
    input  logic                  i_pready,
    input  logic [APB_DATA_W-1:0] i_prdata,
    input  logic                  i_pslverr
);

  localparam int READY_TIMEOUT = 64;

  bit busy = 0;
  int transfers = 0;

  initial begin
    o_psel = 0;
    o_penable = 0;
    o_pwrite = 0;
    o_paddr = '0;
    o_pwdata = '0;
    o_pstrb = '0;
    o_pprot = '0;
  end

  // inputs of the block change on the falling edge only, so no update races the rising edge
  always @(negedge i_clk) begin
    if (!busy) begin
      o_psel = 1'b0;
      o_penable = 1'b0;
    end
  end

  // one transfer; cut is set when a reset ends it
  task automatic access (input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                         input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                         output bit cut);
    int waited;
    while (busy) @(posedge i_clk);
    busy = 1;
    cut = 0;
    slverr = 0;
    rdata = '0;
    @(negedge i_clk);
    o_psel = 1'b1;
    o_penable = 1'b0;
    o_pwrite = write;
    o_paddr = addr;
    o_pwdata = write ? wdata : $urandom();
    o_pstrb = write ? strb : 4'h0;
    o_pprot = 3'($urandom());
    @(negedge i_clk);
    if (!i_rst_n) cut = 1;
    o_penable = 1'b1;
    waited = 0;
    do begin
      @(posedge i_clk);
      if (!i_rst_n) cut = 1;
      waited++;
    end while (!cut && !i_pready && waited < READY_TIMEOUT);
    if (!cut && !i_pready) tb_error($sformatf("apb: no pready for %04x", addr));
    rdata  = i_prdata;
    slverr = i_pslverr;
    transfers++;
    busy = 0;
  endtask

  task automatic write(input logic [15:0] addr, input logic [31:0] data, output bit slverr);
    logic [31:0] unused;
    bit cut;
    access (1'b1, addr, data, 4'hF, unused, slverr, cut);
    if (cut) slverr = 1;
    if (!slverr) register_written(addr, data);
  endtask

  task automatic read(input logic [15:0] addr, output logic [31:0] data, output bit slverr);
    bit cut;
    access (1'b0, addr, '0, 4'h0, data, slverr, cut);
    if (cut) slverr = 1;
  endtask

  // writes that must succeed
  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    if (slverr) tb_error($sformatf("apb: write %08x to %04x ended with pslverr", data, addr));
  endtask

  task automatic read_ok(input logic [15:0] addr, output logic [31:0] data);
    bit slverr;
    read(addr, data, slverr);
    if (slverr) tb_error($sformatf("apb: read of %04x ended with pslverr", addr));
  endtask

  task automatic expect_slverr(input logic [15:0] addr, input logic [31:0] data);
    bit slverr;
    write(addr, data, slverr);
    if (!slverr)
      tb_error($sformatf("apb: write %08x to %04x accepted, expected pslverr", data, addr));
  endtask

  task automatic expect_read(input logic [15:0] addr, input logic [31:0] mask,
                             input logic [31:0] value, input string what);
    logic [31:0] data;
    read_ok(addr, data);
    if ((data & mask) !== (value & mask))
      tb_error(
          $sformatf(
          "apb: %s at %04x reads %08x, expected %08x under mask %08x", what, addr, data, value, mask
          ));
  endtask

endmodule
