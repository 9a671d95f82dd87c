module cel_lib_secded_word_proof
  import cel_hsiao_pkg::*;
#(
    parameter  int unsigned WIDTH    = 64,
    localparam int unsigned GROUPS   = (WIDTH + SECDED_DATA_W - 1) / SECDED_DATA_W,
    localparam int unsigned CHECK_W  = GROUPS * SECDED_CHECK_W,
    localparam int unsigned STORED_W = WIDTH + CHECK_W,
    localparam int unsigned POS_W    = $clog2(STORED_W)
) (
    input logic             i_clk,
    input logic [WIDTH-1:0] i_data,
    input logic [POS_W-1:0] i_first,
    input logic [POS_W-1:0] i_second,
    input logic             i_two
);

  logic [STORED_W-1:0] flips;
  logic [ CHECK_W-1:0] check;
  logic [   WIDTH-1:0] rdata;
  logic                corrected;
  logic                uncorrectable;
  int unsigned         weight;
  logic                same_group;

  // a position past the stored word places no flip, and equal positions place one
  assign flips = (STORED_W'(1) << i_first) | (i_two ? (STORED_W'(1) << i_second) : '0);
  assign weight = $countones(flips);

  // data bit i is in group i / 64, check bit j in group j / 8
  function automatic int unsigned group_of(logic [POS_W-1:0] position);
    if (32'(position) < WIDTH) begin
      return 32'(position) >> $clog2(SECDED_DATA_W);
    end
    return (32'(position) - WIDTH) >> $clog2(SECDED_CHECK_W);
  endfunction

  assign same_group = (group_of(i_first) == group_of(i_second));

  cel_secded_word #(
      .WIDTH  (WIDTH),
      .OUT_REG(1'b0)
  ) u_word (
      .i_clk          (i_clk),
      .i_rst_n        (1'b1),
      .i_wdata        (i_data),
      .o_wcheck       (check),
      .i_rvalid       (1'b1),
      .i_rdata        (i_data ^ flips[WIDTH-1:0]),
      .i_rcheck       (check ^ flips[STORED_W-1:WIDTH]),
      .o_rdata        (rdata),
      .o_corrected    (corrected),
      .o_uncorrectable(uncorrectable)
  );

  always_comb begin
    // clean word
    if (weight == 0) begin
      assert (rdata == i_data && !corrected && !uncorrectable);
    end

    // every single flip corrected
    if (weight == 1) begin
      assert (rdata == i_data && corrected && !uncorrectable);
    end

    // a double flip in one group is flagged, one in two groups is corrected
    if (weight == 2 && same_group) begin
      assert (uncorrectable && !corrected);
    end
    if (weight == 2 && !same_group) begin
      assert (rdata == i_data && corrected && !uncorrectable);
    end

    // never a wrong word without a flag, never a flip unflagged
    if (weight != 0) begin
      assert (corrected || uncorrectable);
      assert (rdata == i_data || uncorrectable);
    end
  end

endmodule
