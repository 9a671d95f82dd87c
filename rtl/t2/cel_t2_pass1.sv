module cel_t2_pass1
  import cel_pkg::*;
  import cel_t2_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic         i_issue,
    input cel_t2_pair_t i_pair,
    input logic         i_kill,

    input logic [SLOTS-1:0][  Z*APP_W-1:0] i_app,
    input logic [SLOTS-1:0]                i_app_double,
    input logic [SLOTS-1:0][Z*STORE_W-1:0] i_store,
    input logic [SLOTS-1:0]                i_store_double,

    output logic               o_ecc_valid,
    output logic [LAYER_W-1:0] o_ecc_layer,

    output logic                           o_push_next,
    output logic [SLOTS-1:0][Z*EDGE_W-1:0] o_push_data,

    output logic                      o_row_valid,
    output logic        [LAYER_W-1:0] o_row_layer,
    output cel_t2_row_t [      Z-1:0] o_row,
    output logic                      o_row_ok
);

  logic         [P1_STAGES-1:1]                             valid_r;
  cel_t2_pair_t [P1_STAGES-1:1]                             pair_r;

  logic         [    SLOTS-1:0][  Z*APP_W-1:0]              app_check;
  logic         [    SLOTS-1:0][Z*STORE_W-1:0]              store;
  logic         [    SLOTS-1:0]                             store_double;
  logic         [    SLOTS-1:0][        Z-1:0][STORE_W-1:0] old_store_r;
  logic         [    SLOTS-1:0][        Z-1:0][STORE_W-1:0] old_store_d_r;
  logic         [    SLOTS-1:0]                             unused_shift_valid;
  logic         [    SLOTS-1:0][        Z-1:0][  MSG_W-1:0] old_msg_r;
  logic         [    SLOTS-1:0][        Z-1:0][  MSG_W-1:0] old_msg_d_r;
  logic         [    SLOTS-1:0][        Z-1:0][    Q_W-1:0] q_r;
  logic         [    SLOTS-1:0][        Z-1:0]              negative_r;

  logic         [        Z-1:0][    MAG_W-1:0]              low_r;
  logic         [        Z-1:0][    MAG_W-1:0]              high_r;
  logic         [        Z-1:0]                             low_slot_r;
  logic         [        Z-1:0]                             sign_r;
  logic         [        Z-1:0]                             parity_r;

  cel_t2_row_t  [        Z-1:0]                             acc_r;
  logic         [        Z-1:0]                             acc_parity_r;
  cel_t2_row_t  [        Z-1:0]                             merged;
  logic         [        Z-1:0]                             merged_parity;
  cel_t2_row_t  [        Z-1:0]                             row_r;
  logic                                                     row_ok_r;
  logic                                                     row_valid_r;
  logic         [  LAYER_W-1:0]                             acc_layer_r;
  logic         [  LAYER_W-1:0]                             row_layer_r;

  // pair pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[P1_STAGES-2:1], i_issue} & {(P1_STAGES - 1) {!i_kill}};
    end
  end

  always_ff @(posedge i_clk) begin
    pair_r <= {pair_r[P1_STAGES-2:1], i_pair};
  end

  // messages from their banks into slot order, stage 2
  for (genvar s = 0; s < SLOTS; s++) begin : g_bank
    assign store[s] = i_store[1'(s)^pair_r[2].mswap];
    assign store_double[s] = i_store_double[1'(s)^pair_r[2].mswap];
  end

  // ecc events of the reads, stage 2
  always_comb begin
    o_ecc_valid = 1'b0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (valid_r[2] && pair_r[2].active[s]) begin
        o_ecc_valid |= i_app_double[s] || (store_double[s] && !pair_r[2].first_iter);
      end
    end
  end

  assign o_ecc_layer = pair_r[2].layer;

  // check order, stages 2 and 3
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    cel_circ_shift #(
        .LANES  (Z),
        .LANE_W (APP_W),
        .STAGES (SHIFT_STAGES),
        .INVERSE(1'b0)
    ) u_shift (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(valid_r[2]),
        .i_shift(pair_r[2].shift[s]),
        .i_data (i_app[s]),
        .o_valid(unused_shift_valid[s]),
        .o_data (app_check[s])
    );

    for (genvar l = 0; l < Z; l++) begin : g_lane
      logic [STORE_W-1:0] stored;
      logic [  APP_W-1:0] app;
      logic [    Q_W-1:0] q;

      assign stored = pair_r[2].first_iter ? '0 : store[s][l*STORE_W+:STORE_W];
      assign app    = app_check[s][l*APP_W+:APP_W];
      assign q      = Q_W'(signed'(app)) - Q_W'(signed'(old_msg_d_r[s][l]));

      always_ff @(posedge i_clk) begin
        old_msg_r[s][l]     <= message_of(stored);
        old_msg_d_r[s][l]   <= old_msg_r[s][l];
        old_store_r[s][l]   <= stored;
        old_store_d_r[s][l] <= old_store_r[s][l];
        q_r[s][l]           <= q;
        negative_r[s][l]    <= app[APP_W-1];
      end

      // Q and the old stored value of every edge go to pass 2 through the edge fifo, stage 4
      assign o_push_data[s][l*EDGE_W+:EDGE_W] = {old_store_d_r[s][l], q};
    end
  end

  assign o_push_next = valid_r[FIFO_STAGE-1];

  // magnitudes and pair order, stage 5
  for (genvar l = 0; l < Z; l++) begin : g_sort
    logic [SLOTS-1:0][MAG_W-1:0] magnitude;
    logic [SLOTS-1:0]            sign;
    logic [SLOTS-1:0]            decision;

    for (genvar s = 0; s < SLOTS; s++) begin : g_mag
      logic [Q_W-1:0] q;

      assign q            = q_r[s][l];
      assign magnitude[s] = !pair_r[5].active[s] ? MAG_START : q[Q_W-1] ? MAG_W'(-q) : MAG_W'(q);
      assign sign[s]      = pair_r[5].active[s] && q[Q_W-1];
      assign decision[s]  = pair_r[5].active[s] && negative_r[s][l];
    end

    always_ff @(posedge i_clk) begin
      low_slot_r[l] <= magnitude[1] < magnitude[0];
      low_r[l]      <= (magnitude[1] < magnitude[0]) ? magnitude[1] : magnitude[0];
      high_r[l]     <= (magnitude[1] < magnitude[0]) ? magnitude[0] : magnitude[1];
      sign_r[l]     <= ^sign;
      parity_r[l]   <= ^decision;
    end
  end

  // row minima, stage 6
  function automatic cel_t2_row_t merge(cel_t2_row_t base, logic [MAG_W-1:0] low,
                                        logic [MAG_W-1:0] high, logic [POS_W-1:0] low_pos,
                                        logic sign);
    cel_t2_row_t result;
    result.sign = base.sign ^ sign;
    if (low < base.min1) begin
      result.min1 = low;
      result.idx  = low_pos;
      result.min2 = (high < base.min1) ? high : base.min1;
    end else begin
      result.min1 = base.min1;
      result.idx  = base.idx;
      result.min2 = (low < base.min2) ? low : base.min2;
    end
    return result;
  endfunction

  localparam cel_t2_row_t ROW_START = '{min1: MAG_START, min2: MAG_START, idx: '0, sign: 1'b0};

  for (genvar l = 0; l < Z; l++) begin : g_merge
    cel_t2_row_t base;

    assign base = pair_r[6].first ? ROW_START : acc_r[l];
    assign merged[l] = merge(base, low_r[l], high_r[l], {pair_r[6].pair, low_slot_r[l]}, sign_r[l]);
    assign merged_parity[l] = (!pair_r[6].first && acc_parity_r[l]) ^ parity_r[l];
  end

  always_ff @(posedge i_clk) begin
    if (valid_r[6]) begin
      acc_r        <= merged;
      acc_parity_r <= merged_parity;
      acc_layer_r  <= pair_r[6].layer;
    end
    if (valid_r[6] && pair_r[6].last) begin
      row_r       <= merged;
      row_ok_r    <= !(|merged_parity);
      row_layer_r <= pair_r[6].layer;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      row_valid_r <= 1'b0;
    end else begin
      row_valid_r <= valid_r[6] && pair_r[6].last && !i_kill;
    end
  end

  assign o_row_valid = row_valid_r;
  assign o_row_layer = row_layer_r;
  assign o_row       = row_r;
  assign o_row_ok    = row_ok_r;

  // assertions
  a_layer_continues :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (valid_r[6] && !pair_r[6].first) |-> pair_r[6].layer == acc_layer_r);

  a_magnitude_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid_r[6] && pair_r[6].active[0] |-> (low_r[0] <= MAG_W'(158)) || (high_r[0] <= MAG_W'(158)));

endmodule
