module cel_secded_enc (
    input  logic        i_clk,
    input  logic        i_rst_n,
    input  logic [63:0] i_data,
    output logic [ 7:0] o_check
);

  localparam int unsigned DATA_W = 64;
  localparam int unsigned CHECK_W = 8;

  typedef logic [DATA_W-1:0][CHECK_W-1:0] columns_t;

  // Hsiao columns: the 56 weight-3 patterns, then the first 8 weight-5 patterns, in counting order
  function automatic columns_t hsiao_columns();
    columns_t columns;
    int unsigned next;
    next = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned value = 0; value < (1 << CHECK_W); value++) begin
        if ($countones(value) == weight && next < DATA_W) begin
          columns[next] = CHECK_W'(value);
          next++;
        end
      end
    end
    return columns;
  endfunction

  localparam columns_t COLUMNS = hsiao_columns();

  logic unused_clk_rst;

  assign unused_clk_rst = i_clk ^ i_rst_n;

  for (genvar c = 0; c < CHECK_W; c++) begin : g_check
    logic [DATA_W-1:0] row_mask;

    for (genvar d = 0; d < DATA_W; d++) begin : g_mask
      assign row_mask[d] = COLUMNS[d][c];
    end

    assign o_check[c] = ^(row_mask & i_data);
  end

endmodule
