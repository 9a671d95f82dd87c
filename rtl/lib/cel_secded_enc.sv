module cel_secded_enc
  import cel_hsiao_pkg::*;
(
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [63:0] i_data,
    output logic [ 7:0] o_check
);

  localparam int unsigned DATA_W = SECDED_DATA_W;
  localparam int unsigned CHECK_W = SECDED_CHECK_W;

  logic unused_clk_rst;

  assign unused_clk_rst = i_clk ^ i_rst_n;

  for (genvar c = 0; c < CHECK_W; c++) begin : g_check
    logic [DATA_W-1:0] row_mask;

    for (genvar d = 0; d < DATA_W; d++) begin : g_mask
      assign row_mask[d] = HSIAO_COLUMNS[d][c];
    end

    assign o_check[c] = ^(row_mask & i_data);
  end

endmodule
