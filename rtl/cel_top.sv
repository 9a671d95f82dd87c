module cel_top
  import cel_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_irq,

    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    output logic                  o_axi_awvalid,
    input  logic                  i_axi_awready,
    output logic [  AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [           7:0] o_axi_awlen,
    output logic [           2:0] o_axi_awsize,
    output logic [           1:0] o_axi_awburst,
    output logic [           3:0] o_axi_awcache,
    output logic [           2:0] o_axi_awprot,
    output logic                  o_axi_awlock,
    output logic                  o_axi_wvalid,
    input  logic                  i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic                  o_axi_wlast,
    input  logic                  i_axi_bvalid,
    output logic                  o_axi_bready,
    input  logic [  AXI_ID_W-1:0] i_axi_bid,
    input  logic [           1:0] i_axi_bresp,
    output logic                  o_axi_arvalid,
    input  logic                  i_axi_arready,
    output logic [  AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [           7:0] o_axi_arlen,
    output logic [           2:0] o_axi_arsize,
    output logic [           1:0] o_axi_arburst,
    output logic [           3:0] o_axi_arcache,
    output logic [           2:0] o_axi_arprot,
    output logic                  o_axi_arlock,
    input  logic                  i_axi_rvalid,
    output logic                  o_axi_rready,
    input  logic [  AXI_ID_W-1:0] i_axi_rid,
    input  logic [AXI_DATA_W-1:0] i_axi_rdata,
    input  logic [           1:0] i_axi_rresp,
    input  logic                  i_axi_rlast,

    output logic [NUM_CHANNELS-1:0]                  o_rreq_valid,
    input  logic [NUM_CHANNELS-1:0]                  i_rreq_ready,
    output logic [NUM_CHANNELS-1:0][   REQ_ID_W-1:0] o_rreq_id,
    output logic [NUM_CHANNELS-1:0][      DIE_W-1:0] o_rreq_die,
    output logic [NUM_CHANNELS-1:0][           31:0] o_rreq_page,
    output logic [NUM_CHANNELS-1:0][   OFFSET_W-1:0] o_rreq_offset,
    output logic [NUM_CHANNELS-1:0][     SOFT_W-1:0] o_rreq_soft,
    input  logic [NUM_CHANNELS-1:0]                  i_rd_tvalid,
    output logic [NUM_CHANNELS-1:0]                  o_rd_tready,
    input  logic [NUM_CHANNELS-1:0][CHAN_DATA_W-1:0] i_rd_tdata,
    input  logic [NUM_CHANNELS-1:0]                  i_rd_tlast,
    input  logic [NUM_CHANNELS-1:0][   REQ_ID_W-1:0] i_rd_tid,
    input  logic [NUM_CHANNELS-1:0][  RD_USER_W-1:0] i_rd_tuser,
    output logic [NUM_CHANNELS-1:0]                  o_wr_tvalid,
    input  logic [NUM_CHANNELS-1:0]                  i_wr_tready,
    output logic [NUM_CHANNELS-1:0][CHAN_DATA_W-1:0] o_wr_tdata,
    output logic [NUM_CHANNELS-1:0][CHAN_KEEP_W-1:0] o_wr_tkeep,
    output logic [NUM_CHANNELS-1:0]                  o_wr_tlast,
    output logic [NUM_CHANNELS-1:0][  WR_USER_W-1:0] o_wr_tuser
);

  // code-copy owners, the encoder only so far
  localparam int unsigned NUM_READERS = 1;
  localparam int unsigned READER_ENC = 0;

  // axi client indices
  localparam int unsigned RD_DESC = 32'(RD_CLIENT_DESC);
  localparam int unsigned RD_ENC = 32'(RD_CLIENT_ENC);
  localparam int unsigned WR_CPL = 32'(WR_CLIENT_CPL);

  // register file
  logic                                                      ct_valid;
  logic                                                      ct_write;
  logic            [         APB_ADDR_W-1:0]                 ct_addr;
  logic            [         APB_DATA_W-1:0]                 ct_wdata;
  logic                                                      ct_ready;
  logic            [         APB_DATA_W-1:0]                 ct_rdata;
  logic                                                      ct_err;
  cel_job_cfg_t                                              job_cfg;
  cel_job_status_t                                           job_status;
  cel_abort_cmd_t                                            abort;
  logic            [       NUM_CHANNELS-1:0]                 chan_reset;
  logic            [                    5:0]                 chan_credits;
  logic            [                    7:0]                 irq_events;
  logic            [                    3:0]                 job_irq_events;

  // code table
  logic                                                      bcast_valid;
  cel_bcast_t                                                bcast;
  logic            [        NUM_READERS-1:0]                 bcast_ack;
  logic            [          NUM_CODES-1:0]                 code_enabled;
  cel_code_dims_t                                            code_dims      [NUM_CODES];
  logic                                                      code_refused;
  logic                                                      inuse_inc;
  logic            [             CODE_W-1:0]                 inuse_inc_code;
  logic                                                      inuse_dec;
  logic            [             CODE_W-1:0]                 inuse_dec_code;

  // axi clients
  logic            [     NUM_RD_CLIENTS-1:0]                 rd_req_valid;
  logic            [     NUM_RD_CLIENTS-1:0]                 rd_req_ready;
  cel_axi_req_t    [     NUM_RD_CLIENTS-1:0]                 rd_req;
  logic            [     NUM_RD_CLIENTS-1:0]                 rd_valid;
  logic            [         AXI_DATA_W-1:0]                 rd_data;
  logic            [     NUM_RD_CLIENTS-1:0]                 rd_last;
  logic                                                      rd_err;
  logic            [     NUM_WR_CLIENTS-1:0]                 wr_req_valid;
  logic            [     NUM_WR_CLIENTS-1:0]                 wr_req_ready;
  cel_axi_req_t    [     NUM_WR_CLIENTS-1:0]                 wr_req;
  logic            [     NUM_WR_CLIENTS-1:0]                 wr_dvalid;
  logic            [     NUM_WR_CLIENTS-1:0]                 wr_dready;
  logic            [     NUM_WR_CLIENTS-1:0][AXI_DATA_W-1:0] wr_data;
  logic            [     NUM_WR_CLIENTS-1:0][AXI_STRB_W-1:0] wr_strb;
  logic            [     NUM_WR_CLIENTS-1:0]                 wr_dlast;
  logic            [     NUM_WR_CLIENTS-1:0]                 wr_resp_valid;
  logic            [     NUM_WR_CLIENTS-1:0]                 wr_resp_ready;
  logic            [     NUM_WR_CLIENTS-1:0]                 wr_resp_err;
  logic                                                      axi_busy;

  // write jobs
  logic                                                      enc_job_valid;
  logic                                                      enc_job_ready;
  cel_enc_job_t                                              enc_job;
  logic                                                      enc_drop;
  logic            [             SLOT_W-1:0]                 enc_drop_slot;
  logic                                                      enc_done_valid;
  logic                                                      enc_done_ready;
  cel_enc_done_t                                             enc_done;
  logic            [       NUM_CHANNELS-1:0]                 cw_valid;
  logic            [       NUM_CHANNELS-1:0]                 cw_ready;
  cel_cw_beat_t    [       NUM_CHANNELS-1:0]                 cw;
  logic            [       NUM_CHANNELS-1:0]                 cw_sent;

  // external handshakes, checked for stability
  logic            [AXI_ID_W+AXI_ADDR_W+7:0]                 aw_payload;
  logic            [AXI_DATA_W+AXI_STRB_W:0]                 w_payload;
  logic            [AXI_ID_W+AXI_ADDR_W+7:0]                 ar_payload;

  assign aw_payload = {o_axi_awid, o_axi_awaddr, o_axi_awlen};
  assign w_payload  = {o_axi_wdata, o_axi_wstrb, o_axi_wlast};
  assign ar_payload = {o_axi_arid, o_axi_araddr, o_axi_arlen};

  // ecc and miscorrection events come with the read path
  assign irq_events = {3'b000, code_refused, job_irq_events};

  cel_regs u_regs (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_psel            (i_psel),
      .i_penable         (i_penable),
      .i_pwrite          (i_pwrite),
      .i_paddr           (i_paddr),
      .i_pwdata          (i_pwdata),
      .i_pstrb           (i_pstrb),
      .i_pprot           (i_pprot),
      .o_pready          (o_pready),
      .o_prdata          (o_prdata),
      .o_pslverr         (o_pslverr),
      .o_ct_valid        (ct_valid),
      .o_ct_write        (ct_write),
      .o_ct_addr         (ct_addr),
      .o_ct_wdata        (ct_wdata),
      .i_ct_ready        (ct_ready),
      .i_ct_rdata        (ct_rdata),
      .i_ct_err          (ct_err),
      .o_job_cfg         (job_cfg),
      .i_job_status      (job_status),
      .i_axi_busy        (axi_busy),
      .o_abort           (abort),
      .o_chan_reset      (chan_reset),
      .o_chan_credits    (chan_credits),
      // read-path settings, no consumer yet
      /* verilator lint_off PINCONNECTEMPTY */
      .o_t1_k            (),
      .o_t1_beta         (),
      .o_t1_alpha        (),
      .o_t1_iter_cap     (),
      .o_t1_seed         (),
      .o_t2_ctrl         (),
      .o_erased_threshold(),
      .o_skip_threshold  (),
      .o_t2_wait_limit   (),
      .o_ladder          (),
      .o_tracker         (),
      .o_llr_table       (),
      .o_retry_table     (),
      .o_rl_offset       (),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_irq_events      (irq_events),
      .o_irq             (o_irq)
  );

  cel_code_table #(
      .NUM_READERS(NUM_READERS)
  ) u_code_table (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_ct_valid      (ct_valid),
      .i_ct_write      (ct_write),
      .i_ct_addr       (ct_addr),
      .i_ct_wdata      (ct_wdata),
      .o_ct_ready      (ct_ready),
      .o_ct_rdata      (ct_rdata),
      .o_ct_err        (ct_err),
      .o_bcast_valid   (bcast_valid),
      .o_bcast         (bcast),
      .i_bcast_ack     (bcast_ack),
      .o_code_enabled  (code_enabled),
      .o_code_dims     (code_dims),
      .i_inuse_inc     (inuse_inc),
      .i_inuse_inc_code(inuse_inc_code),
      .i_inuse_dec     (inuse_dec),
      .i_inuse_dec_code(inuse_dec_code),
      .o_refused       (code_refused)
  );

  cel_job_mgr u_job_mgr (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_cfg            (job_cfg),
      .o_status         (job_status),
      .i_abort          (abort),
      .o_irq_events     (job_irq_events),
      .i_code_enabled   (code_enabled),
      .i_code_dims      (code_dims),
      .o_inuse_inc      (inuse_inc),
      .o_inuse_inc_code (inuse_inc_code),
      .o_inuse_dec      (inuse_dec),
      .o_inuse_dec_code (inuse_dec_code),
      .o_rd_req_valid   (rd_req_valid[RD_DESC]),
      .i_rd_req_ready   (rd_req_ready[RD_DESC]),
      .o_rd_req         (rd_req[RD_DESC]),
      .i_rd_valid       (rd_valid[RD_DESC]),
      .i_rd_data        (rd_data),
      .i_rd_last        (rd_last[RD_DESC]),
      .i_rd_err         (rd_err),
      .o_wr_req_valid   (wr_req_valid[WR_CPL]),
      .i_wr_req_ready   (wr_req_ready[WR_CPL]),
      .o_wr_req         (wr_req[WR_CPL]),
      .o_wr_dvalid      (wr_dvalid[WR_CPL]),
      .i_wr_dready      (wr_dready[WR_CPL]),
      .o_wr_data        (wr_data[WR_CPL]),
      .o_wr_strb        (wr_strb[WR_CPL]),
      .o_wr_dlast       (wr_dlast[WR_CPL]),
      .i_wr_resp_valid  (wr_resp_valid[WR_CPL]),
      .o_wr_resp_ready  (wr_resp_ready[WR_CPL]),
      .i_wr_resp_err    (wr_resp_err[WR_CPL]),
      .o_enc_job_valid  (enc_job_valid),
      .i_enc_job_ready  (enc_job_ready),
      .o_enc_job        (enc_job),
      .o_enc_drop       (enc_drop),
      .o_enc_drop_slot  (enc_drop_slot),
      .i_enc_done_valid (enc_done_valid),
      .o_enc_done_ready (enc_done_ready),
      .i_enc_done       (enc_done),
      // read jobs wait in the job manager until the read path is connected
      /* verilator lint_off PINCONNECTEMPTY */
      .o_rd_job_valid   (),
      .i_rd_job_ready   (1'b0),
      .o_rd_job         (),
      .o_rd_drop        (),
      .o_rd_drop_slot   (),
      .i_rd_result_valid(1'b0),
      .o_rd_result_ready(),
      /* verilator lint_on PINCONNECTEMPTY */
      .i_rd_result      ('0)
  );

  cel_axi_mgr #(
      .NUM_RD(NUM_RD_CLIENTS),
      .NUM_WR(NUM_WR_CLIENTS)
  ) u_axi_mgr (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_req_valid (rd_req_valid),
      .o_rd_req_ready (rd_req_ready),
      .i_rd_req       (rd_req),
      .o_rd_valid     (rd_valid),
      .o_rd_data      (rd_data),
      .o_rd_last      (rd_last),
      .o_rd_err       (rd_err),
      .i_wr_req_valid (wr_req_valid),
      .o_wr_req_ready (wr_req_ready),
      .i_wr_req       (wr_req),
      .i_wr_dvalid    (wr_dvalid),
      .o_wr_dready    (wr_dready),
      .i_wr_data      (wr_data),
      .i_wr_strb      (wr_strb),
      .i_wr_dlast     (wr_dlast),
      .o_wr_resp_valid(wr_resp_valid),
      .i_wr_resp_ready(wr_resp_ready),
      .o_wr_resp_err  (wr_resp_err),
      .o_busy         (axi_busy),
      .o_axi_awvalid  (o_axi_awvalid),
      .i_axi_awready  (i_axi_awready),
      .o_axi_awid     (o_axi_awid),
      .o_axi_awaddr   (o_axi_awaddr),
      .o_axi_awlen    (o_axi_awlen),
      .o_axi_awsize   (o_axi_awsize),
      .o_axi_awburst  (o_axi_awburst),
      .o_axi_awcache  (o_axi_awcache),
      .o_axi_awprot   (o_axi_awprot),
      .o_axi_awlock   (o_axi_awlock),
      .o_axi_wvalid   (o_axi_wvalid),
      .i_axi_wready   (i_axi_wready),
      .o_axi_wdata    (o_axi_wdata),
      .o_axi_wstrb    (o_axi_wstrb),
      .o_axi_wlast    (o_axi_wlast),
      .i_axi_bvalid   (i_axi_bvalid),
      .o_axi_bready   (o_axi_bready),
      .i_axi_bid      (i_axi_bid),
      .i_axi_bresp    (i_axi_bresp),
      .o_axi_arvalid  (o_axi_arvalid),
      .i_axi_arready  (i_axi_arready),
      .o_axi_arid     (o_axi_arid),
      .o_axi_araddr   (o_axi_araddr),
      .o_axi_arlen    (o_axi_arlen),
      .o_axi_arsize   (o_axi_arsize),
      .o_axi_arburst  (o_axi_arburst),
      .o_axi_arcache  (o_axi_arcache),
      .o_axi_arprot   (o_axi_arprot),
      .o_axi_arlock   (o_axi_arlock),
      .i_axi_rvalid   (i_axi_rvalid),
      .o_axi_rready   (o_axi_rready),
      .i_axi_rid      (i_axi_rid),
      .i_axi_rdata    (i_axi_rdata),
      .i_axi_rresp    (i_axi_rresp),
      .i_axi_rlast    (i_axi_rlast)
  );

  cel_encoder u_encoder (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_job_valid   (enc_job_valid),
      .o_job_ready   (enc_job_ready),
      .i_job         (enc_job),
      .i_drop        (enc_drop),
      .i_drop_slot   (enc_drop_slot),
      .o_done_valid  (enc_done_valid),
      .i_done_ready  (enc_done_ready),
      .o_done        (enc_done),
      .o_rd_req_valid(rd_req_valid[RD_ENC]),
      .i_rd_req_ready(rd_req_ready[RD_ENC]),
      .o_rd_req      (rd_req[RD_ENC]),
      .i_rd_valid    (rd_valid[RD_ENC]),
      .i_rd_data     (rd_data),
      .i_rd_last     (rd_last[RD_ENC]),
      .i_rd_err      (rd_err),
      .i_bcast_valid (bcast_valid),
      .i_bcast       (bcast),
      .o_bcast_ack   (bcast_ack[READER_ENC]),
      .o_cw_valid    (cw_valid),
      .i_cw_ready    (cw_ready),
      .o_cw          (cw),
      .i_cw_sent     (cw_sent)
  );

  // channel ports: the read side gets no requests yet, and its frame-buffer side is always
  // ready, so a plane that arrives anyway is drained and dropped by the request-id check
  for (genvar ch = 0; ch < NUM_CHANNELS; ch++) begin : g_chan
    cel_chan_port u_chan_port (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_chan_reset       (chan_reset[ch]),
        .i_credits          (chan_credits),
        .i_req_valid        (1'b0),
        .i_req              ('0),
        .i_req_target       ('0),
        .o_rreq_valid       (o_rreq_valid[ch]),
        .i_rreq_ready       (i_rreq_ready[ch]),
        .o_rreq_id          (o_rreq_id[ch]),
        .o_rreq_die         (o_rreq_die[ch]),
        .o_rreq_page        (o_rreq_page[ch]),
        .o_rreq_offset      (o_rreq_offset[ch]),
        .o_rreq_soft        (o_rreq_soft[ch]),
        .i_rd_tvalid        (i_rd_tvalid[ch]),
        .o_rd_tready        (o_rd_tready[ch]),
        .i_rd_tdata         (i_rd_tdata[ch]),
        .i_rd_tlast         (i_rd_tlast[ch]),
        .i_rd_tid           (i_rd_tid[ch]),
        .i_rd_tuser         (i_rd_tuser[ch]),
        .i_fb_ready         (1'b1),
        .i_plane_done_ready (1'b1),
        .i_drop             (1'b0),
        .i_drop_slot        ('0),
        /* verilator lint_off PINCONNECTEMPTY */
        .o_req_ready        (),
        .o_fb_valid         (),
        .o_fb               (),
        .o_fb_target        (),
        .o_plane_done_valid (),
        .o_plane_done       (),
        .o_plane_done_target(),
        .o_drop_release     (),
        .o_drop_release_slot(),
        /* verilator lint_on PINCONNECTEMPTY */
        .i_cw_valid         (cw_valid[ch]),
        .o_cw_ready         (cw_ready[ch]),
        .i_cw               (cw[ch]),
        .o_cw_sent          (cw_sent[ch]),
        .o_wr_tvalid        (o_wr_tvalid[ch]),
        .i_wr_tready        (i_wr_tready[ch]),
        .o_wr_tdata         (o_wr_tdata[ch]),
        .o_wr_tkeep         (o_wr_tkeep[ch]),
        .o_wr_tlast         (o_wr_tlast[ch]),
        .o_wr_tuser         (o_wr_tuser[ch])
    );

    // In Verilator, $stable of a net declared inside a generate loop samples the first
    // iteration's net, so the ports are checked directly.
    a_rreq_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_rreq_valid[ch] && !i_rreq_ready[ch] |=> o_rreq_valid[ch] && $stable(
        o_rreq_id[ch]
    ) && $stable(
        o_rreq_die[ch]
    ) && $stable(
        o_rreq_page[ch]
    ) && $stable(
        o_rreq_offset[ch]
    ) && $stable(
        o_rreq_soft[ch]
    ));

    a_wr_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_wr_tvalid[ch] && !i_wr_tready[ch] |=> o_wr_tvalid[ch] && $stable(
        o_wr_tdata[ch]
    ) && $stable(
        o_wr_tkeep[ch]
    ) && $stable(
        o_wr_tlast[ch]
    ) && $stable(
        o_wr_tuser[ch]
    ));
  end

  a_aw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      aw_payload
  ));

  a_w_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      w_payload
  ));

  a_ar_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      ar_payload
  ));

endmodule
