module cel_job_mgr
  import cel_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  cel_job_cfg_t                     i_cfg,
    output cel_job_status_t                  o_status,
    input  cel_abort_cmd_t                   i_abort,
    output logic            [           3:0] o_irq_events,
    input  logic            [ NUM_CODES-1:0] i_code_enabled,
    input  cel_code_dims_t                   i_code_dims          [NUM_CODES],
    output logic                             o_inuse_inc,
    output logic            [    CODE_W-1:0] o_inuse_inc_code,
    output logic                             o_inuse_dec,
    output logic            [    CODE_W-1:0] o_inuse_dec_code,
    output logic                             o_rd_req_valid,
    input  logic                             i_rd_req_ready,
    output cel_axi_req_t                     o_rd_req,
    input  logic                             i_rd_valid,
    input  logic            [AXI_DATA_W-1:0] i_rd_data,
    input  logic                             i_rd_last,
    input  logic                             i_rd_err,
    output logic                             o_wr_req_valid,
    input  logic                             i_wr_req_ready,
    output cel_axi_req_t                     o_wr_req,
    output logic                             o_wr_dvalid,
    input  logic                             i_wr_dready,
    output logic            [AXI_DATA_W-1:0] o_wr_data,
    output logic            [AXI_STRB_W-1:0] o_wr_strb,
    output logic                             o_wr_dlast,
    input  logic                             i_wr_resp_valid,
    output logic                             o_wr_resp_ready,
    input  logic                             i_wr_resp_err,
    output logic                             o_enc_job_valid,
    input  logic                             i_enc_job_ready,
    output cel_enc_job_t                     o_enc_job,
    output logic                             o_enc_drop,
    output logic            [    SLOT_W-1:0] o_enc_drop_slot,
    input  logic                             i_enc_done_valid,
    output logic                             o_enc_done_ready,
    input  cel_enc_done_t                    i_enc_done,
    output logic                             o_rd_job_valid,
    input  logic                             i_rd_job_ready,
    output cel_read_job_t                    o_rd_job,
    output logic                             o_rd_drop,
    output logic            [    SLOT_W-1:0] o_rd_drop_slot,
    input  logic                             i_rd_result_valid,
    output logic                             o_rd_result_ready,
    input  cel_result_t                      i_rd_result,
    output logic                             o_ecc_corrected,
    output logic                             o_ecc_uncorrectable,
    output logic                             o_entry_ecc_corrected,
    output logic                             o_entry_ecc_failed,
    output logic            [    SLOT_W-1:0] o_entry_ecc_slot,
    output logic                             o_stamp_ecc_corrected,
    output logic                             o_stamp_ecc_failed,
    output logic                             o_end_valid,
    output logic            [    SLOT_W-1:0] o_end_slot,
    output cel_status_e                      o_end_status,
    output logic            [           7:0] o_end_rung,
    output logic                             o_end_write,
    input  logic            [    SLOT_W-1:0] i_log_slot,
    output logic            [          15:0] o_log_tag,
    output logic                             o_post_valid,
    output logic            [    SLOT_W-1:0] o_post_slot,
    output logic                             o_alloc_valid,
    output logic            [    SLOT_W-1:0] o_alloc_slot,
    input  logic            [ JOB_SLOTS-1:0] i_slot_draining
);

  // table ecc
  logic                          entry_ecc_corrected;
  logic                          entry_ecc_fail;
  logic          [   SLOT_W-1:0] entry_ecc_slot;
  logic                          stamp_ecc_corrected;
  logic                          table_ecc_fail;
  logic                          stamp_ecc_fail;
  logic                          end_valid;
  logic          [   SLOT_W-1:0] end_slot;
  cel_status_e                   end_status;
  logic          [          7:0] end_rung;
  logic                          end_write;

  // fetch to check
  logic                          desc_valid;
  logic                          desc_ready;
  cel_desc_t                     desc;
  logic                          desc_gc;

  // check to table
  logic                          acc_valid;
  logic                          acc_ready;
  cel_desc_t                     acc_desc;
  logic                          acc_gc;
  cel_status_e                   acc_status;

  // table and dispatch
  logic                          push_valid;
  logic                          push_read;
  cel_read_job_t                 push_job;
  logic          [JOB_SLOTS-1:0] killed;
  logic          [JOB_SLOTS-1:0] queued_write;
  logic          [JOB_SLOTS-1:0] queued_read;
  logic          [JOB_SLOTS-1:0] linked;
  logic                          enc_handed;
  logic          [   SLOT_W-1:0] enc_slot;
  logic                          rd_handed;
  logic          [   SLOT_W-1:0] rd_slot;

  // table and completion writer
  logic                          cq_valid;
  logic                          cq_ready;
  cel_result_t                   cq;
  logic          [   SLOT_W-1:0] lookup_slot;
  logic          [         15:0] lookup_tag;
  logic                          lookup_gc;
  logic                          post_valid;
  logic          [   SLOT_W-1:0] post_slot;

  logic                          host_fatal;
  logic                          gc_fatal;
  logic                          cpl_posted;
  logic                          cpl_fatal;

  cel_job_fetch u_fetch (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_host        (i_cfg.host),
      .i_gc          (i_cfg.gc),
      .i_gc_guard    (i_cfg.gc_guard),
      .o_host_head   (o_status.host_head),
      .o_gc_head     (o_status.gc_head),
      .o_host_halted (o_status.host_halted),
      .o_gc_halted   (o_status.gc_halted),
      .o_host_fatal  (host_fatal),
      .o_gc_fatal    (gc_fatal),
      .o_rd_req_valid(o_rd_req_valid),
      .i_rd_req_ready(i_rd_req_ready),
      .o_rd_req      (o_rd_req),
      .i_rd_valid    (i_rd_valid),
      .i_rd_data     (i_rd_data),
      .i_rd_last     (i_rd_last),
      .i_rd_err      (i_rd_err),
      .o_desc_valid  (desc_valid),
      .i_desc_ready  (desc_ready),
      .o_desc        (desc),
      .o_desc_gc     (desc_gc)
  );

  cel_job_check u_check (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_valid       (desc_valid),
      .o_ready       (desc_ready),
      .i_desc        (desc),
      .i_gc          (desc_gc),
      .i_code_enabled(i_code_enabled),
      .i_code_dims   (i_code_dims),
      .o_valid       (acc_valid),
      .i_ready       (acc_ready),
      .o_desc        (acc_desc),
      .o_gc          (acc_gc),
      .o_status      (acc_status)
  );

  cel_job_table u_table (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_timeout_prescale(i_cfg.timeout_prescale),
      .i_timeout_host    (i_cfg.timeout_host),
      .i_timeout_gc      (i_cfg.timeout_gc),
      .i_abort           (i_abort),
      .i_acc_valid       (acc_valid),
      .o_acc_ready       (acc_ready),
      .i_acc_desc        (acc_desc),
      .i_acc_gc          (acc_gc),
      .i_acc_status      (acc_status),
      .i_code_enabled    (i_code_enabled),
      .o_inuse_inc       (o_inuse_inc),
      .o_inuse_inc_code  (o_inuse_inc_code),
      .o_inuse_dec       (o_inuse_dec),
      .o_inuse_dec_code  (o_inuse_dec_code),
      .i_slot_draining   (i_slot_draining),
      .o_alloc_valid     (o_alloc_valid),
      .o_alloc_slot      (o_alloc_slot),
      .o_push_valid      (push_valid),
      .o_push_read       (push_read),
      .o_push_job        (push_job),
      .o_killed          (killed),
      .o_queued_write    (queued_write),
      .o_queued_read     (queued_read),
      .i_linked          (linked),
      .i_enc_handed      (enc_handed),
      .i_enc_slot        (enc_slot),
      .i_rd_handed       (rd_handed),
      .i_rd_slot         (rd_slot),
      .o_enc_drop        (o_enc_drop),
      .o_enc_drop_slot   (o_enc_drop_slot),
      .i_enc_done_valid  (i_enc_done_valid),
      .o_enc_done_ready  (o_enc_done_ready),
      .i_enc_done        (i_enc_done),
      .o_rd_drop         (o_rd_drop),
      .o_rd_drop_slot    (o_rd_drop_slot),
      .i_rd_result_valid (i_rd_result_valid),
      .o_rd_result_ready (o_rd_result_ready),
      .i_rd_result       (i_rd_result),
      .o_cq_valid        (cq_valid),
      .i_cq_ready        (cq_ready),
      .o_cq              (cq),
      .i_post_valid      (post_valid),
      .i_post_slot       (post_slot),
      .i_lookup_slot     (lookup_slot),
      .o_lookup_tag      (lookup_tag),
      .o_lookup_gc       (lookup_gc),
      .i_log_slot        (i_log_slot),
      .o_log_tag         (o_log_tag),
      .o_jobs_active     (o_status.jobs_active),
      .i_entry_ecc_fail  (entry_ecc_fail),
      .i_entry_ecc_slot  (entry_ecc_slot),
      .o_ecc_corrected   (stamp_ecc_corrected),
      .o_ecc_fail        (table_ecc_fail),
      .o_stamp_ecc_fail  (stamp_ecc_fail),
      .o_end_valid       (end_valid),
      .o_end_slot        (end_slot),
      .o_end_status      (end_status),
      .o_end_rung        (end_rung),
      .o_end_write       (end_write)
  );

  cel_job_dispatch u_dispatch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_push_valid     (push_valid),
      .i_push_read      (push_read),
      .i_push_job       (push_job),
      .i_killed         (killed),
      .i_queued_write   (queued_write),
      .i_queued_read    (queued_read),
      .o_linked         (linked),
      .o_enc_handed     (enc_handed),
      .o_enc_slot       (enc_slot),
      .o_rd_handed      (rd_handed),
      .o_rd_slot        (rd_slot),
      .o_enc_job_valid  (o_enc_job_valid),
      .i_enc_job_ready  (i_enc_job_ready),
      .o_enc_job        (o_enc_job),
      .o_rd_job_valid   (o_rd_job_valid),
      .i_rd_job_ready   (i_rd_job_ready),
      .o_rd_job         (o_rd_job),
      .o_ecc_corrected  (entry_ecc_corrected),
      .o_ecc_fail       (entry_ecc_fail),
      .o_ecc_fail_slot  (entry_ecc_slot)
  );

  // table ecc and failed-end events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc_corrected       <= 1'b0;
      o_ecc_uncorrectable   <= 1'b0;
      o_entry_ecc_corrected <= 1'b0;
      o_entry_ecc_failed    <= 1'b0;
      o_stamp_ecc_corrected <= 1'b0;
      o_stamp_ecc_failed    <= 1'b0;
      o_end_valid           <= 1'b0;
    end else begin
      o_ecc_corrected       <= stamp_ecc_corrected || entry_ecc_corrected;
      o_ecc_uncorrectable   <= table_ecc_fail;
      o_entry_ecc_corrected <= entry_ecc_corrected;
      o_entry_ecc_failed    <= entry_ecc_fail;
      o_stamp_ecc_corrected <= stamp_ecc_corrected;
      o_stamp_ecc_failed    <= stamp_ecc_fail;
      o_end_valid           <= end_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    o_entry_ecc_slot <= entry_ecc_slot;
  end

  always_ff @(posedge i_clk) begin
    o_end_slot   <= end_slot;
    o_end_status <= end_status;
    o_end_rung   <= end_rung;
    o_end_write  <= end_write;
  end

  cel_job_cpl u_cpl (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_cq           (i_cfg.cpl),
      .i_valid        (cq_valid),
      .o_ready        (cq_ready),
      .i_result       (cq),
      .o_lookup_slot  (lookup_slot),
      .i_lookup_tag   (lookup_tag),
      .i_lookup_gc    (lookup_gc),
      .o_post_valid   (post_valid),
      .o_post_slot    (post_slot),
      .o_tail         (o_status.cpl_tail),
      .o_halted       (o_status.cpl_halted),
      .o_posted       (cpl_posted),
      .o_fatal        (cpl_fatal),
      .o_wr_req_valid (o_wr_req_valid),
      .i_wr_req_ready (i_wr_req_ready),
      .o_wr_req       (o_wr_req),
      .o_wr_dvalid    (o_wr_dvalid),
      .i_wr_dready    (i_wr_dready),
      .o_wr_data      (o_wr_data),
      .o_wr_strb      (o_wr_strb),
      .o_wr_dlast     (o_wr_dlast),
      .i_wr_resp_valid(i_wr_resp_valid),
      .o_wr_resp_ready(o_wr_resp_ready),
      .i_wr_resp_err  (i_wr_resp_err)
  );

  assign o_irq_events = {cpl_fatal, gc_fatal, host_fatal, cpl_posted};

  // the posts go to the error log in the cycle that frees the slot, so that the slot is held
  // without a gap
  assign o_post_valid = post_valid;
  assign o_post_slot  = post_slot;

  a_inuse_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_inuse_inc |-> i_code_enabled[o_inuse_inc_code]);

  a_host_fatal_halts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) host_fatal |-> o_status.host_halted);

  a_gc_fatal_halts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) gc_fatal |-> o_status.gc_halted);

  a_cpl_fatal_halts :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cpl_fatal |-> o_status.cpl_halted);

endmodule
