module cel_t1_seed_gen #(
    parameter int unsigned GENERATORS = 32,
    parameter int unsigned SEED_W = 31,
    localparam int unsigned INDEX_W = $clog2(GENERATORS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic        i_start,
    input logic [31:0] i_base,
    input logic [ 7:0] i_rung,

    output logic                              o_done,
    output logic [GENERATORS-1:0][SEED_W-1:0] o_seeds
);

  localparam logic [31:0] MIX_K1 = 32'h85EB_CA6B;
  localparam logic [31:0] MIX_K2 = 32'hC2B2_AE35;
  localparam int unsigned HALF = 16;

  // A 32-bit product modulo 2^32 is split over two stages: the low half of the operand times
  // the full constant, and the high half times the low constant half, which only reaches the
  // upper 16 bits. Each stage then stays near one 16 x 32 multiply.
  function automatic logic [31:0] mul_low(input logic [HALF-1:0] x, input logic [31:0] k);
    logic [31:0] wide;
    wide = {16'd0, x};
    return wide * k;
  endfunction

  function automatic logic [HALF-1:0] mul_high(input logic [HALF-1:0] x, input logic [HALF-1:0] k);
    return x * k;
  endfunction

  logic                              run_r;
  logic                              run_nxt;
  logic [   INDEX_W-1:0]             feed_r;
  logic [   INDEX_W-1:0]             feed_nxt;
  logic [          31:0]             base_r;
  logic [          31:0]             base_nxt;
  logic                              done_r;
  logic                              done_nxt;

  logic                              s1_valid_r;
  logic [   INDEX_W-1:0]             s1_index_r;
  logic [          31:0]             s1_low_r;
  logic [      HALF-1:0]             s1_high_r;
  logic                              s2_valid_r;
  logic [   INDEX_W-1:0]             s2_index_r;
  logic [          31:0]             s2_mix_r;
  logic                              s3_valid_r;
  logic [   INDEX_W-1:0]             s3_index_r;
  logic [          31:0]             s3_low_r;
  logic [      HALF-1:0]             s3_high_r;
  logic [GENERATORS-1:0][SEED_W-1:0] seeds_r;

  logic [          31:0]             feed_value;
  logic [          31:0]             feed_mixed;
  logic [          31:0]             product1;
  logic [          31:0]             mix2;
  logic [          31:0]             product2;
  logic [    SEED_W-1:0]             mix3;
  logic [    SEED_W-1:0]             seed_value;

  // feed one generator index per cycle
  always_comb begin
    run_nxt  = run_r;
    feed_nxt = feed_r;
    base_nxt = base_r;
    done_nxt = done_r;
    if (i_start) begin
      run_nxt  = 1'b1;
      feed_nxt = '0;
      base_nxt = i_base ^ {i_rung, 24'd0};
      done_nxt = 1'b0;
    end else if (run_r) begin
      feed_nxt = feed_r + 1'b1;
      if (feed_r == INDEX_W'(GENERATORS - 1)) begin
        run_nxt = 1'b0;
      end
    end
    if (s3_valid_r && s3_index_r == INDEX_W'(GENERATORS - 1) && !i_start) begin
      done_nxt = 1'b1;
    end
  end

  // fmix32
  assign feed_value = base_r ^ 32'(feed_r);
  assign feed_mixed = feed_value ^ (feed_value >> 16);
  assign product1 = s1_low_r + {s1_high_r, 16'd0};
  assign mix2 = product1 ^ (product1 >> 13);
  assign product2 = s3_low_r + {s3_high_r, 16'd0};
  assign mix3 = SEED_W'(product2 ^ (product2 >> 16));
  assign seed_value = (mix3 == '0) ? SEED_W'(1) : mix3;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r      <= 1'b0;
      done_r     <= 1'b0;
      s1_valid_r <= 1'b0;
      s2_valid_r <= 1'b0;
      s3_valid_r <= 1'b0;
    end else begin
      run_r      <= run_nxt;
      done_r     <= done_nxt;
      s1_valid_r <= run_r && !i_start;
      s2_valid_r <= s1_valid_r && !i_start;
      s3_valid_r <= s2_valid_r && !i_start;
    end
  end

  always_ff @(posedge i_clk) begin
    feed_r     <= feed_nxt;
    base_r     <= base_nxt;
    s1_index_r <= feed_r;
    s1_low_r   <= mul_low(feed_mixed[HALF-1:0], MIX_K1);
    s1_high_r  <= mul_high(feed_mixed[31:HALF], MIX_K1[HALF-1:0]);
    s2_index_r <= s1_index_r;
    s2_mix_r   <= mix2;
    s3_index_r <= s2_index_r;
    s3_low_r   <= mul_low(s2_mix_r[HALF-1:0], MIX_K2);
    s3_high_r  <= mul_high(s2_mix_r[31:HALF], MIX_K2[HALF-1:0]);
    if (s3_valid_r) begin
      seeds_r[s3_index_r] <= seed_value;
    end
  end

  assign o_done  = done_r;
  assign o_seeds = seeds_r;

  a_seed_nonzero :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) s3_valid_r |-> seed_value != '0);

  a_done_after_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> !run_r);

endmodule
