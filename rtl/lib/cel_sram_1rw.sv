module cel_sram_1rw #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 1024,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] mem_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;
  logic unused_rst_n;

  assign unused_rst_n = i_rst_n;

  // contents and read data are not reset
  always_ff @(posedge i_clk) begin
    if (i_en && i_we) begin
      mem_r[i_addr] <= i_wdata;
    end
    if (i_en && !i_we) begin
      rdata_r <= mem_r[i_addr];
    end
  end

  assign o_rdata = rdata_r;

  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> 32'(i_addr) < DEPTH);

endmodule
