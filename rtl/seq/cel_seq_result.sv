module cel_seq_result
  import cel_pkg::*;
  import cel_log_pkg::*;
  import cel_seq_pkg::*;
(
    input cel_seq_event_e              i_kind,
    input logic           [SLOT_W-1:0] i_slot,
    input logic                        i_active,
    input logic                        i_dropped,
    input logic                        i_ecc_failed,
    input cel_seq_state_t              i_state,

    output logic            o_complete,
    output cel_seq_result_t o_result
);

  localparam int unsigned FRAMES = FRAMES_PER_SECTOR;

  logic             [FRAMES-1:0] done_mask;
  logic             [FRAMES-1:0] ok_frame;
  cel_seq_outcome_e              worst;
  logic                          any_miscorrection;
  logic                          soft_refused;
  cel_log_tier_e                 tier;
  logic             [RUNG_W-1:0] last_rung;
  logic                          unused_state;

  assign unused_state = ^{i_state.base, i_state.epoch, i_state.base_valid, i_state.first_out, i_state.retries,
                          i_state.soft_count};

  // job completion once every frame is done
  always_comb begin
    worst = OUT_OK;
    any_miscorrection = 1'b0;
    soft_refused = 1'b0;
    tier = LOG_TIER_NONE;
    last_rung = '0;
    for (int unsigned i = 0; i < FRAMES; i++) begin
      done_mask[i] = (i_state.frame[i].hold.state == FS_DONE);
      if (i_state.frame[i].outcome > worst) begin
        worst = i_state.frame[i].outcome;
      end
      if (i_state.frame[i].hold.rung > last_rung) begin
        last_rung = i_state.frame[i].hold.rung;
      end
      any_miscorrection = any_miscorrection || i_state.frame[i].miscorrection;
      soft_refused = soft_refused ||
          (i_state.frame[i].dump && (i_state.frame[i].outcome == OUT_BUS_ERROR));
      if (i_state.frame[i].tier > tier) begin
        tier = i_state.frame[i].tier;
      end
      o_result.passes[i] = i_dropped ? 8'd0 : i_state.frame[i].passes;
      // corrected bits count only for a frame that ends OK
      ok_frame[i] = !i_dropped && (i_state.frame[i].outcome == OUT_OK);
      o_result.corrected_0to1[i] = ok_frame[i] ? i_state.frame[i].corrected_0to1 : 16'd0;
      o_result.corrected_1to0[i] = ok_frame[i] ? i_state.frame[i].corrected_1to0 : 16'd0;
    end
    o_complete = i_active && (i_kind != EV_JOB) && (i_kind != EV_NONE) && (&done_mask);
    o_result.slot = i_slot;
    o_result.status = i_ecc_failed ? ST_ECC_ERROR : (i_dropped ? ST_ABORTED : seq_status(worst));
    o_result.poison = !i_dropped && ((worst == OUT_UNCORRECTABLE) || soft_refused);
    o_result.tier = i_dropped ? LOG_TIER_NONE : tier;
    o_result.miscorrection = !i_dropped && any_miscorrection;
    o_result.rung = last_rung;
  end

endmodule
