module cel_seq_check_mux
  import cel_pkg::*;
  import cel_oc_pkg::*;
  import cel_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic                               i_grant_valid,
    input  cel_seq_grant_t                     i_grant,
    output logic           [CHECK_GRANT_W-1:0] o_grant_count,

    input  logic         i_fb_valid,
    output logic         o_fb_ready,
    input  cel_fb_word_t i_fb,

    input  logic [NUM_T1-1:0]             i_unload_valid,
    output logic [NUM_T1-1:0]             o_unload_ready,
    input  logic [NUM_T1-1:0][     Z-1:0] i_unload_data,
    input  logic [NUM_T1-1:0]             i_unload_last,
    input  logic [NUM_T1-1:0][SLOT_W-1:0] i_unload_slot,

    input  logic              i_t2_unload_valid,
    output logic              o_t2_unload_ready,
    input  logic [     Z-1:0] i_t2_unload_data,
    input  logic              i_t2_unload_last,
    input  logic [SLOT_W-1:0] i_t2_unload_slot,
    input  logic              i_t2_unload_ecc,

    input  logic             i_dump_valid,
    output logic             o_dump_ready,
    input  cel_fb_llr_word_t i_dump,

    output logic             o_word_valid,
    input  logic             i_word_ready,
    output cel_oc_word_t     o_word,
    output cel_oc_job_t      o_job,
    output cel_oc_dump_job_t o_dump_job,
    output cel_fb_llr_word_t o_dump
);

  logic                        grant_in_ready;
  logic                        head_valid;
  cel_seq_grant_t              head;
  logic                        source_valid;
  logic                        source_ready;
  logic                        source_last;
  logic           [     Z-1:0] source_data;
  logic                        source_ecc;
  logic           [SLOT_W-1:0] source_slot;
  logic                        frame_end;
  logic                        unused_col;

  // frames in the order the checker takes them
  cel_fifo #(
      .WIDTH($bits(cel_seq_grant_t)),
      .DEPTH(CHECK_GRANTS)
  ) u_grants (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_grant_valid),
      .o_ready(grant_in_ready),
      .i_data (i_grant),
      .o_valid(head_valid),
      .i_ready(frame_end),
      .o_data (head),
      .o_count(o_grant_count)
  );

  // source of the head frame
  always_comb begin
    if (head.dump) begin
      source_valid = i_dump_valid;
      source_last  = i_dump.last;
      source_data  = '0;
      source_ecc   = i_dump.ecc_fail;
      source_slot  = head.job.slot;
    end else if (head.bypass) begin
      source_valid = i_fb_valid;
      source_last  = i_fb.last;
      source_data  = i_fb.data;
      source_ecc   = i_fb.ecc_fail;
      source_slot  = head.job.slot;
    end else if (head.tier2) begin
      source_valid = i_t2_unload_valid;
      source_last  = i_t2_unload_last;
      source_data  = i_t2_unload_data;
      source_ecc   = i_t2_unload_ecc;
      source_slot  = i_t2_unload_slot;
    end else begin
      source_valid = i_unload_valid[head.engine];
      source_last  = i_unload_last[head.engine];
      source_data  = i_unload_data[head.engine];
      source_ecc   = 1'b0;
      source_slot  = i_unload_slot[head.engine];
    end
  end

  // a frame that is not checked is drained here
  assign source_ready = head_valid && (!head.forward || i_word_ready);
  assign frame_end = source_valid && source_ready && source_last;

  assign o_dump_ready = source_ready && head.dump;
  assign o_fb_ready = source_ready && !head.dump && head.bypass;
  always_comb begin
    o_unload_ready = '0;
    o_unload_ready[head.engine] = source_ready && !head.dump && !head.bypass && !head.tier2;
  end

  assign o_t2_unload_ready = source_ready && !head.dump && !head.bypass && head.tier2;

  assign o_word_valid = head_valid && head.forward && source_valid;
  assign o_word.last = source_last;
  assign o_word.ecc_fail = source_ecc;
  assign o_word.data = source_data;
  assign o_job = head.job;
  assign o_dump_job.dump = head.dump;
  assign o_dump_job.soft_addr = head.soft_addr;
  assign o_dump = i_dump;

  assign unused_col = ^i_fb.col;

  a_grant_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_grant_valid |-> grant_in_ready);

  a_unload_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      source_valid && source_ready |-> source_slot == head.job.slot);

  a_word_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_word_valid && !i_word_ready |=> o_word_valid && $stable(
      o_word
  ) && $stable(
      o_job
  ));

  a_idle_sources :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !head_valid |-> !o_fb_ready && o_unload_ready == '0 && !o_t2_unload_ready && !o_dump_ready);

  a_dump_forward :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) head_valid && head.dump |-> head.forward);

endmodule
