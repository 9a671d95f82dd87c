module cel_encoder
  import cel_pkg::*;
  import cel_enc_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic                             i_job_valid,
    output logic                             o_job_ready,
    input  cel_enc_job_t                     i_job,
    input  logic                             i_drop,
    input  logic          [      SLOT_W-1:0] i_drop_slot,
    output logic                             o_done_valid,
    input  logic                             i_done_ready,
    output cel_enc_done_t                    o_done,
    output logic                             o_rd_req_valid,
    input  logic                             i_rd_req_ready,
    output cel_axi_req_t                     o_rd_req,
    input  logic                             i_rd_valid,
    input  logic          [  AXI_DATA_W-1:0] i_rd_data,
    input  logic                             i_rd_last,
    input  logic                             i_rd_err,
    input  logic                             i_bcast_valid,
    input  cel_bcast_t                       i_bcast,
    output logic                             o_bcast_ack,
    output logic          [NUM_CHANNELS-1:0] o_cw_valid,
    input  logic          [NUM_CHANNELS-1:0] i_cw_ready,
    output cel_cw_beat_t  [NUM_CHANNELS-1:0] o_cw,
    input  logic          [NUM_CHANNELS-1:0] i_cw_sent,
    output logic                             o_ecc_corrected,
    output logic                             o_ecc_uncorrectable,
    output logic                             o_copy_corrected,
    output logic                             o_copy_failed,
    output logic          [      SLOT_W-1:0] o_copy_slot,
    output logic          [   NUM_CODES-1:0] o_copy_bad,
    output logic                             o_buf_corrected,
    output logic                             o_buf_failed
);

  cel_code_dims_t   [   NUM_CODES-1:0]              dims;
  logic             [   NUM_CODES-1:0][SHIFT_W-1:0] shift_a;
  logic             [   NUM_CODES-1:0][  ROW_W-1:0] row_mid;
  cel_enc_ctx_t     [     NUM_CTX-1:0]              ctx;
  logic             [     NUM_CTX-1:0]              dropped;
  logic             [     NUM_CTX-1:0]              sendable;
  logic             [     NUM_CTX-1:0]              cancel;

  logic                                             accept;
  logic             [       CTX_W-1:0]              accept_ctx;
  logic                                             start;
  logic                                             skip;
  logic             [       CTX_W-1:0]              event_ctx;
  logic                                             frame_valid;
  logic                                             frame_pop;
  cel_enc_frame_t                                   frame;

  logic                                             raw_valid;
  logic             [           Z-1:0]              raw_data;
  cel_enc_col_tag_t                                 raw_tag;
  logic             [ COL_BYTES_W-1:0]              raw_crc_bytes;
  logic                                             col_valid;
  logic             [           Z-1:0]              col_data;
  cel_enc_col_tag_t                                 col_tag;
  cel_col_word_t                                    col_word;
  logic                                             copy_error;
  logic                                             copy_failed;
  logic                                             copy_corrected;
  logic                                             copy_fail;
  logic             [NUM_CHANNELS-1:0]              buf_corrected;
  logic             [NUM_CHANNELS-1:0]              buf_fail;
  logic             [NUM_CHANNELS-1:0]              buf_fail_slot;
  logic                                             lookup_valid_r;
  logic             [      CODE_W-1:0]              lookup_code_r;
  logic             [       COL_W-1:0]              lookup_col_r;

  logic                                             pay_wr_valid;
  cel_enc_buf_wr_t                                  pay_wr;
  logic                                             par_wr_valid;
  cel_enc_buf_wr_t                                  par_wr;
  logic                                             commit_valid;
  cel_enc_commit_t                                  commit;

  logic             [NUM_CHANNELS-1:0]              cand_valid;
  logic             [NUM_CHANNELS-1:0]              cand_slot;
  logic             [NUM_CHANNELS-1:0]              grant_req;
  logic             [NUM_CHANNELS-1:0]              grant_slot;
  logic             [NUM_CHANNELS-1:0]              grant;
  logic             [NUM_CHANNELS-1:0]              present;
  logic             [NUM_CHANNELS-1:0]              present_slot;
  logic             [NUM_CHANNELS-1:0]              finish;
  logic             [NUM_CHANNELS-1:0]              finish_slot;

  // the column lookup starts one stage into the scrambler, so its word meets the column
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lookup_valid_r <= 1'b0;
    end else begin
      lookup_valid_r <= raw_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    lookup_code_r <= ctx[raw_tag.ctx].job.code;
    lookup_col_r  <= raw_tag.col;
  end

  // code copy and the parity-column parameters of each code
  cel_code_colmem_ecc #(
      .RD_LATENCY(COLMEM_LATENCY)
  ) u_colmem (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bcast_valid (i_bcast_valid),
      .i_bcast       (i_bcast),
      .o_bcast_ack   (o_bcast_ack),
      .i_rd_valid    (lookup_valid_r),
      .i_rd_code     (lookup_code_r),
      .i_rd_col      (lookup_col_r),
      .o_rd_word     (col_word),
      .o_rd_error    (copy_error),
      .o_rd_failed   (copy_failed),
      .o_rd_corrected(copy_corrected),
      .o_bad         (o_copy_bad),
      .o_dims        (dims)
  );

  // a bad column word fails its sector, which is then never sent
  assign copy_fail = col_valid && copy_error;

  cel_enc_codes u_codes (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_bcast_valid(i_bcast_valid),
      .i_bcast      (i_bcast),
      .o_shift_a    (shift_a),
      .o_row_mid    (row_mid)
  );

  // sector contexts
  cel_enc_ctx u_ctx (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_job_valid    (i_job_valid),
      .o_job_ready    (o_job_ready),
      .i_job          (i_job),
      .i_dims         (dims),
      .i_shift_a      (shift_a),
      .i_row_mid      (row_mid),
      .i_drop         (i_drop),
      .i_drop_slot    (i_drop_slot),
      .o_accept       (accept),
      .o_accept_ctx   (accept_ctx),
      .i_start        (start),
      .i_skip         (skip),
      .i_event_ctx    (event_ctx),
      .i_commit_valid (commit_valid),
      .i_commit       (commit),
      .i_copy_fail    (copy_fail),
      .i_copy_fail_ctx(col_tag.ctx),
      .i_buf_fail     (buf_fail),
      .i_buf_fail_slot(buf_fail_slot),
      .i_grant_req    (grant_req),
      .i_grant_slot   (grant_slot),
      .o_grant        (grant),
      .i_present      (present),
      .i_present_slot (present_slot),
      .i_finish       (finish),
      .i_finish_slot  (finish_slot),
      .i_sent         (i_cw_sent),
      .o_ctx          (ctx),
      .o_dropped      (dropped),
      .o_cand_valid   (cand_valid),
      .o_cand_slot    (cand_slot),
      .o_sendable     (sendable),
      .o_cancel       (cancel),
      .o_done_valid   (o_done_valid),
      .i_done_ready   (i_done_ready),
      .o_done         (o_done)
  );

  // payload path
  cel_enc_fetch u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_accept      (accept),
      .i_accept_ctx  (accept_ctx),
      .i_ctx         (ctx),
      .i_dropped     (dropped),
      .o_start       (start),
      .o_skip        (skip),
      .o_event_ctx   (event_ctx),
      .o_rd_req_valid(o_rd_req_valid),
      .i_rd_req_ready(i_rd_req_ready),
      .o_rd_req      (o_rd_req),
      .o_frame_valid (frame_valid),
      .i_frame_pop   (frame_pop),
      .o_frame       (frame)
  );

  cel_enc_assemble u_assemble (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_valid     (i_rd_valid),
      .i_rd_data      (i_rd_data),
      .i_rd_err       (i_rd_err),
      .i_rd_last      (i_rd_last),
      .i_frame_valid  (frame_valid),
      .i_frame        (frame),
      .o_frame_pop    (frame_pop),
      .o_col_valid    (raw_valid),
      .o_col_data     (raw_data),
      .o_col_tag      (raw_tag),
      .o_col_crc_bytes(raw_crc_bytes)
  );

  cel_enc_scramble u_scramble (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_ctx          (ctx),
      .i_col_valid    (raw_valid),
      .i_col_data     (raw_data),
      .i_col_tag      (raw_tag),
      .i_col_crc_bytes(raw_crc_bytes),
      .o_col_valid    (col_valid),
      .o_col_data     (col_data),
      .o_col_tag      (col_tag)
  );

  cel_enc_parity u_parity (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_ctx         (ctx),
      .i_col_valid   (col_valid),
      .i_col_data    (col_data),
      .i_col_tag     (col_tag),
      .i_col_word    (col_word),
      .o_pay_wr_valid(pay_wr_valid),
      .o_pay_wr      (pay_wr),
      .o_par_wr_valid(par_wr_valid),
      .o_par_wr      (par_wr),
      .o_commit_valid(commit_valid),
      .o_commit      (commit)
  );

  // per-channel output buffers and beat packers
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    cel_enc_outbuf u_outbuf (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_pay_wr_valid (pay_wr_valid && (32'(pay_wr.ctx[CTX_W-1:1]) == c)),
        .i_pay_wr       (pay_wr),
        .i_par_wr_valid (par_wr_valid && (32'(par_wr.ctx[CTX_W-1:1]) == c)),
        .i_par_wr       (par_wr),
        .i_ctx          (ctx[BUF_SLOTS*c+:BUF_SLOTS]),
        .i_cand_valid   (cand_valid[c]),
        .i_cand_slot    (cand_slot[c]),
        .i_sendable     (sendable[BUF_SLOTS*c+:BUF_SLOTS]),
        .i_cancel       (cancel[BUF_SLOTS*c+:BUF_SLOTS]),
        .o_grant_req    (grant_req[c]),
        .o_grant_slot   (grant_slot[c]),
        .i_grant        (grant[c]),
        .o_present      (present[c]),
        .o_present_slot (present_slot[c]),
        .o_finish       (finish[c]),
        .o_finish_slot  (finish_slot[c]),
        .o_ecc_corrected(buf_corrected[c]),
        .o_ecc_fail     (buf_fail[c]),
        .o_ecc_fail_slot(buf_fail_slot[c]),
        .o_cw_valid     (o_cw_valid[c]),
        .i_cw_ready     (i_cw_ready[c]),
        .o_cw           (o_cw[c])
    );
  end

  // ecc events of the code copy and the output buffers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc_corrected     <= 1'b0;
      o_ecc_uncorrectable <= 1'b0;
      o_copy_corrected    <= 1'b0;
      o_copy_failed       <= 1'b0;
      o_buf_corrected     <= 1'b0;
      o_buf_failed        <= 1'b0;
    end else begin
      o_ecc_corrected     <= copy_corrected || (buf_corrected != '0);
      o_ecc_uncorrectable <= copy_fail || (buf_fail != '0);
      o_copy_corrected    <= copy_corrected;
      o_copy_failed       <= col_valid && copy_failed;
      o_buf_corrected     <= buf_corrected != '0;
      o_buf_failed        <= buf_fail != '0;
    end
  end

  // job of the column whose code word was read
  always_ff @(posedge i_clk) begin
    o_copy_slot <= ctx[col_tag.ctx].job.slot;
  end

  if (AXI_DATA_W != Z) begin : g_bad_width
    $error("cel_encoder: one payload column per bus beat needs AXI_DATA_W == Z");
  end

  a_col_word_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      col_valid && !copy_error |-> col_word[0].valid);

endmodule
