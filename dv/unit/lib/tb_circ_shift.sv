module circ_shift_check #(
    parameter int unsigned LANES = 8,
    parameter int unsigned LANE_W = 1,
    parameter int unsigned STAGES = 0,
    parameter bit INVERSE = 1'b0,
    parameter int unsigned SEED = 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_run,
    output int   o_errors,
    output int   o_checked
);

  localparam int unsigned SHIFT_W = $clog2(LANES);
  localparam int unsigned DATA_W = LANES * LANE_W;

  typedef struct {
    logic [DATA_W-1:0] data;
    int cycle;
  } expect_t;

  logic                  in_valid;
  logic    [SHIFT_W-1:0] in_shift;
  logic    [ DATA_W-1:0] in_data;
  logic                  out_valid;
  logic    [ DATA_W-1:0] out_data;
  expect_t               pending   [$];
  int                    cycle;

  cel_circ_shift #(
      .LANES  (LANES),
      .LANE_W (LANE_W),
      .STAGES (STAGES),
      .INVERSE(INVERSE)
  ) dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(in_valid),
      .i_shift(in_shift),
      .i_data (in_data),
      .o_valid(out_valid),
      .o_data (out_data)
  );

  function automatic logic [DATA_W-1:0] model(logic [DATA_W-1:0] x, int unsigned s);
    logic [DATA_W-1:0] y;
    for (int unsigned r = 0; r < LANES; r++) begin
      int unsigned src;
      src = INVERSE ? (r + LANES - s) % LANES : (r + s) % LANES;
      y[r*LANE_W+:LANE_W] = x[src*LANE_W+:LANE_W];
    end
    return y;
  endfunction

  int unsigned rng;

  function automatic int unsigned next_rand(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  initial begin
    rng = SEED;
    o_errors = 0;
    o_checked = 0;
    cycle = 0;
    in_valid = 1'b0;
    in_shift = '0;
    in_data = '0;
  end

  // drive on the falling edge, check on the rising edge
  always @(negedge i_clk) begin
    if (i_run) begin
      in_valid <= (next_rand(rng) % 4) != 0;
      in_shift <= SHIFT_W'(next_rand(rng));
      for (int unsigned b = 0; b < DATA_W; b += 32) begin
        logic [31:0] word;
        word = next_rand(rng);
        for (int unsigned i = 0; i < 32 && b + i < DATA_W; i++) begin
          in_data[b+i] <= word[i];
        end
      end
    end else begin
      in_valid <= 1'b0;
    end
  end

  always @(posedge i_clk) begin
    cycle++;
    if (i_rst_n) begin
      if (in_valid) begin
        pending.push_back('{model(in_data, int'(in_shift)), cycle});
      end
      if (out_valid) begin
        if (pending.size() == 0) begin
          $display("circ_shift L%0d W%0d S%0d I%0d: output without input", LANES, LANE_W, STAGES,
                   INVERSE);
          o_errors++;
        end else begin
          expect_t e;
          e = pending.pop_front();
          o_checked++;
          if (e.data !== out_data || cycle - e.cycle != int'(STAGES)) begin
            if (o_errors < 5) begin
              $display("circ_shift L%0d W%0d S%0d I%0d: mismatch latency %0d", LANES, LANE_W,
                       STAGES, INVERSE, cycle - e.cycle);
            end
            o_errors++;
          end
        end
      end
    end
  end

endmodule

module tb_circ_shift;

  localparam int unsigned NUM_CHECKS = 24;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic run = 1'b0;
  int errors[NUM_CHECKS];
  int checked[NUM_CHECKS];

  always #5 i_clk = ~i_clk;

  for (genvar s = 0; s < 4; s++) begin : g_stage
    for (genvar inv = 0; inv < 2; inv++) begin : g_dir
      circ_shift_check #(
          .LANES  (256),
          .LANE_W (1),
          .STAGES (s),
          .INVERSE(inv),
          .SEED   (11 + 8 * s + inv)
      ) u_z256 (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_run    (run),
          .o_errors (errors[s*6+inv*3]),
          .o_checked(checked[s*6+inv*3])
      );
      circ_shift_check #(
          .LANES  (16),
          .LANE_W (5),
          .STAGES (s),
          .INVERSE(inv),
          .SEED   (101 + 8 * s + inv)
      ) u_z16 (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_run    (run),
          .o_errors (errors[s*6+inv*3+1]),
          .o_checked(checked[s*6+inv*3+1])
      );
      circ_shift_check #(
          .LANES  (2),
          .LANE_W (3),
          .STAGES (s),
          .INVERSE(inv),
          .SEED   (201 + 8 * s + inv)
      ) u_z2 (
          .i_clk    (i_clk),
          .i_rst_n  (i_rst_n),
          .i_run    (run),
          .o_errors (errors[s*6+inv*3+2]),
          .o_checked(checked[s*6+inv*3+2])
      );
    end
  end

  initial begin
    int total_errors;
    repeat (3) @(posedge i_clk);
    i_rst_n = 1'b1;
    run = 1'b1;
    repeat (2000) @(posedge i_clk);
    run = 1'b0;
    repeat (6) @(posedge i_clk);
    total_errors = 0;
    for (int i = 0; i < NUM_CHECKS; i++) begin
      total_errors += errors[i];
      if (errors[i] != 0) $display("check %0d: %0d errors", i, errors[i]);
      if (checked[i] < 1000) begin
        $display("FAIL: circ_shift: check %0d saw only %0d outputs", i, checked[i]);
        $fatal(1);
      end
    end
    if (total_errors != 0) begin
      $display("FAIL: circ_shift: %0d mismatches", total_errors);
      $fatal(1);
    end
    $display("PASS: circ_shift");
    $finish;
  end

endmodule
