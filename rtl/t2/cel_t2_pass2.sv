module cel_t2_pass2
  import cel_pkg::*;
  import cel_t2_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic         i_issue,
    input cel_t2_pair_t i_pair,
    input logic         i_kill_all,
    input logic         i_kill_young,

    input logic               i_relaxed,
    input logic [RELAX_W-1:0] i_relax_m,
    input logic [ NORM_W-1:0] i_norm,
    input logic [      Z-1:0] i_tail_mask,

    output logic                           o_pop_next,
    input  logic [SLOTS-1:0][Z*EDGE_W-1:0] i_edge,
    input  logic [SLOTS-1:0]               i_edge_double,

    input cel_t2_row_t [Z-1:0] i_row,
    input logic                i_row_ok,

    output logic               o_ecc_valid,
    output logic [LAYER_W-1:0] o_ecc_layer,

    output logic               o_layer_valid,
    output logic [LAYER_W-1:0] o_layer,
    output logic               o_layer_ok,
    output logic               o_layer_flip,

    output logic                                  o_release,
    output cel_t2_pair_t                          o_release_pair,
    output logic                                  o_early_write,
    output cel_t2_pair_t                          o_early_write_pair,
    output logic         [SLOTS-1:0][Z*APP_W-1:0] o_early_write_app,
    output logic                                  o_next_write,
    output cel_t2_pair_t                          o_next_write_pair,

    output logic                                    o_write,
    output cel_t2_pair_t                            o_write_pair,
    output logic         [SLOTS-1:0][  Z*APP_W-1:0] o_write_app,
    output logic         [SLOTS-1:0][Z*STORE_W-1:0] o_write_store
);

  localparam int unsigned DIFF_W = STORE_W + 1;
  localparam int unsigned PRODUCT_W = MAG_W + NORM_W + 1;

  logic         [P2_STAGES-1:1]                valid_r;
  logic         [P2_STAGES-1:1]                valid_nxt;
  cel_t2_pair_t [P2_STAGES-1:1]                pair_r;
  logic         [P2_STAGES-1:1]                ok_r;

  logic                                        ecc_r;
  logic         [    SLOTS-1:0][  Z*APP_W-1:0] app_column;
  logic         [    SLOTS-1:0]                unused_inverse_valid;
  logic         [    SLOTS-1:0][  Z*APP_W-1:0] new_app_r;
  logic         [    SLOTS-1:0][  Z*APP_W-1:0] pinned_app;
  logic         [    SLOTS-1:0][  Z*APP_W-1:0] write_app_r;
  logic         [    SLOTS-1:0][Z*STORE_W-1:0] new_store_d1_r;
  logic         [    SLOTS-1:0][Z*STORE_W-1:0] new_store_d2_r;
  logic         [    SLOTS-1:0][Z*STORE_W-1:0] new_store_d3_r;
  logic         [    SLOTS-1:0][Z*STORE_W-1:0] write_store_r;
  logic         [    SLOTS-1:0][        Z-1:0] flip;
  logic                                        pair_flip_r;
  logic                                        layer_flip_r;

  logic         [     NORM_W:0]                factor;
  logic         [  RELAX_W-1:0]                relax_shift;

  assign factor      = (NORM_W + 1)'(16) - (NORM_W + 1)'(i_norm);
  assign relax_shift = (i_relax_m == '0) ? RELAX_W'(1) : i_relax_m;

  // Young pairs are dropped when a layer ends the frame. The kill is registered, so it comes a
  // cycle after the decision and reaches one stage further.
  always_comb begin
    valid_nxt = {valid_r[P2_STAGES-2:1], i_issue};
    for (int unsigned k = 1; k < P2_STAGES; k++) begin
      if (i_kill_all || (i_kill_young && k <= P2_DECIDE + 1)) begin
        valid_nxt[k] = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r <= {pair_r[P2_STAGES-2:1], i_pair};
    ok_r <= {ok_r[P2_STAGES-2:1], 1'b0};
    ok_r[7] <= i_row_ok;
  end

  // the edges of a pair come from the fifo at stage 5, and its ecc event is reported at stage 6
  assign o_pop_next = valid_r[FIFO_DATA_STAGE-2];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_r <= 1'b0;
    end else begin
      ecc_r <= valid_r[FIFO_DATA_STAGE] && |(pair_r[FIFO_DATA_STAGE].active & i_edge_double);
    end
  end

  assign o_ecc_valid = ecc_r;
  assign o_ecc_layer = pair_r[FIFO_DATA_STAGE+1].layer;

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic [Z-1:0][    Q_W-1:0] q_s6_r;
    logic [Z-1:0][STORE_W-1:0] store_s6_r;
    logic [Z-1:0]              sign_r;
    logic [Z-1:0][  MSG_W-1:0] message_r;
    logic [Z-1:0][    Q_W-1:0] q_s7_r;
    logic [Z-1:0][STORE_W-1:0] store_s7_r;
    logic [Z-1:0][ DIFF_W-1:0] diff_mag_r;
    logic [Z-1:0]              diff_neg_r;
    logic [Z-1:0][  MSG_W-1:0] message_s8_r;
    logic [Z-1:0][    Q_W-1:0] q_s8_r;
    logic [Z-1:0][STORE_W-1:0] store_s8_r;
    logic [Z-1:0][STORE_W-1:0] new_store_r;
    logic [Z-1:0][    Q_W-1:0] q_s9_r;
    logic [Z-1:0]              negative_s9_r;
    logic [Z-1:0]              negative_s10_r;

    for (genvar l = 0; l < Z; l++) begin : g_lane
      logic [      Q_W-1:0] q;
      logic [  STORE_W-1:0] stored;
      logic [        Q_W:0] old_app;
      logic [    MAG_W-1:0] chosen;
      logic [PRODUCT_W-1:0] product;
      logic [PRODUCT_W-1:0] rounded;
      logic [    MSG_W-1:0] rho;
      logic [  STORE_W-1:0] target;
      logic [   DIFF_W-1:0] diff;
      logic [  STORE_W-1:0] step;
      logic [  STORE_W-1:0] relaxed_store;
      logic [    MSG_W-1:0] new_message;
      logic [    APP_W-1:0] new_app;

      // stage 5
      assign {stored, q} = i_edge[s][l*EDGE_W+:EDGE_W];

      // stage 6
      assign chosen = (i_row[l].idx == {pair_r[6].pair, 1'(s)}) ? i_row[l].min2 : i_row[l].min1;
      assign product = PRODUCT_W'(chosen) * PRODUCT_W'(factor);
      assign rounded = (product + PRODUCT_W'(8)) >> 4;
      assign rho = (rounded > PRODUCT_W'(31)) ? MSG_W'(31) : MSG_W'(rounded);

      // stage 7
      assign target = STORE_W'(signed'(message_r[l])) <<< 3;
      assign diff = DIFF_W'(signed'(target)) - DIFF_W'(signed'(store_s7_r[l]));

      // stage 8, where the old app value is formed again for the flip
      assign step = STORE_W'(diff_mag_r[l] >> relax_shift);
      assign relaxed_store = diff_neg_r[l] ? store_s8_r[l] - step : store_s8_r[l] + step;
      assign old_app = (Q_W + 1)'(signed'(q_s8_r[l])) + (Q_W + 1)'(signed'(message_of(
          store_s8_r[l]
      )));

      // stage 9
      assign new_message = message_of(new_store_r[l]);
      assign new_app = app_of((Q_W + 1)'(signed'(q_s9_r[l])) + (Q_W + 1)'(signed'(new_message)));

      always_ff @(posedge i_clk) begin
        q_s6_r[l] <= q;
        store_s6_r[l] <= stored;
        sign_r[l] <= q[Q_W-1];

        message_r[l] <= (i_row[l].sign ^ sign_r[l]) ? -rho : rho;
        q_s7_r[l] <= q_s6_r[l];
        store_s7_r[l] <= store_s6_r[l];

        diff_neg_r[l] <= diff[DIFF_W-1];
        diff_mag_r[l]    <= (diff[DIFF_W-1] ? -diff : diff) +
                            (DIFF_W'(1) << (relax_shift - RELAX_W'(1)));
        message_s8_r[l] <= message_r[l];
        q_s8_r[l] <= q_s7_r[l];
        store_s8_r[l] <= store_s7_r[l];

        new_store_r[l] <= i_relaxed ? relaxed_store : STORE_W'(signed'(message_s8_r[l])) <<< 3;
        q_s9_r[l] <= q_s8_r[l];
        negative_s9_r[l] <= old_app[Q_W];

        new_app_r[s][l*APP_W+:APP_W] <= new_app;
        negative_s10_r[l] <= negative_s9_r[l];
      end

      // stage 10
      assign flip[s][l] = pair_r[10].active[s] &&
                          (new_app_r[s][l*APP_W+APP_W-1] != negative_s10_r[l]);
    end

    // column order, stages 10 and 11
    cel_circ_shift #(
        .LANES  (Z),
        .LANE_W (APP_W),
        .STAGES (SHIFT_STAGES),
        .INVERSE(1'b1)
    ) u_inverse (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_r[10]),
        .i_shift(pair_r[10].shift[s]),
        .i_data (new_app_r[s]),
        .o_valid(unused_inverse_valid[s]),
        .o_data (app_column[s])
    );

    // shortened lanes, stage 12
    for (genvar l = 0; l < Z; l++) begin : g_pin
      assign pinned_app[s][l*APP_W+:APP_W] = (pair_r[12].tail[s] && i_tail_mask[l]) ? APP_MAX
                                             : app_column[s][l*APP_W+:APP_W];

      always_ff @(posedge i_clk) begin
        new_store_d1_r[s][l*STORE_W+:STORE_W] <= new_store_r[l];
      end
    end

    // messages leave in bank order
    always_ff @(posedge i_clk) begin
      write_app_r[s]    <= pinned_app[s];
      new_store_d2_r[s] <= new_store_d1_r[s];
      new_store_d3_r[s] <= new_store_d2_r[s];
      write_store_r[s]  <= new_store_d3_r[1'(s)^pair_r[P2_WRITE-1].mswap];
    end
  end

  // stop flags of the layer, stage 11
  always_ff @(posedge i_clk) begin
    pair_flip_r <= |flip;
    if (valid_r[P2_DECIDE]) begin
      layer_flip_r <= (pair_r[P2_DECIDE].first ? 1'b0 : layer_flip_r) | pair_flip_r;
    end
  end

  assign o_layer_valid      = valid_r[P2_DECIDE] && pair_r[P2_DECIDE].last;
  assign o_layer            = pair_r[P2_DECIDE].layer;
  assign o_layer_ok         = ok_r[P2_DECIDE];
  assign o_layer_flip       = (pair_r[P2_DECIDE].first ? 1'b0 : layer_flip_r) | pair_flip_r;

  // columns released to pass 1, and the write of the next cycle
  assign o_release          = valid_r[P2_RELEASE];
  assign o_release_pair     = pair_r[P2_RELEASE];
  assign o_early_write      = valid_nxt[P2_WRITE-1];
  assign o_early_write_pair = pair_r[P2_WRITE-2];
  assign o_early_write_app  = pinned_app;
  assign o_next_write       = valid_nxt[P2_WRITE];
  assign o_next_write_pair  = pair_r[P2_WRITE-1];

  // writes, stage 13
  assign o_write            = valid_r[P2_WRITE];
  assign o_write_pair       = pair_r[P2_WRITE];
  assign o_write_app        = write_app_r;
  assign o_write_store      = write_store_r;

  // assertions
  a_layer_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[P2_DECIDE] && !pair_r[P2_DECIDE].first && valid_r[P2_DECIDE+1])
      |-> pair_r[P2_DECIDE].layer == pair_r[P2_DECIDE+1].layer);

  a_relax_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[2] && i_relaxed) |-> i_relax_m != '0);

endmodule
