module rr_arb_check #(
    parameter int unsigned N = 4,
    parameter int unsigned SEED = 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_saturate,
    output int   o_errors,
    output int   o_grants,
    output int   o_worst_wait
);

  logic        [N-1:0] request;
  logic                advance;
  logic        [N-1:0] grant;
  logic        [N-1:0] taken;
  int                  last;
  int                  waited  [N];
  int unsigned         rng;

  cel_fb_rr_arb #(
      .N(N)
  ) dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (request),
      .i_advance(advance),
      .o_grant  (grant)
  );

  // first requester after the last one granted, wrapping around
  function automatic logic [N-1:0] model(logic [N-1:0] req, int from);
    for (int k = 1; k <= N; k++) begin
      int candidate;
      candidate = (from + k) % N;
      if (req[candidate]) return N'(1) << candidate;
    end
    return '0;
  endfunction

  function automatic int random(int range);
    rng = rng * 1103515245 + 12345;
    return int'((rng >> 8) % range);
  endfunction

  initial begin
    rng = SEED;
    request = '0;
    taken = '0;
    advance = 1'b1;
    last = N - 1;
    o_errors = 0;
    o_grants = 0;
    o_worst_wait = 0;
    for (int r = 0; r < N; r++) waited[r] = 0;
  end

  // a raised request stays up until it is granted, as the frame buffer's requesters do
  always @(negedge i_clk) begin
    if (!i_rst_n) begin
      request = '0;
      taken = '0;
      last = N - 1;
    end else begin
      request = request & ~taken;
      taken   = '0;
      for (int r = 0; r < N; r++) begin
        if (i_saturate || (!request[r] && random(100) < 40)) request[r] = 1'b1;
      end
      advance = i_saturate || (random(100) < 85);
      #1;
      if (grant !== model(request, last)) begin
        if (o_errors < 5)
          $display("rr_arb N=%0d: grant %b, expected %b", N, grant, model(request, last));
        o_errors++;
      end
      // a wait is a grant that went to someone else
      for (int r = 0; r < N; r++) begin
        if (!request[r] || grant[r] && advance) begin
          waited[r] = 0;
        end else if (advance) begin
          waited[r]++;
          if (waited[r] > o_worst_wait) o_worst_wait = waited[r];
        end
      end
      if (advance && grant != '0) begin
        o_grants++;
        for (int r = 0; r < N; r++) if (grant[r]) last = r;
        taken = grant;
      end
    end
  end

endmodule

module tb_fb_rr_arb;

  localparam int NUM_CHECKS = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic saturate = 1'b0;
  int errors[NUM_CHECKS];
  int grants[NUM_CHECKS];
  int worst[NUM_CHECKS];
  int size[NUM_CHECKS] = '{13, 8, 4};

  always #5 clk = ~clk;

  rr_arb_check #(
      .N   (13),
      .SEED(3)
  ) u_13 (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_saturate  (saturate),
      .o_errors    (errors[0]),
      .o_grants    (grants[0]),
      .o_worst_wait(worst[0])
  );

  rr_arb_check #(
      .N   (8),
      .SEED(5)
  ) u_8 (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_saturate  (saturate),
      .o_errors    (errors[1]),
      .o_grants    (grants[1]),
      .o_worst_wait(worst[1])
  );

  rr_arb_check #(
      .N   (4),
      .SEED(7)
  ) u_4 (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_saturate  (saturate),
      .o_errors    (errors[2]),
      .o_grants    (grants[2]),
      .o_worst_wait(worst[2])
  );

  initial begin
    int failed;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (3000) @(negedge clk);
    saturate = 1'b1;
    repeat (1000) @(negedge clk);
    failed = 0;
    for (int i = 0; i < NUM_CHECKS; i++) begin
      $display("rr_arb N=%0d: %0d grants, worst wait %0d grants, %0d errors", size[i], grants[i],
               worst[i], errors[i]);
      if (errors[i] != 0 || grants[i] < 3000) failed++;
    end
    // no requester sees more than N - 1 grants go elsewhere, and saturation reaches that
    for (int i = 0; i < NUM_CHECKS; i++) begin
      if (worst[i] != size[i] - 1) begin
        $display("rr_arb N=%0d: worst wait %0d, bound %0d", size[i], worst[i], size[i] - 1);
        failed++;
      end
    end
    if (failed != 0) begin
      $display("FAIL: fb_rr_arb: %0d checks failed", failed);
      $fatal(1);
    end
    $display("PASS: fb_rr_arb");
    $finish;
  end

endmodule
