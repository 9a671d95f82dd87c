module cel_rl_tracker
  import cel_pkg::*;
  import cel_trk_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input cel_trk_cfg_t i_cfg,

    input logic                i_write_valid,
    input logic [  CHAN_W-1:0] i_write_channel,
    input logic [   DIE_W-1:0] i_write_die,
    input logic [OFFSET_W-1:0] i_write_offset,

    input logic          i_read_valid,
    input cel_trk_read_t i_read,

    input logic             i_success_valid,
    input cel_trk_success_t i_success,

    output logic [   OFFSET_W-1:0] o_rl_offset[NUM_CHANNELS][DIES_PER_CHANNEL],
    output logic [TRK_EPOCH_W-1:0] o_rl_epoch [NUM_CHANNELS][DIES_PER_CHANNEL]
);

  localparam int unsigned MOVE_W = OFFSET_W + 1;
  localparam logic signed [MOVE_W-1:0] OFFSET_MAX = MOVE_W'((1 << (OFFSET_W - 1)) - 1);
  localparam logic signed [MOVE_W-1:0] OFFSET_MIN = -MOVE_W'(1 << (OFFSET_W - 1));
  localparam logic signed [TRK_TERM_W-1:0] TERM_MAX = {1'b0, {(TRK_TERM_W - 1) {1'b1}}};
  localparam int unsigned WIDE_W = TRK_COUNT_W + 9;
  localparam logic signed [TRK_SUM_W-1:0] DISPARITY_MAX = TRK_SUM_W'({TRK_THRESHOLD_W{1'b1}});

  // event stage
  logic                              write_valid_r;
  logic        [         CHAN_W-1:0] write_channel_r;
  logic        [          DIE_W-1:0] write_die_r;
  logic        [       OFFSET_W-1:0] write_offset_r;
  logic                              enable_r;
  logic                              enable_q;
  logic                              frozen;
  logic        [TRK_THRESHOLD_W-1:0] threshold_r         [TRK_STEPS_MAX];
  logic        [     TRK_STEP_W-1:0] max_step_r;

  logic                              read_moves;
  logic signed [    TRK_COUNT_W+1:0] imbalance;
  logic        [    TRK_COUNT_W+1:0] imbalance_magnitude;
  logic        [    TRK_COUNT_W+1:0] imbalance_shifted;
  logic signed [     TRK_TERM_W-1:0] read_magnitude;
  logic signed [     TRK_TERM_W-1:0] read_term;
  logic                              read_negative;
  logic                              read_hit_r;
  logic        [         CHAN_W-1:0] read_channel_r;
  logic        [          DIE_W-1:0] read_die_r;
  logic        [       OFFSET_W-1:0] read_offset_r;
  logic signed [     TRK_TERM_W-1:0] read_term_r;

  logic                              success_moves;
  logic                              success_adopts;
  logic signed [      TRK_COUNT_W:0] to_zero;
  logic signed [      TRK_COUNT_W:0] to_one;
  logic signed [      TRK_COUNT_W:0] difference;
  logic signed [         WIDE_W-1:0] success_wide;
  logic signed [     TRK_TERM_W-1:0] success_term;
  logic                              success_hit_r;
  logic                              adopt_r;
  logic        [         CHAN_W-1:0] success_channel_r;
  logic        [          DIE_W-1:0] success_die_r;
  logic        [       OFFSET_W-1:0] success_offset_r;
  logic        [    TRK_EPOCH_W-1:0] success_epoch_r;
  logic signed [     TRK_TERM_W-1:0] success_term_r;

  // per-die state
  logic signed [       OFFSET_W-1:0] offset_r            [NUM_CHANNELS][DIES_PER_CHANNEL];
  logic signed [       OFFSET_W-1:0] offset_nxt          [NUM_CHANNELS][DIES_PER_CHANNEL];
  logic signed [TRK_DISPARITY_W-1:0] disparity_r         [NUM_CHANNELS][DIES_PER_CHANNEL];
  logic signed [TRK_DISPARITY_W-1:0] disparity_nxt       [NUM_CHANNELS][DIES_PER_CHANNEL];
  logic        [    TRK_EPOCH_W-1:0] epoch_r             [NUM_CHANNELS][DIES_PER_CHANNEL];
  logic        [    TRK_EPOCH_W-1:0] epoch_nxt           [NUM_CHANNELS][DIES_PER_CHANNEL];

  // read term: ones minus zeros, shifted toward zero
  assign read_moves = i_read_valid && !i_read.erased && !i_read.failed && i_cfg.ones_enable
      && TRK_PAGE_ODD[i_read.page_type];
  assign imbalance = $signed({1'b0, i_read.ones, 1'b0}) - $signed({2'b00, i_read.bits});
  assign imbalance_magnitude = imbalance[TRK_COUNT_W+1] ? -imbalance : imbalance;
  assign imbalance_shifted = imbalance_magnitude >> i_cfg.ones_shift;
  assign read_negative = imbalance[TRK_COUNT_W+1] ^ TRK_PAGE_INVERTED[i_read.page_type];
  assign read_magnitude = TRK_TERM_W'(imbalance_shifted);
  assign read_term = read_negative ? -read_magnitude : read_magnitude;

  // success term: 1-to-0 corrections minus 0-to-1 corrections, weighted and saturated
  assign success_moves = i_success_valid && !i_success.retry
      && TRK_PAGE_ODD[i_success.page_type];
  assign success_adopts = i_success_valid && i_success.retry;
  assign to_zero = {1'b0, i_success.corrected_1to0};
  assign to_one = {1'b0, i_success.corrected_0to1};
  assign difference = to_zero - to_one;

  always_comb begin
    success_wide = WIDE_W'(difference) <<< i_cfg.corrected_shift;
    if (TRK_PAGE_INVERTED[i_success.page_type]) begin
      success_wide = -success_wide;
    end
    if (success_wide > WIDE_W'(TERM_MAX)) begin
      success_term = TERM_MAX;
    end else if (success_wide < -WIDE_W'(TERM_MAX)) begin
      success_term = -TERM_MAX;
    end else begin
      success_term = TRK_TERM_W'(success_wide);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_valid_r <= 1'b0;
      enable_r <= 1'b0;
      enable_q <= 1'b0;
      read_hit_r <= 1'b0;
      success_hit_r <= 1'b0;
      adopt_r <= 1'b0;
    end else begin
      write_valid_r <= i_write_valid;
      enable_r <= i_cfg.enable;
      enable_q <= enable_r;
      read_hit_r <= read_moves;
      success_hit_r <= success_moves;
      adopt_r <= success_adopts;
    end
  end

  always_ff @(posedge i_clk) begin
    write_channel_r <= i_write_channel;
    write_die_r <= i_write_die;
    write_offset_r <= i_write_offset;
    threshold_r[0] <= i_cfg.threshold;
    for (int k = 1; k < TRK_STEPS_MAX; k++) begin
      threshold_r[k] <= i_cfg.step_threshold[k-1];
    end
    max_step_r <= i_cfg.max_step;
    read_channel_r <= i_read.channel;
    read_die_r <= i_read.die;
    read_offset_r <= i_read.offset;
    read_term_r <= read_term;
    success_channel_r <= i_success.channel;
    success_die_r <= i_success.die;
    success_offset_r <= i_success.offset;
    success_epoch_r <= i_success.epoch;
    success_term_r <= success_term;
  end

  // a freeze counts as a firmware change of every die
  assign frozen = enable_q && !enable_r;

  // update stage, one adder per die so that events on two dies never wait
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    for (genvar d = 0; d < DIES_PER_CHANNEL; d++) begin : g_die
      logic                        written;
      logic                        adopted;
      logic                        read_taken;
      logic                        success_taken;
      logic signed [TRK_SUM_W-1:0] sum;
      logic        [TRK_SUM_W-1:0] folded;
      logic        [TRK_STEPS_MAX-1:0] exceeded;
      logic        [TRK_STEP_W-1:0] step;
      logic signed [MOVE_W-1:0] moved;

      assign written = write_valid_r && (32'(write_channel_r) == c) && (32'(write_die_r) == d);
      assign adopted = adopt_r && (32'(success_channel_r) == c) && (32'(success_die_r) == d)
          && (success_epoch_r == epoch_r[c][d]);
      assign read_taken = read_hit_r && (32'(read_channel_r) == c) && (32'(read_die_r) == d)
          && (read_offset_r == offset_r[c][d]);
      assign success_taken = success_hit_r && (32'(success_channel_r) == c)
          && (32'(success_die_r) == d) && (success_offset_r == offset_r[c][d]);
      assign sum = TRK_SUM_W'(disparity_r[c][d])
          + (read_taken ? TRK_SUM_W'(read_term_r) : '0)
          + (success_taken ? TRK_SUM_W'(success_term_r) : '0);

      // |sum| > T taken as sum > T, or ~sum >= T for a negative sum, to keep a negation off
      // the path
      assign folded = sum[TRK_SUM_W-1] ? ~sum : sum;

      always_comb begin
        step = '0;
        for (int k = 0; k < TRK_STEPS_MAX; k++) begin
          exceeded[k] = (k < 32'(max_step_r))
              && ((folded > TRK_SUM_W'(threshold_r[k]))
              || (sum[TRK_SUM_W-1] && (folded == TRK_SUM_W'(threshold_r[k]))));
          step = step + TRK_STEP_W'(exceeded[k]);
        end
      end

      always_comb begin
        moved = MOVE_W'(offset_r[c][d]) + (sum[TRK_SUM_W-1] ? MOVE_W'(step) : -MOVE_W'(step));
        if (moved > OFFSET_MAX) begin
          moved = OFFSET_MAX;
        end else if (moved < OFFSET_MIN) begin
          moved = OFFSET_MIN;
        end
      end

      always_comb begin
        offset_nxt[c][d] = offset_r[c][d];
        disparity_nxt[c][d] = disparity_r[c][d];
        if (written) begin
          offset_nxt[c][d] = write_offset_r;
          disparity_nxt[c][d] = '0;
        end else if (enable_r && adopted) begin
          offset_nxt[c][d] = success_offset_r;
          disparity_nxt[c][d] = '0;
        end else if (enable_r && (read_taken || success_taken)) begin
          if (step != '0) begin
            offset_nxt[c][d] = OFFSET_W'(moved);
            disparity_nxt[c][d] = '0;
          end else if (sum > DISPARITY_MAX) begin
            disparity_nxt[c][d] = TRK_DISPARITY_W'(DISPARITY_MAX);
          end else if (sum < -DISPARITY_MAX) begin
            disparity_nxt[c][d] = -TRK_DISPARITY_W'(DISPARITY_MAX);
          end else begin
            disparity_nxt[c][d] = TRK_DISPARITY_W'(sum);
          end
        end
      end

      assign epoch_nxt[c][d] = epoch_r[c][d] + TRK_EPOCH_W'(frozen) + TRK_EPOCH_W'(written);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          offset_r[c][d] <= '0;
          disparity_r[c][d] <= '0;
          epoch_r[c][d] <= '0;
        end else begin
          offset_r[c][d] <= offset_nxt[c][d];
          disparity_r[c][d] <= disparity_nxt[c][d];
          epoch_r[c][d] <= epoch_nxt[c][d];
        end
      end

      assign o_rl_offset[c][d] = offset_r[c][d];
      assign o_rl_epoch[c][d]  = epoch_r[c][d];

      a_disparity_in_range :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) (disparity_r[c][d] <= $signed(
          TRK_DISPARITY_W'({TRK_THRESHOLD_W{1'b1}})
      )) && (disparity_r[c][d] >= -$signed(
          TRK_DISPARITY_W'({TRK_THRESHOLD_W{1'b1}})
      )));

      a_step_bounded :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !written && !adopted |->
          (int'(offset_nxt[c][d]) - int'(offset_r[c][d]) <= int'(TRK_STEPS_MAX))
          && (int'(offset_r[c][d]) - int'(offset_nxt[c][d]) <= int'(TRK_STEPS_MAX)));

      a_frozen :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        !written && !enable_r |-> (offset_nxt[c][d] == offset_r[c][d])
          && (disparity_nxt[c][d] == disparity_r[c][d]));

      a_stale_epoch_refused :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
        adopt_r && (32'(success_channel_r) == c) && (32'(success_die_r) == d)
          && (success_epoch_r != epoch_r[c][d]) && !read_taken
          |-> (offset_nxt[c][d] == offset_r[c][d]) || written);
    end
  end

endmodule
