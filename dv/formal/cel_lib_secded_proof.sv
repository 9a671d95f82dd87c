module cel_lib_secded_proof
  import cel_hsiao_pkg::*;
#(
    localparam int unsigned CODE_W = SECDED_DATA_W + SECDED_CHECK_W,
    localparam int unsigned POS_W  = $clog2(CODE_W)
) (
    input logic                     i_clk,
    input logic [SECDED_DATA_W-1:0] i_data,
    input logic [        POS_W-1:0] i_first,
    input logic [        POS_W-1:0] i_second,
    input logic                     i_two
);

  logic [       CODE_W-1:0] flips;
  logic [SECDED_CHECK_W-1:0] check;
  logic [ SECDED_DATA_W-1:0] rdata;
  logic                      rvalid;
  logic                      single;
  logic                      double;
  int unsigned               weight;

  // a position past the codeword places no flip, and equal positions place one
  assign flips = (CODE_W'(1) << i_first) | (i_two ? (CODE_W'(1) << i_second) : '0);
  assign weight = $countones(flips);

  cel_secded_enc u_enc (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_data (i_data),
      .o_check(check)
  );

  cel_secded_dec #(
      .OUT_REG(1'b0)
  ) u_dec (
      .i_clk   (i_clk),
      .i_rst_n (1'b1),
      .i_valid (1'b1),
      .i_data  (i_data ^ flips[SECDED_DATA_W-1:0]),
      .i_check (check ^ flips[CODE_W-1:SECDED_DATA_W]),
      .o_valid (rvalid),
      .o_data  (rdata),
      .o_single(single),
      .o_double(double)
  );

  always_comb begin
    assert (rvalid);

    // clean word
    if (weight == 0) begin
      assert (rdata == i_data && !single && !double);
    end

    // every single flip corrected
    if (weight == 1) begin
      assert (rdata == i_data && single && !double);
    end

    // every double flip flagged
    if (weight == 2) begin
      assert (double && !single);
    end

    // never a wrong word without a flag, never a flip unflagged
    if (weight != 0) begin
      assert (single || double);
      assert (rdata == i_data || double);
    end
  end

endmodule
