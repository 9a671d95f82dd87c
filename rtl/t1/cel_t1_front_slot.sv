module cel_t1_front_slot
  import cel_pkg::*;
#(
    localparam int unsigned KMAX = 4,
    localparam int unsigned S_W = 6,
    localparam int unsigned PARAM_W = S_W + 1,
    localparam int unsigned ROWS = KMAX / 2 + 1,
    localparam int unsigned EDGE_W = S_W + KMAX,
    localparam int unsigned TOTAL_W = Z * KMAX
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [2:0] i_k,
    input logic [1:0] i_beta,
    input logic [KMAX-1:0] i_kmask,
    input logic [ROWS-1:0] i_relax,
    input logic [ROWS-1:0][PARAM_W-1:0] i_add,
    input logic [ROWS-1:0][PARAM_W-1:0] i_upper,
    input logic [ROWS-1:0][PARAM_W-1:0] i_lower,

    // stage 1: gather shift
    input logic               i_valid1,
    input logic [    Z_W-1:0] i_shift1,
    input logic [TOTAL_W-1:0] i_total1,

    // stage 2: message value and relaxation
    input logic                i_pass0_2,
    input logic [Z*EDGE_W-1:0] i_edge_rdata,

    // stage 3: transfer function
    input logic i_pass0_3,

    // stage 3 output, valid in stage 4
    output logic [  Z*S_W-1:0] o_state4,
    output logic [TOTAL_W-1:0] o_msg4
);

  localparam int unsigned ROW_SEL_W = 2;

  logic        [    TOTAL_W-1:0] gathered;
  logic                          unused_gather_valid;

  logic        [      Z*S_W-1:0] pre_nxt;
  logic        [      Z*S_W-1:0] pre_r;
  logic        [Z*ROW_SEL_W-1:0] row_nxt;
  logic        [Z*ROW_SEL_W-1:0] row_r;
  logic        [          Z-1:0] sym_nxt;
  logic        [          Z-1:0] sym_r;
  logic        [    TOTAL_W-1:0] msg_nxt;
  logic        [    TOTAL_W-1:0] msg_r;
  logic        [      Z*S_W-1:0] state_nxt;
  logic        [      Z*S_W-1:0] state_r;
  logic        [    TOTAL_W-1:0] msg4_r;

  logic        [        S_W-1:0] s_old;
  logic        [       KMAX-1:0] x_old;
  logic        [            2:0] value;
  logic                          flip;
  logic        [  ROW_SEL_W-1:0] row;
  logic        [        S_W-1:0] base;
  logic        [  ROW_SEL_W-1:0] row3;
  logic signed [    PARAM_W-1:0] sum;
  logic signed [    PARAM_W-1:0] upper;
  logic signed [    PARAM_W-1:0] lower;
  logic signed [    PARAM_W-1:0] clamped;

  // x minus x / 2^(beta + 1), the quotient rounded half away from zero
  //
  // The fixed shift by one comes first so that the variable shift is by beta alone. A shift by
  // beta + 1 in every lane makes the Yosys peephole pass rescan the module once per lane.
  function automatic logic [S_W-1:0] relax(input logic [S_W-1:0] x, input logic [1:0] beta);
    logic [S_W-1:0] mag;
    logic [S_W-1:0] half;
    logic [S_W-1:0] step;
    mag  = x[S_W-1] ? -x : x;
    half = {{(S_W - 1) {1'b0}}, 1'b1} << beta;
    step = ((mag + half) >> 1) >> beta;
    return x[S_W-1] ? x + step : x - step;
  endfunction

  // number of ones among the k message bits
  function automatic logic [2:0] ones(input logic [KMAX-1:0] y);
    logic [2:0] count;
    count = '0;
    for (int unsigned i = 0; i < KMAX; i++) begin
      count = count + 3'(y[i]);
    end
    return count;
  endfunction

  // stage 1
  cel_circ_shift #(
      .LANES  (Z),
      .LANE_W (KMAX),
      .STAGES (1),
      .INVERSE(1'b1)
  ) u_gather (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid1),
      .i_shift(i_shift1),
      .i_data (i_total1),
      .o_valid(unused_gather_valid),
      .o_data (gathered)
  );

  // stage 2: message value j, row and orientation of the transfer function
  always_comb begin
    for (int unsigned l = 0; l < Z; l++) begin
      s_old = i_edge_rdata[l*EDGE_W+KMAX+:S_W];
      x_old = i_pass0_2 ? '0 : i_edge_rdata[l*EDGE_W+:KMAX];
      value = ones((gathered[l*KMAX+:KMAX] ^ x_old) & i_kmask);
      flip = ({value, 1'b0} > {1'b0, i_k});
      row = flip ? ROW_SEL_W'(i_k - value) : ROW_SEL_W'(value);
      base = i_relax[row] ? relax(s_old, i_beta) : s_old;

      pre_nxt[l*S_W+:S_W] = flip ? -base : base;
      row_nxt[l*ROW_SEL_W+:ROW_SEL_W] = row;
      sym_nxt[l] = flip;
      msg_nxt[l*KMAX+:KMAX] = x_old;
    end
  end

  always_ff @(posedge i_clk) begin
    pre_r <= pre_nxt;
    row_r <= row_nxt;
    sym_r <= sym_nxt;
    msg_r <= msg_nxt;
  end

  // stage 3: add, clamp to the row's range, restore the orientation
  always_comb begin
    for (int unsigned l = 0; l < Z; l++) begin
      row3    = row_r[l*ROW_SEL_W+:ROW_SEL_W];
      upper   = $signed(i_upper[row3]);
      lower   = $signed(i_lower[row3]);
      sum     = $signed(PARAM_W'($signed(pre_r[l*S_W+:S_W]))) + $signed(i_add[row3]);
      clamped = (sum > upper) ? upper : (sum < lower) ? lower : sum;
      if (sym_r[l]) begin
        clamped = -clamped;
      end
      state_nxt[l*S_W+:S_W] = i_pass0_3 ? '0 : unsigned'(clamped[S_W-1:0]);
    end
  end

  always_ff @(posedge i_clk) begin
    state_r <= state_nxt;
    msg4_r  <= msg_r;
  end

  assign o_state4 = state_r;
  assign o_msg4   = msg4_r;

  a_message_bit_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid1 |-> i_kmask[0]);

endmodule
