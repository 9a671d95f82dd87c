module cel_seq_t2_port
  import cel_pkg::*;
  import cel_t2_pkg::*;
  import cel_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_reserve,
    input  logic i_cancel,
    output logic o_available,

    input logic             i_dispatch,
    input cel_fb_soft_req_t i_dispatch_req,
    input cel_t2_job_t      i_dispatch_job,
    input logic             i_dispatch_frame,
    input logic             i_dispatch_dump,

    output logic o_held_frame,

    input logic i_hold,
    input logic i_unhold,
    output logic [WAIT_LIMIT_W-1:0] o_hold_count,

    output logic             o_fb_req_valid,
    input  logic             i_fb_req_ready,
    output cel_fb_soft_req_t o_fb_req,
    input  logic             i_fb_valid,
    output logic             o_fb_ready,
    input  cel_fb_llr_word_t i_fb,

    output logic             o_load_valid,
    input  logic             i_load_ready,
    output cel_t2_job_t      o_load_job,
    output cel_fb_llr_word_t o_load_word,

    input  logic              i_stop,
    output logic              o_stop,
    output logic [SLOT_W-1:0] o_stop_slot,

    output logic             o_dump_valid,
    input  logic             i_dump_ready,
    output cel_fb_llr_word_t o_dump,

    input logic i_result_taken,
    input logic i_unload_end
);

  logic                                held_r;
  logic                                loading_r;
  logic                                resulted_r;
  logic                                req_valid_r;
  cel_fb_soft_req_t                    req_r;
  cel_t2_job_t                         job_r;
  logic                                frame_r;
  logic                                dump_r;
  logic                                dump_taken;
  logic                                stop_r;
  logic             [WAIT_LIMIT_W-1:0] hold_r;
  logic                                word_taken;

  assign o_available = !held_r;
  assign o_held_frame = frame_r;
  assign o_hold_count = hold_r;

  assign o_fb_req_valid = req_valid_r;
  assign o_fb_req = req_r;

  // load words pass straight through with the held context, dump words go to the checker
  assign o_load_valid = loading_r && !dump_r && i_fb_valid;
  assign o_dump_valid = loading_r && dump_r && i_fb_valid;
  assign o_fb_ready = loading_r && (dump_r ? i_dump_ready : i_load_ready);
  assign o_load_job = job_r;
  assign o_load_word = i_fb;
  assign o_dump = i_fb;
  assign word_taken = (o_load_valid && i_load_ready) || (o_dump_valid && i_dump_ready);
  assign dump_taken = o_dump_valid && i_dump_ready && i_fb.last;

  // a stop is repeated until the result, since the engine ignores it before the first word
  assign o_stop = stop_r;
  assign o_stop_slot = job_r.slot;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r      <= 1'b0;
      loading_r   <= 1'b0;
      resulted_r  <= 1'b0;
      req_valid_r <= 1'b0;
      stop_r      <= 1'b0;
      hold_r      <= '0;
      dump_r      <= 1'b0;
    end else begin
      if (i_reserve) begin
        held_r <= 1'b1;
      end else if (i_cancel || i_unload_end || dump_taken) begin
        held_r <= 1'b0;
      end
      if (i_dispatch) begin
        dump_r      <= i_dispatch_dump;
        req_valid_r <= 1'b1;
        loading_r   <= 1'b1;
        resulted_r  <= 1'b0;
      end else begin
        if (o_fb_req_valid && i_fb_req_ready) begin
          req_valid_r <= 1'b0;
        end
        if (word_taken && i_fb.last) begin
          loading_r <= 1'b0;
        end
        if (i_result_taken) begin
          resulted_r <= 1'b1;
        end
      end
      if (i_result_taken || i_dispatch) begin
        stop_r <= 1'b0;
      end else if (i_stop) begin
        stop_r <= 1'b1;
      end
      hold_r <= hold_r + WAIT_LIMIT_W'(i_hold) - WAIT_LIMIT_W'(i_unhold);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_dispatch) begin
      req_r   <= i_dispatch_req;
      job_r   <= i_dispatch_job;
      frame_r <= i_dispatch_frame;
    end
  end

  a_reserve_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reserve |-> !held_r);

  a_dispatch_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dispatch || i_cancel |-> held_r && !loading_r && !req_valid_r);

  a_result_after_load :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_result_taken |-> held_r && !loading_r && !resulted_r);

  a_unload_after_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_unload_end |-> held_r && resulted_r && !dump_r);

  a_dump_no_engine :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      dump_r |-> !i_result_taken && !i_unload_end && !i_stop);

  a_stop_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_stop |-> held_r);

  a_hold_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(hold_r) <= HARD_SLOTS && !(i_unhold && hold_r == '0 && !i_hold));

  a_request_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fb_req_valid && !i_fb_req_ready |=> o_fb_req_valid && $stable(
      o_fb_req
  ));

endmodule
