module cel_t1_edge_mem
  import cel_pkg::*;
#(
    localparam int unsigned SLOTS = 8,
    localparam int unsigned KMAX = 4,
    localparam int unsigned S_W = 6,
    localparam int unsigned EDGE_W = S_W + KMAX,
    localparam int unsigned CODE_WORDS = MAX_CIRC / SLOTS,
    localparam int unsigned WORD_W = $clog2(CODE_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [SLOTS-1:0]               i_we,
    input logic [SLOTS-1:0][  WORD_W-1:0] i_waddr,
    input logic [SLOTS-1:0][Z*EDGE_W-1:0] i_wdata,

    input  logic [SLOTS-1:0]               i_re,
    input  logic [SLOTS-1:0][  WORD_W-1:0] i_raddr,
    output logic [SLOTS-1:0][Z*EDGE_W-1:0] o_rdata,

    output logic o_error3
);

  logic [SLOTS-1:0] bank_error;
  logic             error3_r;

  // one bank per slot, one word per circulant, lanes in variable order
  for (genvar j = 0; j < SLOTS; j++) begin : g_bank
    cel_sram_parity_1r1w #(
        .WIDTH(Z * EDGE_W),
        .DEPTH(CODE_WORDS)
    ) u_ram (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (i_we[j]),
        .i_waddr(i_waddr[j]),
        .i_wdata(i_wdata[j]),
        .i_re   (i_re[j]),
        .i_raddr(i_raddr[j]),
        .o_rdata(o_rdata[j]),
        .o_error(bank_error[j])
    );

    a_no_collision :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_we[j] && i_re[j] |-> i_waddr[j] != i_raddr[j]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error3_r <= 1'b0;
    end else begin
      error3_r <= bank_error != '0;
    end
  end

  assign o_error3 = error3_r;

endmodule
