module lfsr_check #(
    parameter int unsigned STEP = 1,
    parameter int unsigned SEED = 1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_run,
    output int   o_errors,
    output int   o_checked
);

  logic                   load;
  logic        [    31:0] seed;
  logic                   advance;
  logic        [STEP-1:0] bits;
  logic        [    31:0] state;
  logic        [    31:0] model_state;
  int unsigned            rng;

  cel_lfsr #(
      .WIDTH(32),
      .TAPS (32'h8020_0003),
      .STEP (STEP)
  ) dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_load   (load),
      .i_seed   (seed),
      .i_advance(advance),
      .o_bits   (bits),
      .o_state  (state)
  );

  function automatic int unsigned next_rand(ref int unsigned s);
    s ^= s << 13;
    s ^= s >> 17;
    s ^= s << 5;
    return s;
  endfunction

  // one step of x^32 + x^22 + x^2 + x + 1: output s[31], shift in s31 ^ s21 ^ s1 ^ s0
  function automatic logic [31:0] model_step(logic [31:0] s);
    return {s[30:0], s[31] ^ s[21] ^ s[1] ^ s[0]};
  endfunction

  initial begin
    rng = SEED;
    o_errors = 0;
    o_checked = 0;
    load = 1'b0;
    advance = 1'b0;
    seed = '0;
  end

  always @(negedge i_clk) begin
    load <= i_run && (next_rand(rng) % 16 == 0);
    advance <= i_run && (next_rand(rng) % 3 != 0);
    seed <= next_rand(rng);
  end

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_state <= 32'd1;
    end else begin
      logic [31:0] s;
      s = model_state;
      if (state !== model_state) begin
        if (o_errors < 5) $display("lfsr step %0d: state %h expected %h", STEP, state, s);
        o_errors++;
      end
      for (int unsigned n = 0; n < STEP; n++) begin
        if (bits[n] !== s[31]) begin
          if (o_errors < 5) $display("lfsr step %0d: bit %0d wrong", STEP, n);
          o_errors++;
        end
        s = model_step(s);
      end
      o_checked++;
      if (load) begin
        model_state <= seed;
      end else if (advance) begin
        model_state <= s;
      end
    end
  end

endmodule

module tb_lfsr
  import cel_pkg::*;
;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic run = 1'b0;
  int errors[4];
  int checked[4];
  int scramble_errors = 0;

  always #5 i_clk = ~i_clk;

  lfsr_check #(
      .STEP(1),
      .SEED(17)
  ) u_step1 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_run    (run),
      .o_errors (errors[0]),
      .o_checked(checked[0])
  );

  lfsr_check #(
      .STEP(7),
      .SEED(19)
  ) u_step7 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_run    (run),
      .o_errors (errors[1]),
      .o_checked(checked[1])
  );

  lfsr_check #(
      .STEP(64),
      .SEED(23)
  ) u_step64 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_run    (run),
      .o_errors (errors[2]),
      .o_checked(checked[2])
  );

  lfsr_check #(
      .STEP(256),
      .SEED(29)
  ) u_step256 (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_run    (run),
      .o_errors (errors[3]),
      .o_checked(checked[3])
  );

  // scrambler
  localparam int unsigned SCR_STEP = 64;

  logic                     load;
  logic      [   DIE_W-1:0] die;
  cel_page_t                page;
  logic                     scr_valid;
  logic      [SCR_STEP-1:0] scr_in;
  logic      [SCR_STEP-1:0] scr_out;

  cel_scrambler #(
      .STEP(SCR_STEP)
  ) u_scrambler (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (load),
      .i_die  (die),
      .i_page (page),
      .i_valid(scr_valid),
      .i_data (scr_in),
      .o_data (scr_out)
  );

  function automatic logic [31:0] seed_of(int unsigned d, logic [31:0] p);
    logic [31:0] s;
    s = p ^ 32'(d * 32'h9E37_79B9);
    return (s == 0) ? 32'd1 : s;
  endfunction

  // keystream from the definition, one bit per step
  function automatic logic [SCR_STEP-1:0] keystream(ref logic [31:0] s);
    logic [SCR_STEP-1:0] k;
    for (int n = 0; n < SCR_STEP; n++) begin
      k[n] = s[31];
      s = {s[30:0], s[31] ^ s[21] ^ s[1] ^ s[0]};
    end
    return k;
  endfunction

  task automatic scramble_frame(int unsigned d, logic [31:0] p, int beats,
                                logic [SCR_STEP-1:0] first_expected, bit check_first);
    logic [31:0] s;
    int unsigned rng;
    rng = p ^ 32'h1234_5678 ^ d;
    s   = seed_of(d, p);
    @(negedge i_clk);
    load = 1'b1;
    die  = DIE_W'(d);
    page = cel_page_t'(p);
    @(negedge i_clk);
    load = 1'b0;
    for (int b = 0; b < beats; b++) begin
      logic [SCR_STEP-1:0] k;
      rng = rng * 1664525 + 1013904223;
      scr_in = (check_first && b == 0) ? '0 : {rng, rng ^ 32'hA5A5_5A5A};
      scr_valid = 1'b1;
      #1;
      k = keystream(s);
      if (b == 0 && check_first && (k != first_expected || scr_out !== first_expected)) begin
        $display("scrambler example die %0d page %h: %h", d, p, scr_out);
        scramble_errors++;
      end
      if (scr_out !== (scr_in ^ k)) begin
        if (scramble_errors < 5) $display("scrambler die %0d page %h beat %0d", d, p, b);
        scramble_errors++;
      end
      @(negedge i_clk);
      // a stalled beat does not advance
      scr_valid = 1'b0;
      if (rng[3]) @(negedge i_clk);
    end
  endtask

  initial begin
    int total;
    load = 1'b0;
    die = '0;
    page = '0;
    scr_valid = 1'b0;
    scr_in = '0;
    repeat (3) @(posedge i_clk);
    i_rst_n = 1'b1;
    run = 1'b1;

    // examples of the codec chapter, with zero data the output is the key stream
    scramble_frame(3, 32'h1845_0123, 1, 64'h85E6_2E26_1036_C743, 1'b1);
    scramble_frame(0, 32'h0000_0000, 1, 64'hC516_DB6D_8000_0000, 1'b1);
    for (int f = 0; f < 40; f++) begin
      scramble_frame(f % 8, 32'h9E00_0000 * f + 32'h0001_0F01 * f, 20, '0, 1'b0);
    end

    repeat (500) @(posedge i_clk);
    run   = 1'b0;
    total = scramble_errors;
    for (int i = 0; i < 4; i++) begin
      total += errors[i];
      if (checked[i] < 1000) begin
        $display("FAIL: lfsr: too few checks");
        $fatal(1);
      end
    end
    if (total != 0) begin
      $display("FAIL: lfsr: %0d errors", total);
      $fatal(1);
    end
    $display("PASS: lfsr");
    $finish;
  end

endmodule
