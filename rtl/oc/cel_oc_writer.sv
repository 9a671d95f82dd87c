module cel_oc_writer
  import cel_pkg::*;
  import cel_oc_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_beat_valid,
    input  cel_oc_beat_t                    i_beat,
    output logic                            o_beat_pop,
    input  logic           [ OC_FRAMES-1:0] i_req_open,
    input  logic           [ OC_FRAMES-1:0] i_dropped,
    input  cel_oc_wr_ctx_t [ OC_FRAMES-1:0] i_wr_ctx,
    output logic                            o_issue,
    output logic           [OC_FRAME_W-1:0] o_issue_frame,
    output logic                            o_req_done,
    output logic           [OC_FRAME_W-1:0] o_req_done_frame,
    output logic                            o_resp,
    output logic           [OC_FRAME_W-1:0] o_resp_frame,
    output logic                            o_resp_err,
    output logic                            o_wr_req_valid,
    input  logic                            i_wr_req_ready,
    output cel_axi_req_t                    o_wr_req,
    output logic                            o_wr_dvalid,
    input  logic                            i_wr_dready,
    output logic           [AXI_DATA_W-1:0] o_wr_data,
    output logic           [AXI_STRB_W-1:0] o_wr_strb,
    output logic                            o_wr_dlast,
    input  logic                            i_wr_resp_valid,
    output logic                            o_wr_resp_ready,
    input  logic                            i_wr_resp_err
);

  localparam int unsigned BEAT_W = $bits(cel_oc_beat_t);
  localparam logic [OC_REQ_W-1:0] META_REQ = OC_REQ_W'(OC_DATA_REQS);

  // next request: its frame and index
  logic               [             OC_FRAME_W-1:0] req_frame_r;
  logic               [             OC_FRAME_W-1:0] req_frame_nxt;
  logic               [               OC_REQ_W-1:0] req_index_r;
  logic               [               OC_REQ_W-1:0] req_index_nxt;
  cel_oc_wr_ctx_t                                   req_ctx;
  cel_oc_meta_place_t                               req_place;
  cel_axi_req_t                                     req_axi;
  logic                                             req_last;
  logic                                             req_take;
  logic                                             unused_place;

  // staged request, issued or skipped
  logic                                             staged_valid_r;
  logic                                             staged_valid_nxt;
  logic               [             OC_FRAME_W-1:0] staged_frame_r;
  logic                                             staged_last_r;
  cel_axi_req_t                                     staged_axi_r;
  logic                                             skip;
  logic                                             issue;
  logic                                             decide;

  // queues
  logic                                             beat_ready;
  logic                                             beat_head_valid;
  cel_oc_beat_t                                     beat_head;
  logic               [$clog2(OC_BEAT_DEPTH+1)-1:0] unused_beat_count;
  logic                                             fate_ready;
  logic                                             fate_valid;
  logic                                             fate_issued;
  logic                                             fate_pop;
  logic               [$clog2(OC_FATE_DEPTH+1)-1:0] unused_fate_count;
  logic                                             tag_ready;
  logic                                             tag_valid;
  logic               [             OC_FRAME_W-1:0] tag_frame;
  logic               [ $clog2(OC_TAG_DEPTH+1)-1:0] unused_tag_count;

  // write data
  logic                                             send;
  logic                                             discard;
  logic                                             beat_pop;
  logic                                             wait_r;
  logic               [             AXI_STRB_W-1:0] held_strb_r;
  logic               [             AXI_STRB_W-1:0] strb;
  logic                                             resp_take;

  // address and length of the next request
  always_comb begin
    req_ctx = i_wr_ctx[req_frame_r];
    req_place =
        oc_meta_place(req_ctx.meta_len, req_ctx.frame, req_ctx.meta_addr[OC_COL_BYTES_LOG2-1:0]);
    if (req_ctx.dump) begin
      req_axi.addr = req_ctx.soft_addr +
          AXI_ADDR_W'(((FRAMES_PER_SECTOR > 1) && req_ctx.frame) ? req_ctx.soft_bytes : '0);
      req_axi.beats = AXI_LEN_W'((32'(req_ctx.soft_bytes) + OC_COL_BYTES - 1) >> OC_COL_BYTES_LOG2);
      req_last = 1'b1;
    end else if (req_index_r == META_REQ) begin
      req_axi.addr = req_ctx.meta_addr + AXI_ADDR_W'(oc_meta_rel(req_ctx.meta_len, req_ctx.frame));
      req_axi.addr[OC_COL_BYTES_LOG2-1:0] = '0;
      req_axi.beats = AXI_LEN_W'(req_place.beats);
      req_last = 1'b1;
    end else begin
      req_axi.addr  = req_ctx.data_addr + AXI_ADDR_W'(oc_data_offset(req_ctx.frame, req_index_r));
      req_axi.beats = AXI_LEN_W'(OC_REQ_BEATS);
      req_last      = (req_index_r == META_REQ - 1'b1) && (req_place.beats == '0);
    end
  end

  assign unused_place = ^{req_place.quad, req_place.stop};

  assign req_take = i_req_open[req_frame_r] && (!staged_valid_r || decide);

  always_comb begin
    req_frame_nxt = req_frame_r;
    req_index_nxt = req_index_r;
    if (req_take) begin
      if (req_last) begin
        req_frame_nxt = req_frame_r + 1'b1;
        req_index_nxt = '0;
      end else begin
        req_index_nxt = req_index_r + 1'b1;
      end
    end
  end

  // A request is presented only in a cycle in which the client port is ready, so it is never
  // left waiting when its frame is dropped. Requests of a dropped frame are skipped.
  assign skip   = i_dropped[staged_frame_r];
  assign issue  = staged_valid_r && !skip && i_wr_req_ready && fate_ready && tag_ready;
  assign decide = staged_valid_r && fate_ready && (skip || issue);

  always_comb begin
    staged_valid_nxt = staged_valid_r && !decide;
    if (req_take) begin
      staged_valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_frame_r  <= '0;
      req_index_r    <= '0;
      staged_valid_r <= 1'b0;
    end else begin
      req_frame_r  <= req_frame_nxt;
      req_index_r    <= req_index_nxt;
      staged_valid_r <= staged_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (req_take) begin
      staged_frame_r <= req_frame_r;
      staged_last_r  <= req_last;
      staged_axi_r   <= req_axi;
    end
  end

  assign o_wr_req_valid   = issue;
  assign o_wr_req         = staged_axi_r;
  assign o_issue          = issue;
  assign o_issue_frame    = staged_frame_r;
  assign o_req_done       = decide && staged_last_r;
  assign o_req_done_frame = staged_frame_r;

  // beats wait here for the fate of their request
  cel_fifo #(
      .WIDTH(BEAT_W),
      .DEPTH(OC_BEAT_DEPTH)
  ) u_beats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_beat_valid),
      .o_ready(beat_ready),
      .i_data (i_beat),
      .o_valid(beat_head_valid),
      .i_ready(beat_pop),
      .o_data (beat_head),
      .o_count(unused_beat_count)
  );

  cel_fifo #(
      .WIDTH(1),
      .DEPTH(OC_FATE_DEPTH)
  ) u_fates (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(decide),
      .o_ready(fate_ready),
      .i_data (!skip),
      .o_valid(fate_valid),
      .i_ready(fate_pop),
      .o_data (fate_issued),
      .o_count(unused_fate_count)
  );

  // Beats of an issued request go out in full, with a zero strobe once their frame is dropped.
  // Beats of a skipped request are discarded.
  assign send    = beat_head_valid && fate_valid && fate_issued;
  assign discard = beat_head_valid && fate_valid && !fate_issued;
  assign beat_pop = (send && i_wr_dready) || discard;
  assign fate_pop = beat_pop && beat_head.req_last;

  // a waiting beat keeps the strobe it was presented with
  assign strb = wait_r ? held_strb_r : (i_dropped[beat_head.frame] ? '0 : beat_head.strb);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wait_r <= 1'b0;
    end else begin
      wait_r <= send && !i_wr_dready;
    end
  end

  always_ff @(posedge i_clk) begin
    held_strb_r <= strb;
  end

  assign o_wr_dvalid = send;
  assign o_wr_data   = beat_head.data;
  assign o_wr_strb   = strb;
  assign o_wr_dlast  = beat_head.req_last;
  assign o_beat_pop  = beat_pop;

  // one response per issued request, in issue order
  cel_fifo #(
      .WIDTH(OC_FRAME_W),
      .DEPTH(OC_TAG_DEPTH)
  ) u_tags (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .o_ready(tag_ready),
      .i_data (staged_frame_r),
      .o_valid(tag_valid),
      .i_ready(resp_take),
      .o_data (tag_frame),
      .o_count(unused_tag_count)
  );

  assign o_wr_resp_ready = 1'b1;
  assign resp_take = i_wr_resp_valid && o_wr_resp_ready;
  assign o_resp = resp_take;
  assign o_resp_frame = tag_frame;
  assign o_resp_err = i_wr_resp_err;

  a_req_only_when_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_req_valid |-> i_wr_req_ready);

  a_req_beats :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_wr_req_valid |-> o_wr_req.beats != '0);

  a_beat_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_valid |-> beat_ready);

  a_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_resp_valid |-> tag_valid);

  a_data_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_dvalid && !i_wr_dready |=> o_wr_dvalid && $stable(
      o_wr_data
  ) && $stable(
      o_wr_strb
  ) && $stable(
      o_wr_dlast
  ));

endmodule
