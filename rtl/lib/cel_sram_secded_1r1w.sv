module cel_sram_secded_1r1w
  import cel_hsiao_pkg::*;
#(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 64,
    parameter  bit          OUT_REG = 1'b0,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    output logic              o_corrected,
    output logic              o_uncorrectable
);

  localparam int unsigned GROUPS = (WIDTH + SECDED_DATA_W - 1) / SECDED_DATA_W;
  localparam int unsigned CHECK_W = GROUPS * SECDED_CHECK_W;
  localparam int unsigned STORED_W = WIDTH + CHECK_W;

  logic [ CHECK_W-1:0] wcheck;
  logic [STORED_W-1:0] stored_rdata;
  logic                read_r;

  // check bits sit above the data in every stored word
  cel_sram_1r1w #(
      .WIDTH(STORED_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_we),
      .i_waddr(i_waddr),
      .i_wdata({wcheck, i_wdata}),
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .o_rdata(stored_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= i_re;
    end
  end

  cel_secded_word #(
      .WIDTH  (WIDTH),
      .OUT_REG(OUT_REG)
  ) u_secded (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_wdata        (i_wdata),
      .o_wcheck       (wcheck),
      .i_rvalid       (read_r),
      .i_rdata        (stored_rdata[WIDTH-1:0]),
      .i_rcheck       (stored_rdata[STORED_W-1:WIDTH]),
      .o_rdata        (o_rdata),
      .o_corrected    (o_corrected),
      .o_uncorrectable(o_uncorrectable)
  );

endmodule
