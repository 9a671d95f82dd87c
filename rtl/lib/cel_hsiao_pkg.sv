package cel_hsiao_pkg;

  localparam int unsigned SECDED_DATA_W = 64;
  localparam int unsigned SECDED_CHECK_W = 8;

  typedef logic [SECDED_DATA_W-1:0][SECDED_CHECK_W-1:0] hsiao_columns_t;

  // the 56 weight-3 patterns, then the first 8 weight-5 patterns, in counting order
  function automatic hsiao_columns_t hsiao_columns();
    hsiao_columns_t columns;
    int unsigned next;
    columns = '0;
    next = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int unsigned value = 0; value < (1 << SECDED_CHECK_W); value++) begin
        if ($countones(value) == weight && next < SECDED_DATA_W) begin
          columns[next] = SECDED_CHECK_W'(value);
          next++;
        end
      end
    end
    return columns;
  endfunction

  localparam hsiao_columns_t HSIAO_COLUMNS = hsiao_columns();

endpackage
