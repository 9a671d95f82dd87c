module cel_sram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;
  logic unused_rst_n;

  assign unused_rst_n = i_rst_n;

  // a read of the address being written returns the old word
  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata;
    end
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

  a_waddr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> 32'(i_waddr) < DEPTH);

  a_raddr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_re |-> 32'(i_raddr) < DEPTH);

endmodule
