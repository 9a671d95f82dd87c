module cel_fifo #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned FLOP_MAX_BITS = 4096,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  // Words held in RAM are still corrected. An owner that acts on a word that cannot be corrected
  // uses cel_fifo_ecc instead.
  logic corrected;
  logic uncorrectable;
  logic unused_flags;

  assign unused_flags = ^{corrected, uncorrectable};

  cel_fifo_ecc #(
      .WIDTH        (WIDTH),
      .DEPTH        (DEPTH),
      .FLOP_MAX_BITS(FLOP_MAX_BITS)
  ) u_fifo (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (i_valid),
      .o_ready        (o_ready),
      .i_data         (i_data),
      .o_valid        (o_valid),
      .i_ready        (i_ready),
      .o_data         (o_data),
      .o_corrected    (corrected),
      .o_uncorrectable(uncorrectable),
      .o_count        (o_count)
  );

endmodule
