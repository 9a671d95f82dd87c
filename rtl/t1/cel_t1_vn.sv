module cel_t1_vn
  import cel_pkg::*;
#(
    localparam int unsigned SLOTS = 8,
    localparam int unsigned KMAX = 4,
    localparam int unsigned S_W = 6,
    localparam int unsigned EDGE_W = S_W + KMAX,
    localparam int unsigned LANE_W = KMAX + 1,
    localparam int unsigned TOTAL_W = Z * KMAX,
    localparam int unsigned THR_W = 7,
    localparam int unsigned PRIOR_W = 6,
    localparam int unsigned REACH = COL_WEIGHT_MAX - 1,
    localparam int unsigned CODE_WORDS = MAX_CIRC / SLOTS,
    localparam int unsigned WORD_W = $clog2(CODE_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [        2:0] i_k,
    input logic [PRIOR_W-1:0] i_prior,
    input logic [  COL_W-1:0] i_pc,
    input logic [      Z_W:0] i_tail,

    // next word, stage 4
    input logic                           i_valid4,
    input logic [ SLOTS-1:0]              i_live4,
    input logic [WORD_W-1:0]              i_word4,
    input logic [ SLOTS-1:0][  COL_W-1:0] i_fc4,
    input logic [ SLOTS-1:0][  Z*S_W-1:0] i_state4,
    input logic [ SLOTS-1:0][TOTAL_W-1:0] i_msg4,

    // word in the variable-node stage, stage 5
    input logic                                   i_valid5,
    input logic                                   i_pass0_5,
    input logic [SLOTS-1:0]                       i_live5,
    input logic [SLOTS-1:0][COL_W-1:0]            i_fc5,
    input logic [SLOTS-1:0][    Z-1:0]            i_hard5,
    input logic [SLOTS-1:0][    Z-1:0]            i_dec_old5,
    input logic [SLOTS-1:0][ KMAX-1:0][THR_W-1:0] i_thr5,

    // previous word, stage 6
    input logic                        i_valid6,
    input logic [SLOTS-1:0]            i_live6,
    input logic [SLOTS-1:0][COL_W-1:0] i_fc6,

    output logic [SLOTS-1:0]               o_edge_we,
    output logic [SLOTS-1:0][  WORD_W-1:0] o_edge_waddr,
    output logic [SLOTS-1:0][Z*EDGE_W-1:0] o_edge_wdata,

    // outputs valid in stage 6
    output logic [SLOTS-1:0][Z*LANE_W-1:0] o_delta6,
    output logic [SLOTS-1:0][       Z-1:0] o_dec6,
    output logic [SLOTS-1:0][       Z-1:0] o_hard6,
    output logic [SLOTS-1:0]               o_carry6,
    output logic [SLOTS-1:0]               o_last6
);

  localparam int unsigned WINDOW = SLOTS + 2 * REACH;
  localparam int unsigned ETA_W = 9;

  logic [ SLOTS-1:0][   Z*S_W-1:0] state5_r;
  logic [ SLOTS-1:0][ TOTAL_W-1:0] msg5_r;
  logic [ REACH-1:0][   Z*S_W-1:0] state6_r;
  logic [ SLOTS-1:0][  WORD_W-1:0] waddr_r;

  logic [WINDOW-1:0]               win_live;
  logic [WINDOW-1:0][   COL_W-1:0] win_fc;
  logic [WINDOW-1:0][   Z*S_W-1:0] win_state;
  logic [ SLOTS-1:0][  WINDOW-1:0] same;
  logic [ SLOTS-1:0]               tail_col;
  logic [     Z-1:0]               tail_mask_r;
  logic [  KMAX-1:0]               kmask;

  logic [ SLOTS-1:0][Z*LANE_W-1:0] delta_nxt;
  logic [ SLOTS-1:0][       Z-1:0] dec_nxt;
  logic [ SLOTS-1:0][Z*LANE_W-1:0] delta_r;
  logic [ SLOTS-1:0][       Z-1:0] dec_r;
  logic [ SLOTS-1:0][       Z-1:0] hard_r;
  logic [ SLOTS-1:0]               carry_r;
  logic [ SLOTS-1:0]               last_r;
  logic [ SLOTS-1:0]               carry_nxt;
  logic [ SLOTS-1:0]               last_nxt;

  // stage 4 to 5, and the tail of the word before
  always_ff @(posedge i_clk) begin
    state5_r <= i_state4;
    msg5_r   <= i_msg4;
    for (int unsigned d = 0; d < REACH; d++) begin
      state6_r[d] <= state5_r[SLOTS-REACH+d];
    end
  end

  // lanes of the last payload column that lie past the payload
  always_ff @(posedge i_clk) begin
    for (int unsigned l = 0; l < Z; l++) begin
      tail_mask_r[l] <= ((Z_W + 1)'(l) < i_tail);
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < KMAX; i++) begin
      kmask[i] = (3'(i) < i_k);
    end
  end

  // window: four slots of the word before, the word itself, four slots of the next word
  always_comb begin
    for (int unsigned d = 0; d < REACH; d++) begin
      win_live[d]  = i_valid6 && i_live6[SLOTS-REACH+d];
      win_fc[d]    = i_fc6[SLOTS-REACH+d];
      win_state[d] = state6_r[d];
      win_live[REACH+SLOTS+d]  = i_valid4 && i_live4[d];
      win_fc[REACH+SLOTS+d]    = i_fc4[d];
      win_state[REACH+SLOTS+d] = i_state4[d];
    end
    for (int unsigned j = 0; j < SLOTS; j++) begin
      win_live[REACH+j]  = i_valid5 && i_live5[j];
      win_fc[REACH+j]    = i_fc5[j];
      win_state[REACH+j] = state5_r[j];
    end
  end

  // edges of one column are contiguous, so an equal column index marks every member
  always_comb begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      for (int unsigned p = 0; p < WINDOW; p++) begin
        same[j][p] = win_live[REACH+j] && win_live[p] && (win_fc[p] == win_fc[REACH+j])
            && (p != REACH + j);
      end
      carry_nxt[j] = same[j][REACH+SLOTS];
      last_nxt[j]  = win_live[REACH+j] && !same[j][REACH+j+1];
      tail_col[j]  = (i_fc5[j] == i_pc - 1'b1);
    end
  end

  // lambda, eta, decisions and new messages
  for (genvar j = 0; j < SLOTS; j++) begin : g_slot
    localparam int unsigned TERMS = 2 * REACH + 1;

    logic signed [ETA_W-1:0] term     [TERMS];
    logic signed [ETA_W-1:0] prior;
    logic signed [ETA_W-1:0] own;
    logic signed [ETA_W-1:0] pair     [    5];
    logic signed [ETA_W-1:0] quad     [    2];
    logic signed [ETA_W-1:0] rest;
    logic signed [ETA_W-1:0] rest_own;
    logic signed [ETA_W-1:0] eta;
    logic signed [ETA_W-1:0] lambda;
    logic        [ KMAX-1:0] x_new;
    logic                    x_hat;
    logic                    lane_ok;

    if (TERMS != 9) begin : g_tree_size
      $error("the column sum tree is laid out for a window of nine slots");
    end

    // The column sum is a balanced tree rather than a chain, so that eta and lambda each take
    // four adder levels. The prior and the own state join at the shallow end of the tree. The
    // terms are written out so that the lane loop has no inner loop over the window.
    always_comb begin
      for (int unsigned l = 0; l < Z; l++) begin
        lane_ok = !tail_col[j] || tail_mask_r[l];
        prior   = $signed({3'b000, i_prior});
        if (i_hard5[j][l]) begin
          prior = -prior;
        end
        term[0] = same[j][j] ? ETA_W'($signed(win_state[j][l*S_W+:S_W])) : '0;
        term[1] = same[j][j+1] ? ETA_W'($signed(win_state[j+1][l*S_W+:S_W])) : '0;
        term[2] = same[j][j+2] ? ETA_W'($signed(win_state[j+2][l*S_W+:S_W])) : '0;
        term[3] = same[j][j+3] ? ETA_W'($signed(win_state[j+3][l*S_W+:S_W])) : '0;
        term[4] = same[j][j+4] ? ETA_W'($signed(win_state[j+4][l*S_W+:S_W])) : '0;
        term[5] = same[j][j+5] ? ETA_W'($signed(win_state[j+5][l*S_W+:S_W])) : '0;
        term[6] = same[j][j+6] ? ETA_W'($signed(win_state[j+6][l*S_W+:S_W])) : '0;
        term[7] = same[j][j+7] ? ETA_W'($signed(win_state[j+7][l*S_W+:S_W])) : '0;
        term[8] = same[j][j+8] ? ETA_W'($signed(win_state[j+8][l*S_W+:S_W])) : '0;
        own = ETA_W'($signed(state5_r[j][l*S_W+:S_W]));

        pair[0] = term[0] + term[1];
        pair[1] = term[2] + term[3];
        pair[2] = term[4] + term[5];
        pair[3] = term[6] + term[7];
        pair[4] = term[8] + prior;
        quad[0] = pair[0] + pair[1];
        quad[1] = pair[2] + pair[3];
        rest = quad[0] + quad[1];
        rest_own = pair[4] + own;
        eta = rest + pair[4];
        lambda = rest + rest_own;

        x_hat = lane_ok && (lambda < 0 || (lambda == 0 && i_hard5[j][l]));
        for (int unsigned i = 0; i < KMAX; i++) begin
          x_new[i] = kmask[i] && lane_ok && (eta <= ETA_W'($signed(i_thr5[j][i])));
        end

        o_edge_wdata[j][l*EDGE_W+:KMAX] = x_new;
        o_edge_wdata[j][l*EDGE_W+KMAX+:S_W] = state5_r[j][l*S_W+:S_W];
        delta_nxt[j][l*LANE_W+:KMAX] = x_new ^ msg5_r[j][l*KMAX+:KMAX];
        delta_nxt[j][l*LANE_W+KMAX] = x_hat ^ (i_dec_old5[j][l] && !i_pass0_5);
        dec_nxt[j][l] = x_hat;
      end
    end
  end

  // One write address register per bank limits each fanout to the tiles of its own bank. Each copy
  // loads only for its own live slot, which also keeps synthesis from merging the copies.
  always_ff @(posedge i_clk) begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      if (i_valid4 && i_live4[j]) begin
        waddr_r[j] <= i_word4;
      end
    end
  end

  assign o_edge_we    = i_valid5 ? i_live5 : '0;
  assign o_edge_waddr = waddr_r;

  always_ff @(posedge i_clk) begin
    delta_r <= delta_nxt;
    dec_r   <= dec_nxt;
    hard_r  <= i_hard5;
    carry_r <= carry_nxt;
    last_r  <= last_nxt;
  end

  assign o_delta6 = delta_r;
  assign o_dec6   = dec_r;
  assign o_hard6  = hard_r;
  assign o_carry6 = carry_r;
  assign o_last6  = last_r;

  // a column never reaches past the window
  a_window_reach :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid5 && i_live5[0] && i_valid6 && i_live6[SLOTS-REACH-1] |->
      i_fc6[SLOTS-REACH-1] != i_fc5[0]);

  a_carry_only_high_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid5 |-> carry_nxt[SLOTS-REACH-1:0] == '0);

endmodule
