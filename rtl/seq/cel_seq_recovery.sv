module cel_seq_recovery
  import cel_pkg::*;
  import cel_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [3:0] i_in_flight,
    input logic [3:0] i_share,

    input logic [JOB_SLOTS-1:0] i_dropped,

    input logic               i_wait_push,
    input cel_seq_slot_wait_t i_wait_entry,

    output logic                                        o_grant_valid,
    output cel_seq_slot_wait_t                          o_grant_entry,
    output logic                                        o_grant_reserve,
    output logic               [FB_RECOVERY_SLOT_W-1:0] o_grant_slot,
    input  logic                                        i_grant_take,

    input logic                          i_free,
    input logic [FB_RECOVERY_SLOT_W-1:0] i_free_slot,
    input logic [            CHAN_W-1:0] i_free_channel
);

  localparam int unsigned WAIT_COUNT_W = $clog2(SLOT_WAIT_DEPTH + 1);

  logic [    RECOVERY_SLOTS-1:0]                       busy_r;
  logic [    RECOVERY_SLOTS-1:0]                       busy_nxt;
  logic [  RECOVERY_COUNT_W-1:0]                       used_r;
  logic [  RECOVERY_COUNT_W-1:0]                       used_nxt;
  logic [      NUM_CHANNELS-1:0][RECOVERY_COUNT_W-1:0] chan_used_r;
  logic [      NUM_CHANNELS-1:0][RECOVERY_COUNT_W-1:0] chan_used_nxt;
  logic [FB_RECOVERY_SLOT_W-1:0]                       free_pick;
  logic                                                free_any;
  logic [                   3:0]                       limit;
  logic [                   3:0]                       share;
  logic                                                head_valid;
  logic                                                head_dropped;
  logic                                                room;
  logic                                                wait_in_ready;
  logic [      WAIT_COUNT_W-1:0]                       wait_count;
  logic                                                unused_count;

  // frames in the order they failed, each holding no buffer
  cel_fifo #(
      .WIDTH($bits(cel_seq_slot_wait_t)),
      .DEPTH(SLOT_WAIT_DEPTH)
  ) u_wait (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_wait_push),
      .o_ready(wait_in_ready),
      .i_data (i_wait_entry),
      .o_valid(head_valid),
      .i_ready(i_grant_take),
      .o_data (o_grant_entry),
      .o_count(wait_count)
  );

  assign unused_count = ^wait_count;

  // register values of 0 count as 1
  assign limit = (i_in_flight == '0) ? 4'd1 : i_in_flight;
  assign share = (i_share == '0) ? 4'd1 : i_share;

  always_comb begin
    free_pick = '0;
    free_any  = 1'b0;
    for (int s = RECOVERY_SLOTS - 1; s >= 0; s--) begin
      if (!busy_r[s]) begin
        free_pick = FB_RECOVERY_SLOT_W'(s);
        free_any  = 1'b1;
      end
    end
  end

  // the head takes the next free slot once both limits allow; a dropped head leaves without one
  assign head_dropped = i_dropped[o_grant_entry.slot];
  assign room = free_any && (32'(used_r) < 32'(limit)) &&
      (32'(chan_used_r[o_grant_entry.channel]) < 32'(share));
  assign o_grant_valid = head_valid && (head_dropped || room);
  assign o_grant_reserve = !head_dropped;
  assign o_grant_slot = free_pick;

  always_comb begin
    busy_nxt = busy_r;
    used_nxt = used_r;
    chan_used_nxt = chan_used_r;
    if (i_grant_take && o_grant_reserve) begin
      busy_nxt[free_pick] = 1'b1;
      used_nxt = used_nxt + 1'b1;
      chan_used_nxt[o_grant_entry.channel] = chan_used_nxt[o_grant_entry.channel] + 1'b1;
    end
    if (i_free) begin
      busy_nxt[i_free_slot] = 1'b0;
      used_nxt = used_nxt - 1'b1;
      chan_used_nxt[i_free_channel] = chan_used_nxt[i_free_channel] - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= '0;
      used_r      <= '0;
      chan_used_r <= '0;
    end else begin
      busy_r      <= busy_nxt;
      used_r      <= used_nxt;
      chan_used_r <= chan_used_nxt;
    end
  end

  a_wait_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wait_push |-> wait_in_ready);

  a_take_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_take |-> o_grant_valid);

  a_free_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_free |-> busy_r[i_free_slot] && chan_used_r[i_free_channel] != '0);

  a_free_not_granted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(i_free && i_grant_take && o_grant_reserve && (i_free_slot == free_pick)));

  a_used_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(used_r) == $countones(busy_r));

endmodule
