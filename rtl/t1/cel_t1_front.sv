module cel_t1_front
  import cel_pkg::*;
#(
    localparam int unsigned SLOTS = 8,
    localparam int unsigned KMAX = 4,
    localparam int unsigned S_W = 6,
    localparam int unsigned PARAM_W = S_W + 1,
    localparam int unsigned ROWS = KMAX / 2 + 1,
    localparam int unsigned EDGE_W = S_W + KMAX,
    localparam int unsigned TOTAL_W = Z * KMAX,
    localparam int unsigned CODE_WORDS = MAX_CIRC / SLOTS,
    localparam int unsigned WORD_W = $clog2(CODE_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [2:0] i_k,
    input logic [1:0] i_beta,

    // stage 0: totals of the rows of the issued word, and its edge words
    input logic [ SLOTS-1:0][TOTAL_W-1:0] i_total0,
    input logic                           i_valid0,
    input logic [ SLOTS-1:0]              i_live0,
    input logic [WORD_W-1:0]              i_word0,

    // stage 1: gather shift and edge read
    input  logic                         i_valid1,
    input  logic [SLOTS-1:0][   Z_W-1:0] i_shift1,
    input  logic [SLOTS-1:0]             i_live1,
    output logic [SLOTS-1:0]             o_edge_re,
    output logic [SLOTS-1:0][WORD_W-1:0] o_edge_raddr,

    // stage 2: message value and relaxation
    input logic                           i_pass0_2,
    input logic [SLOTS-1:0][Z*EDGE_W-1:0] i_edge_rdata,

    // stage 3: transfer function
    input logic i_pass0_3,

    // stage 3 output, valid in stage 4
    output logic [SLOTS-1:0][  Z*S_W-1:0] o_state4,
    output logic [SLOTS-1:0][TOTAL_W-1:0] o_msg4
);

  localparam int unsigned ROW_SEL_W = 2;

  logic [SLOTS-1:0][    TOTAL_W-1:0] total_r;
  logic [SLOTS-1:0][    TOTAL_W-1:0] gathered;
  logic [SLOTS-1:0]                  unused_gather_valid;

  logic [ ROWS-1:0]                  relax_rom;
  logic [ ROWS-1:0][    PARAM_W-1:0] add_rom;
  logic [ ROWS-1:0][    PARAM_W-1:0] upper_rom;
  logic [ ROWS-1:0][    PARAM_W-1:0] lower_rom;
  logic [ ROWS-1:0]                  relax_r;
  logic [ ROWS-1:0][    PARAM_W-1:0] add_r;
  logic [ ROWS-1:0][    PARAM_W-1:0] upper_r;
  logic [ ROWS-1:0][    PARAM_W-1:0] lower_r;
  logic [ KMAX-1:0]                  kmask;

  logic [SLOTS-1:0][      Z*S_W-1:0] pre_nxt;
  logic [SLOTS-1:0][      Z*S_W-1:0] pre_r;
  logic [SLOTS-1:0][Z*ROW_SEL_W-1:0] row_nxt;
  logic [SLOTS-1:0][Z*ROW_SEL_W-1:0] row_r;
  logic [SLOTS-1:0][          Z-1:0] sym_nxt;
  logic [SLOTS-1:0][          Z-1:0] sym_r;
  logic [SLOTS-1:0][    TOTAL_W-1:0] msg_nxt;
  logic [SLOTS-1:0][    TOTAL_W-1:0] msg_r;
  logic [SLOTS-1:0][      Z*S_W-1:0] state_nxt;
  logic [SLOTS-1:0][      Z*S_W-1:0] state_r;
  logic [SLOTS-1:0][    TOTAL_W-1:0] msg4_r;
  logic [SLOTS-1:0][     WORD_W-1:0] raddr_r;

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

  cel_t1_xfer_rom u_xfer (
      .i_beta (i_beta),
      .i_k    (i_k),
      .o_relax(relax_rom),
      .o_add  (add_rom),
      .o_upper(upper_rom),
      .o_lower(lower_rom)
  );

  // the parameters are static during a frame; the register keeps the rom off the lane paths
  always_ff @(posedge i_clk) begin
    relax_r <= relax_rom;
    add_r   <= add_rom;
    upper_r <= upper_rom;
    lower_r <= lower_rom;
  end

  always_comb begin
    for (int unsigned i = 0; i < KMAX; i++) begin
      kmask[i] = (3'(i) < i_k);
    end
  end

  // stage 0
  always_ff @(posedge i_clk) begin
    total_r <= i_total0;
  end

  // One read address register per bank limits each fanout to the tiles of its own bank. Each copy
  // loads only for its own live slot, which also keeps synthesis from merging the copies.
  always_ff @(posedge i_clk) begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      if (i_valid0 && i_live0[j]) begin
        raddr_r[j] <= i_word0;
      end
    end
  end

  // stage 1
  for (genvar j = 0; j < SLOTS; j++) begin : g_gather
    cel_circ_shift #(
        .LANES  (Z),
        .LANE_W (KMAX),
        .STAGES (1),
        .INVERSE(1'b1)
    ) u_gather (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid1),
        .i_shift(i_shift1[j]),
        .i_data (total_r[j]),
        .o_valid(unused_gather_valid[j]),
        .o_data (gathered[j])
    );
  end

  assign o_edge_re    = i_valid1 ? i_live1 : '0;
  assign o_edge_raddr = raddr_r;

  // one block per slot keeps the lane loops short for elaboration
  for (genvar j = 0; j < SLOTS; j++) begin : g_slot
    logic        [      S_W-1:0] s_old;
    logic        [     KMAX-1:0] x_old;
    logic        [          2:0] value;
    logic                        flip;
    logic        [ROW_SEL_W-1:0] row;
    logic        [      S_W-1:0] base;
    logic        [ROW_SEL_W-1:0] row3;
    logic signed [  PARAM_W-1:0] sum;
    logic signed [  PARAM_W-1:0] upper;
    logic signed [  PARAM_W-1:0] lower;
    logic signed [  PARAM_W-1:0] clamped;

    // stage 2: message value j, row and orientation of the transfer function
    always_comb begin
      for (int unsigned l = 0; l < Z; l++) begin
        s_old = i_edge_rdata[j][l*EDGE_W+KMAX+:S_W];
        x_old = i_pass0_2 ? '0 : i_edge_rdata[j][l*EDGE_W+:KMAX];
        value = ones((gathered[j][l*KMAX+:KMAX] ^ x_old) & kmask);
        flip = ({value, 1'b0} > {1'b0, i_k});
        row = flip ? ROW_SEL_W'(i_k - value) : ROW_SEL_W'(value);
        base = relax_r[row] ? relax(s_old, i_beta) : s_old;

        pre_nxt[j][l*S_W+:S_W] = flip ? -base : base;
        row_nxt[j][l*ROW_SEL_W+:ROW_SEL_W] = row;
        sym_nxt[j][l] = flip;
        msg_nxt[j][l*KMAX+:KMAX] = x_old;
      end
    end

    // stage 3: add, clamp to the row's range, restore the orientation
    always_comb begin
      for (int unsigned l = 0; l < Z; l++) begin
        row3    = row_r[j][l*ROW_SEL_W+:ROW_SEL_W];
        upper   = $signed(upper_r[row3]);
        lower   = $signed(lower_r[row3]);
        sum     = $signed(PARAM_W'($signed(pre_r[j][l*S_W+:S_W]))) + $signed(add_r[row3]);
        clamped = (sum > upper) ? upper : (sum < lower) ? lower : sum;
        if (sym_r[j][l]) begin
          clamped = -clamped;
        end
        state_nxt[j][l*S_W+:S_W] = i_pass0_3 ? '0 : unsigned'(clamped[S_W-1:0]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    pre_r <= pre_nxt;
    row_r <= row_nxt;
    sym_r <= sym_nxt;
    msg_r <= msg_nxt;
  end

  always_ff @(posedge i_clk) begin
    state_r <= state_nxt;
    msg4_r  <= msg_r;
  end

  assign o_state4 = state_r;
  assign o_msg4   = msg4_r;

  a_k_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid1 |-> i_k >= 3'd1 && i_k <= 3'(KMAX));

endmodule
