module cel_fb_slots
  import cel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [FB_HARD_COUNT_W-1:0] i_share,

    input  logic [  NUM_CHANNELS-1:0]             i_bind_req,
    input  logic [  NUM_CHANNELS-1:0][SLOT_W-1:0] i_bind_job,
    output logic [  NUM_CHANNELS-1:0]             o_bind_grant,
    output logic [FB_HARD_SLOT_W-1:0]             o_bind_slot,

    input logic [HARD_SLOTS-1:0] i_free,

    output logic         o_bind_valid,
    input  logic         i_bind_ready,
    output cel_fb_bind_t o_bind,

    output logic [HARD_SLOTS-1:0] o_free_map
);

  logic         [     HARD_SLOTS-1:0] free_r;
  logic         [     HARD_SLOTS-1:0] free_nxt;
  logic                               report_valid_r;
  logic                               report_valid_nxt;
  cel_fb_bind_t                       report_r;
  cel_fb_bind_t                       report_nxt;

  logic         [     HARD_SLOTS-1:0] lowest_free;
  logic                               can_bind;
  logic         [   NUM_CHANNELS-1:0] pick;
  logic         [         SLOT_W-1:0] picked_job;

  // slots bound per channel, against the share
  logic         [         CHAN_W-1:0] owner_r          [  HARD_SLOTS];
  logic         [FB_HARD_COUNT_W-1:0] held_r           [NUM_CHANNELS];
  logic         [FB_HARD_COUNT_W-1:0] held_nxt         [NUM_CHANNELS];
  logic         [FB_HARD_COUNT_W-1:0] released         [NUM_CHANNELS];
  logic         [   NUM_CHANNELS-1:0] below_share;
  logic         [   NUM_CHANNELS-1:0] bind_req;
  logic         [         CHAN_W-1:0] picked_channel;
  logic         [FB_HARD_COUNT_W-1:0] bound_total;

  // lowest free slot
  assign lowest_free = free_r & (~free_r + 1'b1);

  always_comb begin
    o_bind_slot = '0;
    for (int unsigned s = 0; s < HARD_SLOTS; s++) begin
      if (lowest_free[s]) begin
        o_bind_slot = FB_HARD_SLOT_W'(s);
      end
    end
  end

  // A channel at its share waits even while other slots are free, so that a channel whose
  // planes wait long for an engine cannot take the slots of the others.
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      below_share[c] = (held_r[c] < i_share);
    end
  end

  assign bind_req = i_bind_req & below_share;

  // one binding a cycle, channels in turn
  assign can_bind = (free_r != '0) && (!report_valid_r || i_bind_ready);

  cel_fb_rr_arb #(
      .N(NUM_CHANNELS)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (bind_req),
      .i_advance(can_bind),
      .o_grant  (pick)
  );

  assign o_bind_grant = can_bind ? pick : '0;

  always_comb begin
    picked_job = '0;
    picked_channel = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (pick[c]) begin
        picked_job = i_bind_job[c];
        picked_channel = CHAN_W'(c);
      end
    end
  end

  // slots given back per channel, from the owner of each freed slot
  always_comb begin
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      released[c] = '0;
      for (int unsigned s = 0; s < HARD_SLOTS; s++) begin
        if (i_free[s] && (32'(owner_r[s]) == c)) begin
          released[c] = released[c] + 1'b1;
        end
      end
      held_nxt[c] = held_r[c] + FB_HARD_COUNT_W'(o_bind_grant[c]) - released[c];
    end
  end

  always_comb begin
    free_nxt         = free_r | i_free;
    report_valid_nxt = report_valid_r && !i_bind_ready;
    report_nxt       = report_r;
    if (o_bind_grant != '0) begin
      free_nxt             = (free_r & ~lowest_free) | i_free;
      report_valid_nxt     = 1'b1;
      report_nxt.slot      = picked_job;
      report_nxt.hard_slot = o_bind_slot;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      free_r         <= '1;
      report_valid_r <= 1'b0;
      report_r       <= '0;
      held_r         <= '{default: '0};
    end else begin
      free_r         <= free_nxt;
      report_valid_r <= report_valid_nxt;
      report_r       <= report_nxt;
      held_r         <= held_nxt;
    end
  end

  // the owner of a free slot is never read
  always_ff @(posedge i_clk) begin
    for (int unsigned s = 0; s < HARD_SLOTS; s++) begin
      if ((o_bind_grant != '0) && lowest_free[s]) begin
        owner_r[s] <= picked_channel;
      end
    end
  end

  assign o_bind_valid = report_valid_r;
  assign o_bind = report_r;
  assign o_free_map = free_r;

  a_free_only_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_free & free_r) == '0);

  a_bind_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_bind_grant));

  always_comb begin
    bound_total = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      bound_total = bound_total + held_r[c];
    end
  end

  a_held_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(bound_total) == HARD_SLOTS - $countones(
      free_r
  ));

  a_bind_below_share :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_bind_grant & ~below_share) == '0);

  a_report_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bind_valid && !i_bind_ready |=> o_bind_valid && $stable(
      o_bind
  ));

endmodule
