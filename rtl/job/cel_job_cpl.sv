module cel_job_cpl
  import cel_pkg::*;
#(
    parameter int unsigned INFLIGHT = 8,
    parameter int unsigned QUEUE_DEPTH = 4
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  cel_cq_cfg_t                   i_cq,
    input  logic                          i_valid,
    output logic                          o_ready,
    input  cel_result_t                   i_result,
    output logic         [    SLOT_W-1:0] o_lookup_slot,
    input  logic         [          15:0] i_lookup_tag,
    input  logic                          i_lookup_gc,
    output logic                          o_post_valid,
    output logic         [    SLOT_W-1:0] o_post_slot,
    output logic         [RING_IDX_W-1:0] o_tail,
    output logic                          o_halted,
    output logic                          o_posted,
    output logic                          o_fatal,
    output logic                          o_wr_req_valid,
    input  logic                          i_wr_req_ready,
    output cel_axi_req_t                  o_wr_req,
    output logic                          o_wr_dvalid,
    input  logic                          i_wr_dready,
    output logic         [AXI_DATA_W-1:0] o_wr_data,
    output logic         [AXI_STRB_W-1:0] o_wr_strb,
    output logic                          o_wr_dlast,
    input  logic                          i_wr_resp_valid,
    output logic                          o_wr_resp_ready,
    input  logic                          i_wr_resp_err
);

  localparam int unsigned IDX_W = RING_LOG2_MAX;
  localparam int unsigned PTR_W = $clog2(INFLIGHT);
  localparam int unsigned CPL_LOG2 = $clog2(CPL_BYTES);
  localparam int unsigned LANES = AXI_BEAT_BYTES / CPL_BYTES;
  localparam int unsigned LANE_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned OUT_W = $clog2(INFLIGHT + 1);
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam logic [AXI_STRB_W-1:0] LANE_STRB = (1 << CPL_BYTES) - 1;

  // completion queue
  logic                             q_valid;
  cel_result_t                      q_head;
  logic                             q_pop;
  logic         [QUEUE_COUNT_W-1:0] q_count;

  // entries between allocation and their posting, in ring order
  cel_cpl_t                         entry_r         [INFLIGHT];
  logic         [       SLOT_W-1:0] entry_slot_r    [INFLIGHT];
  logic         [        IDX_W-1:0] entry_pos_r     [INFLIGHT];
  logic         [          PTR_W:0] alloc_ptr_r;
  logic         [          PTR_W:0] issue_ptr_r;
  logic         [          PTR_W:0] issue_ptr_nxt;
  logic         [          PTR_W:0] retire_ptr_r;
  logic         [          PTR_W:0] retire_ptr_nxt;
  logic         [        PTR_W-1:0] alloc_idx;
  logic         [        PTR_W-1:0] issue_idx;
  logic         [        PTR_W-1:0] retire_idx;

  // ring state
  logic         [        IDX_W-1:0] mask;
  logic         [        IDX_W-1:0] alloc_tail_r;
  logic         [        IDX_W-1:0] alloc_tail_next;
  logic                             alloc_phase_r;
  logic         [        IDX_W-1:0] posted_tail_r;
  logic                             ring_full;
  logic                             enable_d_r;
  logic                             halted_r;
  logic                             halted_nxt;
  logic                             flush_r;
  logic                             flush_nxt;
  logic         [        OUT_W-1:0] outstanding_r;
  logic         [        OUT_W-1:0] outstanding_nxt;
  logic                             can_write;
  logic                             alloc;
  cel_cpl_t                         alloc_entry;
  logic         [             16:0] corrected_sum;

  // bus requests
  logic                             issue;
  logic                             req_valid_r;
  logic                             dvalid_r;
  cel_axi_req_t                     req_r;
  logic         [   AXI_DATA_W-1:0] data_r;
  logic         [   AXI_STRB_W-1:0] strb_r;
  logic         [        IDX_W-1:0] issue_pos;
  logic         [   AXI_ADDR_W-1:0] issue_addr;
  logic         [       LANE_W-1:0] issue_lane;

  logic                             retire;
  logic                             posted_r;
  logic                             fatal_r;
  logic                             post_valid_r;
  logic         [       SLOT_W-1:0] post_slot_r;

  cel_fifo #(
      .WIDTH($bits(cel_result_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_valid),
      .o_ready(o_ready),
      .i_data (i_result),
      .o_valid(q_valid),
      .i_ready(q_pop),
      .o_data (q_head),
      .o_count(q_count)
  );

  // ring position and phase of the next entry
  assign mask = ~({IDX_W{1'b1}} << i_cq.size_log2);
  assign alloc_tail_next = (alloc_tail_r + 1'b1) & mask;
  assign ring_full = (alloc_tail_next == (IDX_W'(i_cq.head) & mask));
  assign can_write = i_cq.enable && !halted_r && !flush_r;
  assign alloc_idx = alloc_ptr_r[PTR_W-1:0];
  assign issue_idx = issue_ptr_r[PTR_W-1:0];
  assign retire_idx = retire_ptr_r[PTR_W-1:0];
  assign alloc = q_valid && can_write && !ring_full &&
      ((alloc_ptr_r - retire_ptr_r) != (PTR_W + 1)'(INFLIGHT));
  assign q_pop = alloc;
  assign o_lookup_slot = q_head.slot;

  assign corrected_sum = {1'b0, q_head.corrected_0to1} + {1'b0, q_head.corrected_1to0};

  always_comb begin
    alloc_entry = '0;
    alloc_entry.tag = i_lookup_tag;
    alloc_entry.status = q_head.status;
    alloc_entry.phase = alloc_phase_r;
    alloc_entry.poison = q_head.poison;
    alloc_entry.miscorrection = q_head.miscorrection;
    alloc_entry.refresh_hint = q_head.refresh_hint;
    alloc_entry.gc = i_lookup_gc;
    alloc_entry.rung = q_head.rung;
    alloc_entry.iterations = q_head.iterations;
    alloc_entry.corrected_total = corrected_sum[16] ? 16'hFFFF : corrected_sum[15:0];
    alloc_entry.corrected_0to1 = q_head.corrected_0to1;
    alloc_entry.corrected_1to0 = q_head.corrected_1to0;
  end

  always_ff @(posedge i_clk) begin
    if (alloc) begin
      entry_r[alloc_idx] <= alloc_entry;
      entry_slot_r[alloc_idx] <= q_head.slot;
      entry_pos_r[alloc_idx] <= alloc_tail_r;
    end
  end

  // one write per entry, in its 16-byte lane of the bus word
  assign issue = can_write && (issue_ptr_r != alloc_ptr_r) &&
      (!req_valid_r || i_wr_req_ready) && (!dvalid_r || i_wr_dready);
  assign issue_pos = entry_pos_r[issue_idx];
  assign issue_addr = i_cq.base + (AXI_ADDR_W'(issue_pos) << CPL_LOG2);
  assign issue_lane = (LANES > 1) ? issue_addr[CPL_LOG2+:LANE_W] : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      req_valid_r <= 1'b0;
      dvalid_r <= 1'b0;
    end else begin
      if (issue) begin
        req_valid_r <= 1'b1;
        dvalid_r <= 1'b1;
      end else begin
        if (i_wr_req_ready) begin
          req_valid_r <= 1'b0;
        end
        if (i_wr_dready) begin
          dvalid_r <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      req_r.addr <= issue_addr & ~AXI_ADDR_W'(AXI_BEAT_BYTES - 1);
      req_r.beats <= AXI_LEN_W'(1);
      data_r <= {LANES{entry_r[issue_idx]}};
      strb_r <= LANE_STRB << {issue_lane, CPL_LOG2'(0)};
    end
  end

  assign o_wr_req_valid = req_valid_r;
  assign o_wr_req = req_r;
  assign o_wr_dvalid = dvalid_r;
  assign o_wr_data = data_r;
  assign o_wr_strb = strb_r;
  assign o_wr_dlast = 1'b1;
  assign o_wr_resp_ready = 1'b1;

  // Responses come back in order. An error halts the ring, the responses still due are
  // ignored, and the writes are replayed from the failed entry once the ring is enabled again.
  assign retire = i_wr_resp_valid && !i_wr_resp_err && !flush_r;

  always_comb begin
    outstanding_nxt = outstanding_r;
    if (o_wr_req_valid && i_wr_req_ready) begin
      outstanding_nxt = outstanding_nxt + 1'b1;
    end
    if (i_wr_resp_valid) begin
      outstanding_nxt = outstanding_nxt - 1'b1;
    end
  end

  always_comb begin
    halted_nxt = halted_r;
    flush_nxt = flush_r;
    issue_ptr_nxt = issue_ptr_r + (PTR_W + 1)'(issue);
    retire_ptr_nxt = retire_ptr_r + (PTR_W + 1)'(retire);
    if (i_cq.enable && !enable_d_r) begin
      halted_nxt = 1'b0;
    end
    if (i_wr_resp_valid && i_wr_resp_err && !flush_r) begin
      halted_nxt = 1'b1;
      flush_nxt  = 1'b1;
    end
    if (flush_r && (outstanding_nxt == '0) && !req_valid_r && !dvalid_r) begin
      flush_nxt = 1'b0;
      issue_ptr_nxt = retire_ptr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_ptr_r   <= '0;
      issue_ptr_r   <= '0;
      retire_ptr_r  <= '0;
      alloc_tail_r  <= '0;
      alloc_phase_r <= 1'b1;
      posted_tail_r <= '0;
      enable_d_r    <= 1'b0;
      halted_r      <= 1'b0;
      flush_r       <= 1'b0;
      outstanding_r <= '0;
      posted_r      <= 1'b0;
      fatal_r       <= 1'b0;
      post_valid_r  <= 1'b0;
    end else begin
      if (alloc) begin
        alloc_ptr_r  <= alloc_ptr_r + 1'b1;
        alloc_tail_r <= alloc_tail_next;
        if (alloc_tail_next == '0) begin
          alloc_phase_r <= !alloc_phase_r;
        end
      end
      issue_ptr_r  <= issue_ptr_nxt;
      retire_ptr_r <= retire_ptr_nxt;
      if (retire) begin
        posted_tail_r <= (entry_pos_r[retire_idx] + 1'b1) & mask;
      end
      enable_d_r    <= i_cq.enable;
      halted_r      <= halted_nxt;
      flush_r       <= flush_nxt;
      outstanding_r <= outstanding_nxt;
      posted_r      <= retire;
      fatal_r       <= i_wr_resp_valid && i_wr_resp_err && !flush_r;
      post_valid_r  <= retire;
    end
  end

  always_ff @(posedge i_clk) begin
    post_slot_r <= entry_slot_r[retire_idx];
  end

  assign o_post_valid = post_valid_r;
  assign o_post_slot = post_slot_r;
  assign o_tail = RING_IDX_W'(posted_tail_r);
  assign o_halted = halted_r;
  assign o_posted = posted_r;
  assign o_fatal = fatal_r;

  a_resp_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_resp_valid |-> outstanding_r != '0);

  a_retire_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) retire |-> retire_ptr_r != issue_ptr_r);

  a_pointer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((alloc_ptr_r - retire_ptr_r) <= (PTR_W + 1)'(INFLIGHT)) &&
      ((issue_ptr_r - retire_ptr_r) <= (alloc_ptr_r - retire_ptr_r)));

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_req_valid && !i_wr_req_ready |=> o_wr_req_valid && $stable(
      o_wr_req
  ));

  a_data_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_dvalid && !i_wr_dready |=> o_wr_dvalid && $stable(
      o_wr_data
  ) && $stable(
      o_wr_strb
  ));

  a_queue_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(q_count) <= QUEUE_DEPTH);

endmodule
