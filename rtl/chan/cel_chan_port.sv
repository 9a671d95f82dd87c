module cel_chan_port
  import cel_pkg::*;
  import cel_chan_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_chan_reset,
    input  logic            [            5:0] i_credits,
    input  logic                              i_req_valid,
    output logic                              o_req_ready,
    input  cel_chan_req_t                     i_req,
    input  cel_fb_target_t                    i_req_target,
    output logic                              o_rreq_valid,
    input  logic                              i_rreq_ready,
    output logic            [   REQ_ID_W-1:0] o_rreq_id,
    output logic            [      DIE_W-1:0] o_rreq_die,
    output logic            [           31:0] o_rreq_page,
    output logic            [   OFFSET_W-1:0] o_rreq_offset,
    output logic            [     SOFT_W-1:0] o_rreq_soft,
    input  logic                              i_rd_tvalid,
    output logic                              o_rd_tready,
    input  logic            [CHAN_DATA_W-1:0] i_rd_tdata,
    input  logic                              i_rd_tlast,
    input  logic            [   REQ_ID_W-1:0] i_rd_tid,
    input  logic            [  RD_USER_W-1:0] i_rd_tuser,
    output logic                              o_fb_valid,
    input  logic                              i_fb_ready,
    output cel_plane_word_t                   o_fb,
    output cel_fb_target_t                    o_fb_target,
    output logic                              o_plane_done_valid,
    input  logic                              i_plane_done_ready,
    output cel_plane_done_t                   o_plane_done,
    output cel_fb_target_t                    o_plane_done_target,
    input  logic                              i_drop,
    input  logic            [     SLOT_W-1:0] i_drop_slot,
    output logic                              o_drop_release,
    output logic            [     SLOT_W-1:0] o_drop_release_slot,
    input  logic                              i_cw_valid,
    output logic                              o_cw_ready,
    input  cel_cw_beat_t                      i_cw,
    output logic                              o_cw_sent,
    output logic                              o_wr_tvalid,
    input  logic                              i_wr_tready,
    output logic            [CHAN_DATA_W-1:0] o_wr_tdata,
    output logic            [CHAN_KEEP_W-1:0] o_wr_tkeep,
    output logic                              o_wr_tlast,
    output logic            [  WR_USER_W-1:0] o_wr_tuser
);


  cel_chan_entry_t                        head;
  logic            [        REQ_ID_W-1:0] head_id;
  logic            [CHAN_OUT_COUNT_W-1:0] count;
  logic            [CHAN_OUT_COUNT_W-1:0] count_nxt;
  logic                                   pop;
  logic                                   hold;
  logic                                   head_free;
  logic                                   head_owed;
  logic                                   release_valid;
  logic            [          SLOT_W-1:0] release_slot;
  logic                                   release_take;
  logic                                   report_owed;
  logic            [          SLOT_W-1:0] report_slot;

  cel_chan_req u_req (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_credits      (i_credits),
      .i_hold         (hold),
      .i_req_valid    (i_req_valid),
      .o_req_ready    (o_req_ready),
      .i_req          (i_req),
      .i_req_target   (i_req_target),
      .o_rreq_valid   (o_rreq_valid),
      .i_rreq_ready   (i_rreq_ready),
      .o_rreq_id      (o_rreq_id),
      .o_rreq_die     (o_rreq_die),
      .o_rreq_page    (o_rreq_page),
      .o_rreq_offset  (o_rreq_offset),
      .o_rreq_soft    (o_rreq_soft),
      .i_drop         (i_drop),
      .i_drop_slot    (i_drop_slot),
      .i_pop          (pop),
      .i_head_free    (head_free),
      .o_head_owed    (head_owed),
      .o_release_valid(release_valid),
      .o_release_slot (release_slot),
      .i_release_take (release_take),
      .i_report_owed  (report_owed),
      .i_report_slot  (report_slot),
      .o_head         (head),
      .o_head_id      (head_id),
      .o_count        (count),
      .o_count_nxt    (count_nxt)
  );

  cel_chan_rd u_rd (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_chan_reset       (i_chan_reset),
      .i_head             (head),
      .i_head_id          (head_id),
      .i_count            (count),
      .i_count_nxt        (count_nxt),
      .o_pop              (pop),
      .o_hold             (hold),
      .o_head_free        (head_free),
      .i_head_owed        (head_owed),
      .i_release_valid    (release_valid),
      .i_release_slot     (release_slot),
      .o_release_take     (release_take),
      .o_report_owed      (report_owed),
      .o_report_slot      (report_slot),
      .i_rd_tvalid        (i_rd_tvalid),
      .o_rd_tready        (o_rd_tready),
      .i_rd_tdata         (i_rd_tdata),
      .i_rd_tlast         (i_rd_tlast),
      .i_rd_tid           (i_rd_tid),
      .i_rd_tuser         (i_rd_tuser),
      .o_fb_valid         (o_fb_valid),
      .i_fb_ready         (i_fb_ready),
      .o_fb               (o_fb),
      .o_fb_target        (o_fb_target),
      .o_plane_done_valid (o_plane_done_valid),
      .i_plane_done_ready (i_plane_done_ready),
      .o_plane_done       (o_plane_done),
      .o_plane_done_target(o_plane_done_target),
      .o_drop_release     (o_drop_release),
      .o_drop_release_slot(o_drop_release_slot)
  );

  // encoded data, a registered pass-through that a channel reset never touches
  cel_chan_wr u_wr (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_cw_valid (i_cw_valid),
      .o_cw_ready (o_cw_ready),
      .i_cw       (i_cw),
      .o_cw_sent  (o_cw_sent),
      .o_wr_tvalid(o_wr_tvalid),
      .i_wr_tready(i_wr_tready),
      .o_wr_tdata (o_wr_tdata),
      .o_wr_tkeep (o_wr_tkeep),
      .o_wr_tlast (o_wr_tlast),
      .o_wr_tuser (o_wr_tuser)
  );

  a_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_req_ready |-> 32'(count) < 32'(i_credits));

endmodule
