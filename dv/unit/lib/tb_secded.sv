module tb_secded;

  logic               i_clk = 1'b0;
  logic               i_rst_n = 1'b0;
  logic        [63:0] data;
  logic        [ 7:0] check;
  logic        [63:0] rx_data;
  logic        [ 7:0] rx_check;
  logic               valid;
  logic               comb_valid;
  logic        [63:0] comb_data;
  logic               comb_single;
  logic               comb_double;
  logic               reg_valid;
  logic        [63:0] reg_data;
  logic               reg_single;
  logic               reg_double;
  int unsigned        rng = 32'h5EC0_DED5;
  int                 errors = 0;
  int                 singles = 0;
  int                 doubles = 0;

  always #5 i_clk = ~i_clk;

  function automatic int unsigned next_rand(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  cel_secded_enc u_enc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_data (data),
      .o_check(check)
  );

  cel_secded_dec #(
      .OUT_REG(1'b0)
  ) u_dec_comb (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid),
      .i_data  (rx_data),
      .i_check (rx_check),
      .o_valid (comb_valid),
      .o_data  (comb_data),
      .o_single(comb_single),
      .o_double(comb_double)
  );

  cel_secded_dec #(
      .OUT_REG(1'b1)
  ) u_dec_reg (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_valid (valid),
      .i_data  (rx_data),
      .i_check (rx_check),
      .o_valid (reg_valid),
      .o_data  (reg_data),
      .o_single(reg_single),
      .o_double(reg_double)
  );

  // Hsiao code built here on its own: every data column odd weight (3 or 5) and distinct, check
  // bits on the unit columns
  logic [7:0] columns[64];

  function automatic logic [7:0] model_check(logic [63:0] d);
    logic [7:0] c;
    c = '0;
    for (int i = 0; i < 64; i++) if (d[i]) c ^= columns[i];
    return c;
  endfunction

  task automatic check_word(logic [63:0] d, logic [71:0] flips, int kind);
    logic [71:0] word;
    data = d;
    #1;
    if (check !== model_check(d)) begin
      if (errors < 5) $display("encoder check bits %h expected %h", check, model_check(d));
      errors++;
    end
    word = {check, d} ^ flips;
    rx_data = word[63:0];
    rx_check = word[71:64];
    valid = 1'b1;
    #1;
    // kind 0 clean, 1 single, 2 double
    if (kind < 2 && comb_data !== d) begin
      if (errors < 5) $display("data not corrected, flips %h", flips);
      errors++;
    end
    if (kind == 2 && comb_data !== rx_data && $countones(flips[63:0]) != 0) begin
      // a double error may leave the data as received, never anything else
      if (errors < 5) $display("double error changed the data, flips %h", flips);
      errors++;
    end
    if (comb_single !== (kind == 1) || comb_double !== (kind == 2)) begin
      if (errors < 5)
        $display("flags %b%b for kind %0d, flips %h", comb_single, comb_double, kind, flips);
      errors++;
    end
    @(posedge i_clk);
    #1;
    if (reg_valid !== 1'b1 || reg_single !== (kind == 1) || reg_double !== (kind == 2) ||
        (kind < 2 && reg_data !== d)) begin
      if (errors < 5) $display("registered decoder differs, flips %h", flips);
      errors++;
    end
    singles += (kind == 1);
    doubles += (kind == 2);
  endtask

  initial begin
    int n;
    n = 0;
    for (int weight = 3; weight <= 5; weight += 2) begin
      for (int v = 0; v < 256; v++) begin
        if ($countones(v) == weight && n < 64) begin
          columns[n] = 8'(v);
          n++;
        end
      end
    end

    valid = 1'b0;
    data = '0;
    rx_data = '0;
    rx_check = '0;
    repeat (3) @(posedge i_clk);
    i_rst_n = 1'b1;
    @(negedge i_clk);

    for (int w = 0; w < 200; w++) begin
      logic [63:0] d;
      d = {next_rand(rng), next_rand(rng)};
      if (w == 0) d = '0;
      if (w == 1) d = '1;
      check_word(d, '0, 0);
      // every single-bit error
      for (int b = 0; b < 72; b++) begin
        check_word(d, 72'(1) << b, 1);
      end
      // random double errors
      for (int k = 0; k < 40; k++) begin
        int unsigned b0;
        int unsigned b1;
        b0 = next_rand(rng) % 72;
        b1 = (b0 + 1 + next_rand(rng) % 71) % 72;
        check_word(d, (72'(1) << b0) | (72'(1) << b1), 2);
      end
    end

    if (errors != 0) begin
      $display("FAIL: secded: %0d errors", errors);
      $fatal(1);
    end
    if (singles != 200 * 72 || doubles != 200 * 40) begin
      $display("FAIL: secded: only %0d singles, %0d doubles checked", singles, doubles);
      $fatal(1);
    end
    $display("PASS: secded");
    $finish;
  end

endmodule
