module cel_seq_step_hold_proof
  import cel_pkg::*;
  import cel_oc_pkg::*;
  import cel_t2_pkg::*;
  import cel_trk_pkg::*;
  import cel_log_pkg::*;
  import cel_seq_pkg::*;
(
    input cel_seq_event_t i_event,
    input cel_seq_state_t i_state,
    input cel_seq_ctx_t i_ctx,
    input logic i_active,
    input logic i_dropped,
    input logic i_ecc_failed,
    input cel_code_dims_t i_dims,
    input logic [OFFSET_W-1:0] i_rl_offset,
    input logic [TRK_EPOCH_W-1:0] i_rl_epoch,
    input logic i_out_valid,
    input logic [SLOT_W-1:0] i_out_slot,
    input logic i_out_frame,
    input logic i_out_taken,
    input logic [5:0] i_ladder,
    input logic [OFFSET_W-1:0] i_retry_table [16],
    input logic [WAIT_LIMIT_W-1:0] i_wait_limit,
    input logic [WAIT_LIMIT_W-1:0] i_skip_held,
    input logic [FRAMES_PER_SECTOR-1:0] i_done_skip_held,

    output logic o_equal,
    output logic o_identical
);

  typedef struct packed {
    logic state_write;
    cel_seq_state_t state;
    logic active_set;
    logic complete;
    cel_seq_result_t result;
    logic pending_push;
    logic pending_pop;
    logic req_write;
    cel_chan_req_t req;
    cel_fb_target_t req_target;
    logic req_withdraw;
    logic pc_push;
    cel_pc_job_t pc_job;
    logic free_push;
    logic [FB_HARD_SLOT_W-1:0] free_slot;
    logic check_req_push;
    cel_fb_rd_req_t check_req;
    logic grant_push;
    cel_seq_grant_t grant;
    logic decode_push;
    logic decode_gc;
    logic decode_retry;
    cel_seq_frame_ref_t decode_entry;
    logic t2_wait_push;
    logic recovery_issue_push;
    logic slot_wait_push;
    logic recovery_free;
    logic [FB_RECOVERY_SLOT_W-1:0] recovery_free_slot;
    logic skip_hold;
    logic skip_unhold;
    logic t2_dispatch;
    logic t2_dump;
    logic t2_cancel;
    cel_fb_soft_req_t t2_req;
    cel_t2_job_t t2_job;
    logic t2_stop;
    logic read_end;
    logic dispatch;
    logic dispatch_cancel;
    cel_fb_rd_req_t t1_req;
    cel_t1_job_t t1_job;
    logic chan_drop;
    logic [NUM_T1-1:0] t1_stop;
    logic oc_drop;
    logic unexpected;
    logic trk_read_valid;
    cel_trk_read_t trk_read;
    logic trk_success_valid;
    cel_trk_success_t trk_success;
    logic log_valid;
    cel_log_event_t log_event;
  } step_out_t;

  cel_seq_state_t state_gate;
  step_out_t      gold;
  step_out_t      gate;
  step_out_t      gold_masked;
  step_out_t      gate_masked;

  // the mutant reads the same state, but for skip_held of every frame that has ended
  always_comb begin
    state_gate = i_state;
    for (int unsigned f = 0; f < FRAMES_PER_SECTOR; f++) begin
      if (i_state.frame[f].hold.state == FS_DONE) begin
        state_gate.frame[f].hold.skip_held = i_done_skip_held[f];
      end
    end
  end

  cel_seq_step_gold u_gold (
      .i_event              (i_event),
      .i_state              (i_state),
      .i_ctx                (i_ctx),
      .i_active             (i_active),
      .i_dropped            (i_dropped),
      .i_ecc_failed         (i_ecc_failed),
      .i_dims               (i_dims),
      .i_rl_offset          (i_rl_offset),
      .i_rl_epoch           (i_rl_epoch),
      .i_out_valid          (i_out_valid),
      .i_out_slot           (i_out_slot),
      .i_out_frame          (i_out_frame),
      .i_out_taken          (i_out_taken),
      .i_ladder             (i_ladder),
      .i_retry_table        (i_retry_table),
      .i_wait_limit         (i_wait_limit),
      .i_skip_held          (i_skip_held),
      .o_state_write        (gold.state_write),
      .o_state              (gold.state),
      .o_active_set         (gold.active_set),
      .o_complete           (gold.complete),
      .o_result             (gold.result),
      .o_pending_push       (gold.pending_push),
      .o_pending_pop        (gold.pending_pop),
      .o_req_write          (gold.req_write),
      .o_req                (gold.req),
      .o_req_target         (gold.req_target),
      .o_req_withdraw       (gold.req_withdraw),
      .o_pc_push            (gold.pc_push),
      .o_pc_job             (gold.pc_job),
      .o_free_push          (gold.free_push),
      .o_free_slot          (gold.free_slot),
      .o_check_req_push     (gold.check_req_push),
      .o_check_req          (gold.check_req),
      .o_grant_push         (gold.grant_push),
      .o_grant              (gold.grant),
      .o_decode_push        (gold.decode_push),
      .o_decode_gc          (gold.decode_gc),
      .o_decode_retry       (gold.decode_retry),
      .o_decode_entry       (gold.decode_entry),
      .o_t2_wait_push       (gold.t2_wait_push),
      .o_recovery_issue_push(gold.recovery_issue_push),
      .o_slot_wait_push     (gold.slot_wait_push),
      .o_recovery_free      (gold.recovery_free),
      .o_recovery_free_slot (gold.recovery_free_slot),
      .o_skip_hold          (gold.skip_hold),
      .o_skip_unhold        (gold.skip_unhold),
      .o_t2_dispatch        (gold.t2_dispatch),
      .o_t2_dump            (gold.t2_dump),
      .o_t2_cancel          (gold.t2_cancel),
      .o_t2_req             (gold.t2_req),
      .o_t2_job             (gold.t2_job),
      .o_t2_stop            (gold.t2_stop),
      .o_read_end           (gold.read_end),
      .o_dispatch           (gold.dispatch),
      .o_dispatch_cancel    (gold.dispatch_cancel),
      .o_t1_req             (gold.t1_req),
      .o_t1_job             (gold.t1_job),
      .o_chan_drop          (gold.chan_drop),
      .o_t1_stop            (gold.t1_stop),
      .o_oc_drop            (gold.oc_drop),
      .o_unexpected         (gold.unexpected),
      .o_trk_read_valid     (gold.trk_read_valid),
      .o_trk_read           (gold.trk_read),
      .o_trk_success_valid  (gold.trk_success_valid),
      .o_trk_success        (gold.trk_success),
      .o_log_valid          (gold.log_valid),
      .o_log_event          (gold.log_event)
  );

  cel_seq_step_gate u_gate (
      .i_event              (i_event),
      .i_state              (state_gate),
      .i_ctx                (i_ctx),
      .i_active             (i_active),
      .i_dropped            (i_dropped),
      .i_ecc_failed         (i_ecc_failed),
      .i_dims               (i_dims),
      .i_rl_offset          (i_rl_offset),
      .i_rl_epoch           (i_rl_epoch),
      .i_out_valid          (i_out_valid),
      .i_out_slot           (i_out_slot),
      .i_out_frame          (i_out_frame),
      .i_out_taken          (i_out_taken),
      .i_ladder             (i_ladder),
      .i_retry_table        (i_retry_table),
      .i_wait_limit         (i_wait_limit),
      .i_skip_held          (i_skip_held),
      .o_state_write        (gate.state_write),
      .o_state              (gate.state),
      .o_active_set         (gate.active_set),
      .o_complete           (gate.complete),
      .o_result             (gate.result),
      .o_pending_push       (gate.pending_push),
      .o_pending_pop        (gate.pending_pop),
      .o_req_write          (gate.req_write),
      .o_req                (gate.req),
      .o_req_target         (gate.req_target),
      .o_req_withdraw       (gate.req_withdraw),
      .o_pc_push            (gate.pc_push),
      .o_pc_job             (gate.pc_job),
      .o_free_push          (gate.free_push),
      .o_free_slot          (gate.free_slot),
      .o_check_req_push     (gate.check_req_push),
      .o_check_req          (gate.check_req),
      .o_grant_push         (gate.grant_push),
      .o_grant              (gate.grant),
      .o_decode_push        (gate.decode_push),
      .o_decode_gc          (gate.decode_gc),
      .o_decode_retry       (gate.decode_retry),
      .o_decode_entry       (gate.decode_entry),
      .o_t2_wait_push       (gate.t2_wait_push),
      .o_recovery_issue_push(gate.recovery_issue_push),
      .o_slot_wait_push     (gate.slot_wait_push),
      .o_recovery_free      (gate.recovery_free),
      .o_recovery_free_slot (gate.recovery_free_slot),
      .o_skip_hold          (gate.skip_hold),
      .o_skip_unhold        (gate.skip_unhold),
      .o_t2_dispatch        (gate.t2_dispatch),
      .o_t2_dump            (gate.t2_dump),
      .o_t2_cancel          (gate.t2_cancel),
      .o_t2_req             (gate.t2_req),
      .o_t2_job             (gate.t2_job),
      .o_t2_stop            (gate.t2_stop),
      .o_read_end           (gate.read_end),
      .o_dispatch           (gate.dispatch),
      .o_dispatch_cancel    (gate.dispatch_cancel),
      .o_t1_req             (gate.t1_req),
      .o_t1_job             (gate.t1_job),
      .o_chan_drop          (gate.chan_drop),
      .o_t1_stop            (gate.t1_stop),
      .o_oc_drop            (gate.oc_drop),
      .o_unexpected         (gate.unexpected),
      .o_trk_read_valid     (gate.trk_read_valid),
      .o_trk_read           (gate.trk_read),
      .o_trk_success_valid  (gate.trk_success_valid),
      .o_trk_success        (gate.trk_success),
      .o_log_valid          (gate.log_valid),
      .o_log_event          (gate.log_event)
  );

  // both agree on everything but skip_held of the frames that have ended
  always_comb begin
    gold_masked = gold;
    gate_masked = gate;
    for (int unsigned f = 0; f < FRAMES_PER_SECTOR; f++) begin
      if (gold.state.frame[f].hold.state == FS_DONE) begin
        gold_masked.state.frame[f].hold.skip_held = 1'b0;
        gate_masked.state.frame[f].hold.skip_held = 1'b0;
      end
    end
  end

  assign o_equal     = (gold_masked == gate_masked);
  assign o_identical = (gold == gate);

endmodule
