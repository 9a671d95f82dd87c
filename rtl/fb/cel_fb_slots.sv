module cel_fb_slots
  import cel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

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

  logic         [  HARD_SLOTS-1:0] free_r;
  logic         [  HARD_SLOTS-1:0] free_nxt;
  logic                            report_valid_r;
  logic                            report_valid_nxt;
  cel_fb_bind_t                    report_r;
  cel_fb_bind_t                    report_nxt;

  logic         [  HARD_SLOTS-1:0] lowest_free;
  logic                            can_bind;
  logic         [NUM_CHANNELS-1:0] pick;
  logic         [      SLOT_W-1:0] picked_job;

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

  // one binding a cycle, channels in turn
  assign can_bind = (free_r != '0) && (!report_valid_r || i_bind_ready);

  cel_fb_rr_arb #(
      .N(NUM_CHANNELS)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_bind_req),
      .i_advance(can_bind),
      .o_grant  (pick)
  );

  assign o_bind_grant = can_bind ? pick : '0;

  always_comb begin
    picked_job = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (pick[c]) begin
        picked_job = i_bind_job[c];
      end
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
    end else begin
      free_r         <= free_nxt;
      report_valid_r <= report_valid_nxt;
      report_r       <= report_nxt;
    end
  end

  assign o_bind_valid = report_valid_r;
  assign o_bind = report_r;
  assign o_free_map = free_r;

  a_free_only_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_free & free_r) == '0);

  a_bind_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_bind_grant));

  a_report_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_bind_valid && !i_bind_ready |=> o_bind_valid && $stable(
      o_bind
  ));

endmodule
