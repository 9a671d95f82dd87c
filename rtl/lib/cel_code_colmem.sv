module cel_code_colmem
  import cel_pkg::*;
#(
    parameter int unsigned RD_LATENCY = 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_bcast_valid,
    input  cel_bcast_t                     i_bcast,
    output logic                           o_bcast_ack,
    input  logic                           i_rd_valid,
    input  logic           [   CODE_W-1:0] i_rd_code,
    input  logic           [    COL_W-1:0] i_rd_col,
    output cel_col_word_t                  o_rd_word,
    output cel_code_dims_t [NUM_CODES-1:0] o_dims
);

  logic                 unused_rd_error;
  logic                 unused_rd_failed;
  logic                 unused_rd_corrected;
  logic [NUM_CODES-1:0] unused_bad;

  // A reader without an error input still gets single-bit correction. Its uncorrectable words
  // are not flagged.
  cel_code_colmem_ecc #(
      .RD_LATENCY(RD_LATENCY)
  ) u_copy (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bcast_valid (i_bcast_valid),
      .i_bcast       (i_bcast),
      .o_bcast_ack   (o_bcast_ack),
      .i_rd_valid    (i_rd_valid),
      .i_rd_code     (i_rd_code),
      .i_rd_col      (i_rd_col),
      .o_rd_word     (o_rd_word),
      .o_rd_error    (unused_rd_error),
      .o_rd_failed   (unused_rd_failed),
      .o_rd_corrected(unused_rd_corrected),
      .o_bad         (unused_bad),
      .o_dims        (o_dims)
  );

endmodule
