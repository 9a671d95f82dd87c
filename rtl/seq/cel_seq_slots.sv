module cel_seq_slots
  import cel_pkg::*;
  import cel_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_drop,
    input logic [SLOT_W-1:0] i_drop_slot,
    input logic              i_job_taken,
    input logic [SLOT_W-1:0] i_job_slot,

    input cel_seq_event_e              i_event_kind,
    input logic           [SLOT_W-1:0] i_event_slot,
    input logic                        i_active_set,
    input logic                        i_complete,
    input logic                        i_ecc_fail,

    output logic [JOB_SLOTS-1:0] o_active,
    output logic [JOB_SLOTS-1:0] o_dropped,
    output logic [JOB_SLOTS-1:0] o_ecc_failed,

    output logic              o_drop_valid,
    output logic [SLOT_W-1:0] o_drop_slot,
    input  logic              i_take_drop
);

  localparam int unsigned DROP_GROUP_W = $clog2(DROP_GROUP);
  localparam int unsigned DROP_GROUPS_W = (DROP_GROUPS > 1) ? $clog2(DROP_GROUPS) : 1;

  logic [    JOB_SLOTS-1:0] active_r;
  logic [    JOB_SLOTS-1:0] active_nxt;
  logic [    JOB_SLOTS-1:0] dropped_r;
  logic [    JOB_SLOTS-1:0] dropped_nxt;
  logic [    JOB_SLOTS-1:0] drop_pend_r;
  logic [    JOB_SLOTS-1:0] drop_pend_nxt;
  logic [    JOB_SLOTS-1:0] ecc_failed_r;
  logic [    JOB_SLOTS-1:0] ecc_failed_nxt;
  logic                     drop_meets_job;
  logic                     drop_valid;
  logic [       SLOT_W-1:0] drop_slot;

  logic [  DROP_GROUPS-1:0] drop_group_any;
  logic [DROP_GROUPS_W-1:0] drop_group;
  logic [   DROP_GROUP-1:0] drop_group_bits;
  logic [ DROP_GROUP_W-1:0] drop_bit;

  // a drop counts for a job in the table or one being taken
  assign drop_meets_job = active_r[i_drop_slot] ||
      ((i_event_kind == EV_JOB) && (i_event_slot == i_drop_slot)) ||
      (i_job_taken && (i_job_slot == i_drop_slot));

  always_comb begin
    active_nxt = active_r;
    dropped_nxt = dropped_r;
    drop_pend_nxt = drop_pend_r;
    ecc_failed_nxt = ecc_failed_r;
    if (i_drop && drop_meets_job) begin
      dropped_nxt[i_drop_slot]   = 1'b1;
      drop_pend_nxt[i_drop_slot] = drop_pend_r[i_drop_slot] || !ecc_failed_r[i_drop_slot];
    end
    if (i_take_drop) begin
      drop_pend_nxt[drop_slot] = 1'b0;
    end
    if (i_active_set) begin
      active_nxt[i_event_slot] = 1'b1;
    end

    // a job that read a table word it cannot trust is stopped as by a drop, once
    if (i_ecc_fail) begin
      ecc_failed_nxt[i_event_slot] = 1'b1;
      dropped_nxt[i_event_slot] = 1'b1;
      drop_pend_nxt[i_event_slot] = !dropped_r[i_event_slot] || drop_pend_nxt[i_event_slot];
    end

    if (i_complete) begin
      active_nxt[i_event_slot] = 1'b0;
      dropped_nxt[i_event_slot] = 1'b0;
      drop_pend_nxt[i_event_slot] = 1'b0;
      ecc_failed_nxt[i_event_slot] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r     <= '0;
      dropped_r    <= '0;
      drop_pend_r  <= '0;
      ecc_failed_r <= '0;
    end else begin
      active_r     <= active_nxt;
      dropped_r    <= dropped_nxt;
      drop_pend_r  <= drop_pend_nxt;
      ecc_failed_r <= ecc_failed_nxt;
    end
  end

  assign o_active = active_r;
  assign o_dropped = dropped_r;
  assign o_ecc_failed = ecc_failed_r;

  // lowest slot with a drop to act on
  always_comb begin
    for (int unsigned g = 0; g < DROP_GROUPS; g++) begin
      drop_group_any[g] = |drop_pend_r[g*DROP_GROUP+:DROP_GROUP];
    end
    drop_group = '0;
    for (int g = DROP_GROUPS - 1; g >= 0; g--) begin
      if (drop_group_any[g]) begin
        drop_group = DROP_GROUPS_W'(g);
      end
    end
    drop_group_bits = drop_pend_r[drop_group*DROP_GROUP+:DROP_GROUP];
    drop_bit = '0;
    for (int b = DROP_GROUP - 1; b >= 0; b--) begin
      if (drop_group_bits[b]) begin
        drop_bit = DROP_GROUP_W'(b);
      end
    end
    drop_valid = |drop_group_any;
    drop_slot  = SLOT_W'({drop_group, drop_bit});
  end

  assign o_drop_valid = drop_valid;
  assign o_drop_slot  = drop_slot;

  a_complete_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_complete |-> active_r[i_event_slot] && i_event_kind != EV_JOB);

  a_job_free_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_job_taken |-> !active_r[i_job_slot]);

  a_drop_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (drop_pend_r & ~dropped_r) == '0);

  a_ecc_fail_of_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_ecc_fail |-> active_r[i_event_slot] && i_event_kind != EV_JOB);

  a_ecc_failed_dropped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (ecc_failed_r & ~dropped_r) == '0);

  a_take_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_take_drop |-> drop_valid);

endmodule
