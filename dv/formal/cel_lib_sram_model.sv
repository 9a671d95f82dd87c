// Stands in for the RAM wrapper of the same name in the parity proof, which reads this file
// instead of rtl/lib/cel_sram_1r1w.sv. It returns the word being written, in the same cycle, with
// up to two bits flipped at positions left free to the proof. This keeps the parity logic of the
// wrapper combinational for the engine, because a stored copy needs an XOR invariant that PDR
// does not learn, and a bounded run over it does not finish within the time-out. The read latency
// of the real RAM is left to the unit bench.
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
  logic             unused;

  assign unused = i_clk ^ i_rst_n ^ i_we ^ (^i_waddr) ^ i_re ^ (^i_raddr) ^ (GROUP_ROWS != 0);

  // a position past the word places no flip
  assign flips = (WIDTH'(1) << first) | (WIDTH'(1) << second);
  assign o_rdata = i_wdata ^ flips;

endmodule
