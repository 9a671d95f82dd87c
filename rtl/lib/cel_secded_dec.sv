module cel_secded_dec
  import cel_hsiao_pkg::*;
#(
    parameter bit OUT_REG = 1'b0
) (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic        i_valid,
    input  logic [63:0] i_data,
    input  logic [ 7:0] i_check,
    output logic        o_valid,
    output logic [63:0] o_data,
    output logic        o_single,
    output logic        o_double
);

  localparam int unsigned DATA_W = SECDED_DATA_W;
  localparam int unsigned CHECK_W = SECDED_CHECK_W;

  logic [CHECK_W-1:0] check_calc;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] flip;
  logic               syndrome_odd;
  logic               any_flip;
  logic [ DATA_W-1:0] data_fixed;
  logic               single;
  logic               double;

  cel_secded_enc u_enc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (i_data),
      .o_check(check_calc)
  );

  assign syndrome = check_calc ^ i_check;
  assign syndrome_odd = ^syndrome;

  for (genvar d = 0; d < DATA_W; d++) begin : g_flip
    assign flip[d] = (syndrome == HSIAO_COLUMNS[d]);
  end

  assign any_flip = |flip;
  assign data_fixed = i_data ^ flip;

  // a single check-bit error has a weight-1 syndrome and leaves the data alone
  assign single = syndrome_odd && (any_flip || ($countones(syndrome) == 1));
  assign double = (syndrome != '0) && !single;

  if (OUT_REG) begin : g_reg
    logic              valid_r;
    logic [DATA_W-1:0] data_r;
    logic              single_r;
    logic              double_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        valid_r  <= 1'b0;
        single_r <= 1'b0;
        double_r <= 1'b0;
      end else begin
        valid_r  <= i_valid;
        single_r <= i_valid && single;
        double_r <= i_valid && double;
      end
    end

    always_ff @(posedge i_clk) begin
      data_r <= data_fixed;
    end

    assign o_valid  = valid_r;
    assign o_data   = data_r;
    assign o_single = single_r;
    assign o_double = double_r;
  end else begin : g_comb
    assign o_valid  = i_valid;
    assign o_data   = data_fixed;
    assign o_single = i_valid && single;
    assign o_double = i_valid && double;
  end

  a_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_single && o_double));

endmodule
