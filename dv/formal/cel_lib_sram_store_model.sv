// Stands in for the RAM wrapper of the same name in the FIFO proof, which reads this file instead
// of rtl/lib/cel_sram_1r1w.sv. Every write can flip up to two bits of the stored word, at
// positions left free to the proof. Every word starts at zero, a codeword of the SECDED code.
module cel_sram_1r1w #(
    parameter  int unsigned WIDTH      = 32,
    parameter  int unsigned DEPTH      = 64,
    parameter  int unsigned GROUP_ROWS = 0,
    localparam int unsigned ADDR_W     = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned POS_W      = $clog2(WIDTH + 1)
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

  // left undriven, so that the proof takes them as free inputs
  logic [POS_W-1:0] first;
  logic [POS_W-1:0] second;

  logic [WIDTH-1:0] flips;
  logic [WIDTH-1:0] mem_r   [DEPTH] = '{default: '0};
  logic [WIDTH-1:0] rdata_r = '0;
  logic             unused;

  assign unused = i_rst_n ^ (GROUP_ROWS != 0);

  // a position past the word places no flip
  assign flips = (WIDTH'(1) << first) | (WIDTH'(1) << second);

  always_ff @(posedge i_clk) begin
    if (i_we) begin
      mem_r[i_waddr] <= i_wdata ^ flips;
    end
    if (i_re) begin
      rdata_r <= mem_r[i_raddr];
    end
  end

  assign o_rdata = rdata_r;

endmodule
