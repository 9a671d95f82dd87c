module qc_accum_check
  import cel_pkg::*;
#(
    parameter int unsigned ZL = 256,
    parameter int unsigned STAGES = 2,
    parameter int unsigned SEED = 1,
    parameter int unsigned FRAMES = 30
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_start,
    output logic o_done,
    output int   o_errors
);

  localparam int unsigned ROWS = MB_MAX;

  logic                             clear;
  logic                             valid;
  logic          [  ZL-1:0]         data;
  cel_col_word_t                    col;
  logic          [ROWS-1:0][ZL-1:0] rows;
  logic                             busy;
  logic          [  ZL-1:0]         model [ROWS];
  int unsigned                      rng;

  cel_qc_accum #(
      .Z           (ZL),
      .MB_MAX      (ROWS),
      .WEIGHT      (COL_WEIGHT_MAX),
      .SHIFT_STAGES(STAGES)
  ) dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(clear),
      .i_valid(valid),
      .i_data (data),
      .i_col  (col),
      .o_rows (rows),
      .o_busy (busy)
  );

  function automatic int unsigned next_rand(ref int unsigned s);
    s ^= s << 13;
    s ^= s >> 17;
    s ^= s << 5;
    return s;
  endfunction

  // P^s u: lane r takes u[(r + s) mod Z]
  function automatic logic [ZL-1:0] rotate(logic [ZL-1:0] u, int unsigned s);
    logic [2*ZL-1:0] twice;
    twice = {u, u} >> s;
    return twice[ZL-1:0];
  endfunction

  task automatic compare(string what);
    for (int unsigned i = 0; i < ROWS; i++) begin
      if (rows[i] !== model[i]) begin
        if (o_errors < 5) $display("qc_accum Z%0d S%0d %s: row %0d differs", ZL, STAGES, what, i);
        o_errors++;
      end
    end
  endtask

  initial begin
    rng = SEED;
    o_errors = 0;
    o_done = 1'b0;
    clear = 1'b0;
    valid = 1'b0;
    data = '0;
    col = '0;
    wait (i_start);
    @(negedge i_clk);
    clear = 1'b1;
    @(negedge i_clk);
    clear = 1'b0;
    for (int unsigned i = 0; i < ROWS; i++) model[i] = '0;
    compare("after clear");

    for (int f = 0; f < FRAMES; f++) begin
      int unsigned columns;
      columns = 1 + next_rand(rng) % 40;
      for (int unsigned c = 0; c < columns; c++) begin
        bit used[ROWS];
        foreach (used[i]) used[i] = 1'b0;
        for (int w = 0; w < ZL; w += 32) data[w+:32] = next_rand(rng);
        col = '0;
        for (int unsigned k = 0; k < COL_WEIGHT_MAX; k++) begin
          int unsigned row;
          row = next_rand(rng) % ROWS;
          // distinct rows, and some slots left empty
          if (!used[row] && next_rand(rng) % 5 != 0) begin
            used[row] = 1'b1;
            col[k].valid = 1'b1;
            col[k].row = ROW_W'(row);
            col[k].shift = SHIFT_W'(next_rand(rng));
            model[row] ^= rotate(data, int'(col[k].shift) % ZL);
          end else begin
            // fields of an empty slot are ignored
            col[k].row   = ROW_W'(next_rand(rng));
            col[k].shift = SHIFT_W'(next_rand(rng));
          end
        end
        valid = 1'b1;
        @(negedge i_clk);
        valid = 1'b0;
        col   = '0;
        data  = '0;
        while (next_rand(rng) % 3 == 0) @(negedge i_clk);
      end
      // rows are final once the pipeline is empty
      while (busy) @(negedge i_clk);
      compare("frame");
      if (f % 2 == 0) begin
        clear = 1'b1;
        @(negedge i_clk);
        clear = 1'b0;
        for (int unsigned i = 0; i < ROWS; i++) model[i] = '0;
        compare("clear");
      end
    end
    o_done = 1'b1;
  end

endmodule

module tb_qc_accum;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic start = 1'b0;
  logic [2:0] done;
  int errors[3];

  always #5 i_clk = ~i_clk;

  qc_accum_check #(
      .ZL(256),
      .STAGES(2),
      .SEED(3)
  ) u_z256_s2 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(start),
      .o_done(done[0]),
      .o_errors(errors[0])
  );
  qc_accum_check #(
      .ZL(256),
      .STAGES(0),
      .SEED(5)
  ) u_z256_s0 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(start),
      .o_done(done[1]),
      .o_errors(errors[1])
  );
  qc_accum_check #(
      .ZL(128),
      .STAGES(3),
      .SEED(11)
  ) u_z128_s3 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(start),
      .o_done(done[2]),
      .o_errors(errors[2])
  );

  initial begin
    int total;
    repeat (3) @(posedge i_clk);
    i_rst_n = 1'b1;
    start   = 1'b1;
    fork
      wait (&done);
      begin
        repeat (100000) @(posedge i_clk);
        $display("FAIL: qc_accum: timeout");
        $fatal(1);
      end
    join_any
    total = 0;
    foreach (errors[i]) total += errors[i];
    if (total != 0) begin
      $display("FAIL: qc_accum: %0d row mismatches", total);
      $fatal(1);
    end
    $display("PASS: qc_accum");
    $finish;
  end

endmodule
