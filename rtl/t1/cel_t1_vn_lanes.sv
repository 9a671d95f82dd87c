module cel_t1_vn_lanes
  import cel_pkg::*;
#(
    parameter int unsigned LANES = 64,
    localparam int unsigned KMAX = 4,
    localparam int unsigned S_W = 6,
    localparam int unsigned EDGE_W = S_W + KMAX,
    localparam int unsigned LANE_W = KMAX + 1,
    localparam int unsigned THR_W = 7,
    localparam int unsigned PRIOR_W = 6,
    localparam int unsigned TERMS = 7
) (
    input logic [   KMAX-1:0] i_kmask,
    input logic [PRIOR_W-1:0] i_prior,
    input logic               i_pass0,
    input logic               i_tail_col,
    input logic [  LANES-1:0] i_tail_mask,

    input logic [     TERMS-1:0]                i_same,
    input logic [     TERMS-1:0][LANES*S_W-1:0] i_state,
    input logic [ LANES*S_W-1:0]                i_own,
    input logic [LANES*KMAX-1:0]                i_msg,
    input logic [     LANES-1:0]                i_hard,
    input logic [     LANES-1:0]                i_dec_old,
    input logic [      KMAX-1:0][    THR_W-1:0] i_thr,

    output logic [LANES*EDGE_W-1:0] o_edge_wdata,
    output logic [LANES*LANE_W-1:0] o_delta,
    output logic [       LANES-1:0] o_dec
);

  localparam int unsigned ETA_W = 9;

  logic signed [ETA_W-1:0] term    [TERMS];
  logic signed [ETA_W-1:0] prior;
  logic signed [ETA_W-1:0] own;
  logic signed [ETA_W-1:0] pair    [    4];
  logic signed [ETA_W-1:0] quad    [    2];
  logic signed [ETA_W-1:0] eta;
  logic signed [ETA_W-1:0] lambda;
  logic        [ KMAX-1:0] x_new;
  logic                    x_hat;
  logic                    lane_ok;

  if (TERMS != 7) begin : g_tree_size
    $error("the column sum tree is laid out for the seven other slots of a word");
  end

  // The prior joins the column sum at the leaves, so that eta takes three adder levels and lambda
  // four. The terms are written out so that the lane loop has no inner loop over the word.
  always_comb begin
    for (int unsigned l = 0; l < LANES; l++) begin
      lane_ok = !i_tail_col || i_tail_mask[l];
      prior   = $signed({3'b000, i_prior});
      if (i_hard[l]) begin
        prior = -prior;
      end
      term[0] = i_same[0] ? ETA_W'($signed(i_state[0][l*S_W+:S_W])) : '0;
      term[1] = i_same[1] ? ETA_W'($signed(i_state[1][l*S_W+:S_W])) : '0;
      term[2] = i_same[2] ? ETA_W'($signed(i_state[2][l*S_W+:S_W])) : '0;
      term[3] = i_same[3] ? ETA_W'($signed(i_state[3][l*S_W+:S_W])) : '0;
      term[4] = i_same[4] ? ETA_W'($signed(i_state[4][l*S_W+:S_W])) : '0;
      term[5] = i_same[5] ? ETA_W'($signed(i_state[5][l*S_W+:S_W])) : '0;
      term[6] = i_same[6] ? ETA_W'($signed(i_state[6][l*S_W+:S_W])) : '0;
      own = ETA_W'($signed(i_own[l*S_W+:S_W]));

      pair[0] = term[0] + term[1];
      pair[1] = term[2] + term[3];
      pair[2] = term[4] + term[5];
      pair[3] = term[6] + prior;
      quad[0] = pair[0] + pair[1];
      quad[1] = pair[2] + pair[3];
      eta = quad[0] + quad[1];
      lambda = eta + own;

      x_hat = lane_ok && (lambda < 0 || (lambda == 0 && i_hard[l]));
      for (int unsigned i = 0; i < KMAX; i++) begin
        x_new[i] = i_kmask[i] && lane_ok && (eta <= ETA_W'($signed(i_thr[i])));
      end

      o_edge_wdata[l*EDGE_W+:KMAX] = x_new;
      o_edge_wdata[l*EDGE_W+KMAX+:S_W] = i_own[l*S_W+:S_W];
      o_delta[l*LANE_W+:KMAX] = x_new ^ i_msg[l*KMAX+:KMAX];
      o_delta[l*LANE_W+KMAX] = x_hat ^ (i_dec_old[l] && !i_pass0);
      o_dec[l] = x_hat;
    end
  end

endmodule
