module cel_log_drain
  import cel_pkg::*;
#(
    parameter  int unsigned EPOCH   = 16,
    localparam int unsigned EPOCH_W = $clog2(EPOCH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_post_valid,
    input logic [SLOT_W-1:0] i_post_slot,
    input logic              i_alloc_valid,
    input logic [SLOT_W-1:0] i_alloc_slot,

    output logic [JOB_SLOTS-1:0] o_draining,
    output logic [JOB_SLOTS-1:0] o_posted
);

  logic [  EPOCH_W-1:0] count_r;
  logic                 tick;
  logic                 epoch_r;
  logic [JOB_SLOTS-1:0] draining_r;
  logic [JOB_SLOTS-1:0] draining_nxt;
  logic [JOB_SLOTS-1:0] mark_r;
  logic [JOB_SLOTS-1:0] mark_nxt;
  logic [JOB_SLOTS-1:0] posted_r;
  logic [JOB_SLOTS-1:0] posted_nxt;

  // epoch counter
  assign tick = (count_r == EPOCH_W'(EPOCH - 1));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
      epoch_r <= 1'b0;
    end else begin
      count_r <= tick ? '0 : count_r + 1'b1;
      epoch_r <= epoch_r ^ tick;
    end
  end

  // A freed slot is marked with the epoch of its post and released at the end of the next epoch,
  // so it is held for EPOCH + 1 to 2 * EPOCH cycles. All slots due are released together, so the
  // hold needs no queue that could fill and stall the completion writer.
  always_comb begin
    draining_nxt = draining_r;
    mark_nxt = mark_r;
    posted_nxt = posted_r;

    if (tick) begin
      draining_nxt = draining_r & (epoch_r ? mark_r : ~mark_r);
    end

    if (i_alloc_valid) begin
      posted_nxt[i_alloc_slot] = 1'b0;
    end

    if (i_post_valid) begin
      draining_nxt[i_post_slot] = 1'b1;
      mark_nxt[i_post_slot] = epoch_r;
      posted_nxt[i_post_slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      draining_r <= '0;
      mark_r <= '0;
      posted_r <= '0;
    end else begin
      draining_r <= draining_nxt;
      mark_r <= mark_nxt;
      posted_r <= posted_nxt;
    end
  end

  assign o_draining = draining_r;
  assign o_posted   = posted_r;

  a_post_of_live_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_post_valid |-> !draining_r[i_post_slot] && !posted_r[i_post_slot]);

  a_alloc_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_alloc_valid |-> !draining_r[i_alloc_slot]);

  a_post_alloc_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_post_valid && i_alloc_valid |-> i_post_slot != i_alloc_slot);

  for (genvar s = 0; s < JOB_SLOTS; s++) begin : g_hold
    a_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
        draining_r[s]
    ) |-> draining_r[s] [* EPOCH]);
  end

endmodule
