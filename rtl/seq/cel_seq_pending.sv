module cel_seq_pending
  import cel_pkg::*;
  import cel_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic              i_push,
    output logic              o_push_ready,
    input  logic [SLOT_W-1:0] i_push_slot,

    output logic              o_valid,
    input  logic              i_pop,
    output logic [SLOT_W-1:0] o_slot,
    output logic              o_lost,

    output logic o_head_failed,
    input  logic i_discard_ok,
    output logic o_corrected,
    output logic o_failed
);

  localparam int unsigned COUNT_W = $clog2(PENDING_DEPTH + 1);

  logic               fifo_valid;
  logic               fifo_pop;
  logic [ SLOT_W-1:0] fifo_slot;
  logic               fifo_corrected;
  logic               fifo_failed;
  logic [COUNT_W-1:0] fifo_count;
  logic               discard;
  logic               good_pop;

  // slots of the entries in the queue, and of the entry being recovered
  logic [ SLOT_W-1:0] queue_sum_r;
  logic [ SLOT_W-1:0] queue_sum_nxt;
  logic               lost_r;
  logic               lost_nxt;
  logic [ SLOT_W-1:0] lost_sum_r;
  logic [ SLOT_W-1:0] lost_sum_nxt;
  logic [COUNT_W-1:0] behind_r;
  logic [COUNT_W-1:0] behind_nxt;
  logic               lost_ready;

  cel_fifo_ecc #(
      .WIDTH        (SLOT_W),
      .DEPTH        (PENDING_DEPTH),
      .FLOP_MAX_BITS(PENDING_FLOP_MAX_BITS)
  ) u_fifo (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (i_push),
      .o_ready        (o_push_ready),
      .i_data         (i_push_slot),
      .o_valid        (fifo_valid),
      .i_ready        (fifo_pop),
      .o_data         (fifo_slot),
      .o_corrected    (fifo_corrected),
      .o_uncorrectable(fifo_failed),
      .o_count        (fifo_count)
  );

  // An entry that cannot be corrected is taken off the queue here. Its slot is the sum (xor) of
  // the queue less the entries behind it, so it is known once those have left, and it is then
  // offered ahead of the queue for its job to be ended.
  assign lost_ready = lost_r && (behind_r == '0);
  assign discard = fifo_failed && i_discard_ok;
  assign good_pop = i_pop && !lost_ready;
  assign fifo_pop = good_pop || discard;

  assign o_valid = lost_ready || (fifo_valid && !fifo_failed);
  assign o_slot = lost_ready ? lost_sum_r : fifo_slot;
  assign o_lost = lost_ready;
  assign o_head_failed = fifo_failed;
  assign o_corrected = good_pop && fifo_corrected;
  assign o_failed = discard;

  always_comb begin
    queue_sum_nxt = queue_sum_r;
    lost_nxt = lost_r;
    lost_sum_nxt = lost_sum_r;
    behind_nxt = behind_r;

    if (i_push) begin
      queue_sum_nxt = queue_sum_nxt ^ i_push_slot;
    end
    if (good_pop) begin
      queue_sum_nxt = queue_sum_nxt ^ fifo_slot;
      if (lost_r) begin
        lost_sum_nxt = lost_sum_r ^ fifo_slot;
        behind_nxt   = behind_r - 1'b1;
      end
    end
    if (i_pop && lost_ready) begin
      queue_sum_nxt = queue_sum_nxt ^ lost_sum_r;
      lost_nxt = 1'b0;
    end
    if (discard) begin
      lost_nxt = 1'b1;
      lost_sum_nxt = queue_sum_r;
      behind_nxt = fifo_count - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_sum_r <= '0;
      lost_r      <= 1'b0;
      lost_sum_r  <= '0;
      behind_r    <= '0;
    end else begin
      queue_sum_r <= queue_sum_nxt;
      lost_r      <= lost_nxt;
      lost_sum_r  <= lost_sum_nxt;
      behind_r    <= behind_nxt;
    end
  end

  // one entry is recovered at a time
  a_one_lost :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) discard |-> !lost_r);

  a_pop_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> o_valid);

  a_behind_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_r |-> 32'(behind_r) <= 32'(fifo_count));

endmodule
