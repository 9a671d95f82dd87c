module cel_out_check
  import cel_pkg::*;
  import cel_oc_pkg::*;
(
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_word_valid,
    output logic                              o_word_ready,
    input  cel_oc_word_t                      i_word,
    input  cel_oc_job_t                       i_job,
    input  cel_oc_dump_job_t                  i_dump_job = '0,
    input  cel_fb_llr_word_t                  i_dump = '0,
    input  logic                              i_drop,
    input  logic             [    SLOT_W-1:0] i_drop_slot,
    output logic                              o_result_valid,
    input  logic                              i_result_ready,
    output cel_oc_result_t                    o_result,
    input  logic                              i_bcast_valid,
    input  cel_bcast_t                        i_bcast,
    output logic                              o_bcast_ack,
    output logic                              o_wr_req_valid,
    input  logic                              i_wr_req_ready,
    output cel_axi_req_t                      o_wr_req,
    output logic                              o_wr_dvalid,
    input  logic                              i_wr_dready,
    output logic             [AXI_DATA_W-1:0] o_wr_data,
    output logic             [AXI_STRB_W-1:0] o_wr_strb,
    output logic                              o_wr_dlast,
    input  logic                              i_wr_resp_valid,
    output logic                              o_wr_resp_ready,
    input  logic                              i_wr_resp_err,
    input  logic                              i_wr_resp_decerr,
    output logic                              o_copy_corrected,
    output logic                              o_copy_failed,
    output logic             [ NUM_CODES-1:0] o_copy_bad,
    output logic             [    SLOT_W-1:0] o_copy_slot,
    output logic                              o_copy_frame,
    output logic             [           7:0] o_copy_rung
);

  cel_code_dims_t [      NUM_CODES-1:0] dims;

  // port stage
  logic                                 alloc;
  logic           [OC_SOFT_BYTES_W-1:0] alloc_soft_bytes;
  logic                                 seed_load;
  logic                                 alloc_ready;
  logic           [     OC_FRAME_W-1:0] alloc_frame;
  logic                                 col_rd_valid;
  logic           [         CODE_W-1:0] col_rd_code;
  logic           [          COL_W-1:0] col_rd_col;
  logic                                 col_valid;
  logic                                 col_check;
  logic           [              Z-1:0] col_data;
  cel_oc_tag_t                          col_tag;

  // checks
  logic                                 beat_valid;
  cel_oc_beat_t                         beat;
  logic                                 payload_beat_valid;
  cel_oc_beat_t                         payload_beat;
  logic                                 beat_pop;
  logic                                 crc_valid;
  logic           [     OC_FRAME_W-1:0] crc_frame;
  logic                                 crc_ok;
  logic                                 syndrome_valid;
  logic           [     OC_FRAME_W-1:0] syndrome_frame;
  logic                                 syndrome_zero;
  logic                                 syndrome_ecc;
  logic           [     OC_FRAME_W-1:0] copy_frame;

  // write side
  logic           [      OC_FRAMES-1:0] req_open;
  logic           [      OC_FRAMES-1:0] dropped;
  cel_oc_wr_ctx_t [      OC_FRAMES-1:0] wr_ctx;
  logic                                 issue;
  logic           [     OC_FRAME_W-1:0] issue_frame;
  logic                                 req_done;
  logic           [     OC_FRAME_W-1:0] req_done_frame;
  logic                                 resp;
  logic           [     OC_FRAME_W-1:0] resp_frame;
  logic                                 resp_err;

  // soft-data dump
  logic                                 dump_ready;
  logic                                 dump_idle;
  logic                                 dump_load;
  logic           [      OC_HALF_W-1:0] dump_halves;
  logic                                 dump_end;
  logic           [     OC_FRAME_W-1:0] dump_frame;
  logic                                 dump_room;
  logic                                 dump_beat_valid;
  cel_oc_beat_t                         dump_beat;

  cel_oc_input u_input (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_word_valid      (i_word_valid),
      .o_word_ready      (o_word_ready),
      .i_word            (i_word),
      .i_job             (i_job),
      .i_dump_job        (i_dump_job),
      .i_dump            (i_dump),
      .i_dims            (dims),
      .i_alloc_ready     (alloc_ready),
      .i_alloc_frame     (alloc_frame),
      .o_alloc           (alloc),
      .o_alloc_soft_bytes(alloc_soft_bytes),
      .o_seed_load       (seed_load),
      .o_col_rd_valid    (col_rd_valid),
      .o_col_rd_code     (col_rd_code),
      .o_col_rd_col      (col_rd_col),
      .o_col_valid       (col_valid),
      .o_col_check       (col_check),
      .o_col_data        (col_data),
      .o_col_tag         (col_tag),
      .i_beat_pop        (beat_pop),
      .i_dump_ready      (dump_ready),
      .i_dump_idle       (dump_idle),
      .i_dump_beat       (dump_beat_valid),
      .o_dump_load       (dump_load),
      .o_dump_halves     (dump_halves),
      .o_dump_end        (dump_end),
      .o_dump_frame      (dump_frame),
      .o_dump_room       (dump_room)
  );

  // soft-data dump packed into write beats
  cel_oc_dump u_dump (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .o_load_ready (dump_ready),
      .i_load       (dump_load),
      .i_load_llr   (i_dump.llr),
      .i_load_halves(dump_halves),
      .i_load_end   (dump_end),
      .i_load_frame (dump_frame),
      .i_room       (dump_room),
      .o_beat_valid (dump_beat_valid),
      .o_beat       (dump_beat),
      .o_idle       (dump_idle)
  );

  // re-check of H*x with the checker's own code copy
  cel_oc_syndrome u_syndrome (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_bcast_valid   (i_bcast_valid),
      .i_bcast         (i_bcast),
      .o_bcast_ack     (o_bcast_ack),
      .o_dims          (dims),
      .i_col_rd_valid  (col_rd_valid),
      .i_col_rd_code   (col_rd_code),
      .i_col_rd_col    (col_rd_col),
      .i_col_valid     (col_check),
      .i_col_data      (col_data),
      .i_col_tag       (col_tag),
      .o_syndrome_valid(syndrome_valid),
      .o_syndrome_frame(syndrome_frame),
      .o_syndrome_zero (syndrome_zero),
      .o_syndrome_ecc  (syndrome_ecc),
      .o_copy_corrected(o_copy_corrected),
      .o_copy_failed   (o_copy_failed),
      .o_copy_frame    (copy_frame),
      .o_copy_bad      (o_copy_bad)
  );

  // descramble, crc and write beats
  cel_oc_payload u_payload (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_seed_load (seed_load),
      .i_seed_die  (i_job.die),
      .i_seed_page (i_job.page),
      .i_col_valid (col_check),
      .i_col_data  (col_data),
      .i_col_tag   (col_tag),
      .o_beat_valid(payload_beat_valid),
      .o_beat      (payload_beat),
      .o_crc_valid (crc_valid),
      .o_crc_frame (crc_frame),
      .o_crc_ok    (crc_ok)
  );

  // frames in flight and their results
  cel_oc_frames u_frames (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_alloc         (alloc),
      .i_job           (i_job),
      .i_dump_job      (i_dump_job),
      .i_soft_bytes    (alloc_soft_bytes),
      .o_alloc_ready   (alloc_ready),
      .o_alloc_frame   (alloc_frame),
      .i_col_valid     (col_valid),
      .i_col_tag       (col_tag),
      .i_crc_valid     (crc_valid),
      .i_crc_frame     (crc_frame),
      .i_crc_ok        (crc_ok),
      .i_syndrome_valid(syndrome_valid),
      .i_syndrome_frame(syndrome_frame),
      .i_syndrome_zero (syndrome_zero),
      .i_syndrome_ecc  (syndrome_ecc),
      .o_req_open      (req_open),
      .o_dropped       (dropped),
      .o_wr_ctx        (wr_ctx),
      .i_issue         (issue),
      .i_issue_frame   (issue_frame),
      .i_req_done      (req_done),
      .i_req_done_frame(req_done_frame),
      .i_resp          (resp),
      .i_resp_frame    (resp_frame),
      .i_resp_err      (resp_err),
      .i_resp_decerr   (i_wr_resp_decerr),
      .i_drop          (i_drop),
      .i_drop_slot     (i_drop_slot),
      .o_result_valid  (o_result_valid),
      .i_result_ready  (i_result_ready),
      .o_result        (o_result),
      .i_lookup_frame     (copy_frame),
      .o_lookup_slot      (o_copy_slot),
      .o_lookup_page_frame(o_copy_frame),
      .o_lookup_rung      (o_copy_rung)
  );

  assign beat_valid = payload_beat_valid || dump_beat_valid;
  assign beat = dump_beat_valid ? dump_beat : payload_beat;

  cel_oc_writer u_writer (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_beat_valid    (beat_valid),
      .i_beat          (beat),
      .o_beat_pop      (beat_pop),
      .i_req_open      (req_open),
      .i_dropped       (dropped),
      .i_wr_ctx        (wr_ctx),
      .o_issue         (issue),
      .o_issue_frame   (issue_frame),
      .o_req_done      (req_done),
      .o_req_done_frame(req_done_frame),
      .o_resp          (resp),
      .o_resp_frame    (resp_frame),
      .o_resp_err      (resp_err),
      .o_wr_req_valid  (o_wr_req_valid),
      .i_wr_req_ready  (i_wr_req_ready),
      .o_wr_req        (o_wr_req),
      .o_wr_dvalid     (o_wr_dvalid),
      .i_wr_dready     (i_wr_dready),
      .o_wr_data       (o_wr_data),
      .o_wr_strb       (o_wr_strb),
      .o_wr_dlast      (o_wr_dlast),
      .i_wr_resp_valid (i_wr_resp_valid),
      .o_wr_resp_ready (o_wr_resp_ready),
      .i_wr_resp_err   (i_wr_resp_err)
  );

  a_one_beat_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(payload_beat_valid && dump_beat_valid));

  if (AXI_DATA_W != Z) begin : g_bad_width
    $error("cel_out_check: one column per write beat needs AXI_DATA_W == Z");
  end

  if (FRAME_DATA_BYTES % (OC_REQ_BEATS * OC_COL_BYTES) != 0) begin : g_bad_requests
    $error("cel_out_check: frame data must fill whole write requests");
  end

endmodule
