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
    localparam int unsigned CODE_WORDS = NB_MAX,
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

    output logic [SLOTS-1:0]               o_edge_we,
    output logic [SLOTS-1:0][  WORD_W-1:0] o_edge_waddr,
    output logic [SLOTS-1:0][Z*EDGE_W-1:0] o_edge_wdata,

    // outputs valid in stage 6
    output logic [SLOTS-1:0][Z*LANE_W-1:0] o_delta6,
    output logic [SLOTS-1:0][       Z-1:0] o_dec6,
    output logic [SLOTS-1:0][       Z-1:0] o_hard6,
    output logic [SLOTS-1:0]               o_last6
);

  localparam int unsigned TERMS = SLOTS - 1;
  localparam int unsigned GROUP_LANES = 64;
  localparam int unsigned GROUPS = Z / GROUP_LANES;

  logic [SLOTS-1:0][   Z*S_W-1:0] state5_r;
  logic [SLOTS-1:0][ TOTAL_W-1:0] msg5_r;
  logic [SLOTS-1:0][  WORD_W-1:0] waddr_r;

  logic [SLOTS-1:0]               live;
  logic [SLOTS-1:0][   SLOTS-1:0] same;
  logic [SLOTS-1:0][   TERMS-1:0] other;
  logic [SLOTS-1:0]               tail_col;
  logic [    Z-1:0]               tail_mask_r;
  logic [ KMAX-1:0]               kmask;

  logic [SLOTS-1:0][Z*LANE_W-1:0] delta_nxt;
  logic [SLOTS-1:0][       Z-1:0] dec_nxt;
  logic [SLOTS-1:0][Z*LANE_W-1:0] delta_r;
  logic [SLOTS-1:0][       Z-1:0] dec_r;
  logic [SLOTS-1:0][       Z-1:0] hard_r;
  logic [SLOTS-1:0]               last_r;
  logic [SLOTS-1:0]               last_nxt;

  always_ff @(posedge i_clk) begin
    state5_r <= i_state4;
    msg5_r   <= i_msg4;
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

  // every edge of a column is issued in one word, so an equal column index marks every member;
  // the lowest slot of a column writes its decision
  always_comb begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      live[j] = i_valid5 && i_live5[j];
    end
    for (int unsigned j = 0; j < SLOTS; j++) begin
      last_nxt[j] = live[j];
      for (int unsigned p = 0; p < SLOTS; p++) begin
        same[j][p] = live[j] && live[p] && (i_fc5[p] == i_fc5[j]) && (p != j);
        if (same[j][p] && p < j) begin
          last_nxt[j] = 1'b0;
        end
      end
      for (int unsigned t = 0; t < TERMS; t++) begin
        other[j][t] = same[j][(j+1+t)%SLOTS];
      end
      tail_col[j] = (i_fc5[j] == i_pc - 1'b1);
    end
  end

  // lambda, eta, decisions and new messages, one module per slot and group of lanes so that
  // synthesis maps them one at a time
  for (genvar j = 0; j < SLOTS; j++) begin : g_slot
    for (genvar g = 0; g < GROUPS; g++) begin : g_group
      localparam int unsigned L0 = g * GROUP_LANES;

      logic [TERMS-1:0][GROUP_LANES*S_W-1:0] state;

      for (genvar t = 0; t < TERMS; t++) begin : g_term
        assign state[t] = state5_r[(j+1+t)%SLOTS][L0*S_W+:GROUP_LANES*S_W];
      end

      cel_t1_vn_lanes #(
          .LANES(GROUP_LANES)
      ) u_lanes (
          .i_kmask     (kmask),
          .i_prior     (i_prior),
          .i_pass0     (i_pass0_5),
          .i_tail_col  (tail_col[j]),
          .i_tail_mask (tail_mask_r[L0+:GROUP_LANES]),
          .i_same      (other[j]),
          .i_state     (state),
          .i_own       (state5_r[j][L0*S_W+:GROUP_LANES*S_W]),
          .i_msg       (msg5_r[j][L0*KMAX+:GROUP_LANES*KMAX]),
          .i_hard      (i_hard5[j][L0+:GROUP_LANES]),
          .i_dec_old   (i_dec_old5[j][L0+:GROUP_LANES]),
          .i_thr       (i_thr5[j]),
          .o_edge_wdata(o_edge_wdata[j][L0*EDGE_W+:GROUP_LANES*EDGE_W]),
          .o_delta     (delta_nxt[j][L0*LANE_W+:GROUP_LANES*LANE_W]),
          .o_dec       (dec_nxt[j][L0+:GROUP_LANES])
      );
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
    last_r  <= last_nxt;
  end

  assign o_delta6 = delta_r;
  assign o_dec6   = dec_r;
  assign o_hard6  = hard_r;
  assign o_last6  = last_r;

  for (genvar j = 0; j < SLOTS; j++) begin : g_bank_check
    for (genvar p = j + 1; p < SLOTS; p++) begin : g_pair
      a_column_banks :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          last_nxt[j] && last_nxt[p] |-> i_fc5[j][2:0] != i_fc5[p][2:0]);
    end
  end

endmodule
