module cel_axi_wr
  import cel_pkg::*;
#(
    parameter int unsigned NUM_WR = NUM_WR_CLIENTS,
    parameter int unsigned OUTSTANDING = 16,
    parameter int unsigned ORDER_DEPTH = 4,
    localparam int unsigned CLIENT_W = (NUM_WR > 1) ? $clog2(NUM_WR) : 1
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic         [    NUM_WR-1:0]                 i_req_valid,
    output logic         [    NUM_WR-1:0]                 o_req_ready,
    input  cel_axi_req_t [    NUM_WR-1:0]                 i_req,
    input  logic         [    NUM_WR-1:0]                 i_dvalid,
    output logic         [    NUM_WR-1:0]                 o_dready,
    input  logic         [    NUM_WR-1:0][AXI_DATA_W-1:0] i_data,
    input  logic         [    NUM_WR-1:0][AXI_STRB_W-1:0] i_strb,
    input  logic         [    NUM_WR-1:0]                 i_dlast,
    output logic         [    NUM_WR-1:0]                 o_resp_valid,
    input  logic         [    NUM_WR-1:0]                 i_resp_ready,
    output logic         [    NUM_WR-1:0]                 o_resp_err,
    output logic         [    NUM_WR-1:0]                 o_resp_decerr,
    output logic                                          o_busy,
    output logic                                          o_awvalid,
    input  logic                                          i_awready,
    output logic         [  AXI_ID_W-1:0]                 o_awid,
    output logic         [AXI_ADDR_W-1:0]                 o_awaddr,
    output logic         [           7:0]                 o_awlen,
    output logic                                          o_wvalid,
    input  logic                                          i_wready,
    output logic         [AXI_DATA_W-1:0]                 o_wdata,
    output logic         [AXI_STRB_W-1:0]                 o_wstrb,
    output logic                                          o_wlast,
    input  logic                                          i_bvalid,
    output logic                                          o_bready,
    input  logic         [  AXI_ID_W-1:0]                 i_bid,
    input  logic         [           1:0]                 i_bresp
);

  localparam int unsigned BEAT_LOG2 = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned PAGE_LOG2 = 12;
  localparam logic [PAGE_LOG2:0] PAGE_BYTES = 1 << PAGE_LOG2;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam int unsigned LEN_W = 4;
  localparam int unsigned FIFO_COUNT_W = $clog2(OUTSTANDING + 1);
  localparam int unsigned ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);

  typedef struct packed {
    logic [CLIENT_W-1:0] client;
    logic [LEN_W-1:0]    len;
    logic                req_last;
  } order_t;

  // burst splitter and address register
  logic   [       NUM_WR-1:0]                   active;
  logic   [       NUM_WR-1:0]                   room;
  logic                                         burst_valid;
  logic   [     CLIENT_W-1:0]                   burst_client;
  logic   [   AXI_ADDR_W-1:0]                   burst_addr;
  logic   [    AXI_LEN_W-1:0]                   burst_beats;
  logic                                         burst_last;
  logic                                         aw_free;
  logic                                         aw_load;
  logic                                         awvalid_r;
  logic                                         awvalid_nxt;
  logic   [     CLIENT_W-1:0]                   awid_r;
  logic   [   AXI_ADDR_W-1:0]                   awaddr_r;
  logic   [              7:0]                   awlen_r;

  // write data order, one entry per granted burst
  order_t                                       order_in;
  logic                                         order_ready;
  logic                                         order_valid;
  order_t                                       order_head;
  logic                                         order_pop;
  logic   [ORDER_COUNT_W-1:0]                   order_count;
  logic   [        LEN_W-1:0]                   wbeat_r;
  logic   [        LEN_W-1:0]                   wbeat_nxt;
  logic                                         w_slot_free;
  logic                                         w_take;
  logic                                         wvalid_r;
  logic                                         wvalid_nxt;
  logic   [   AXI_DATA_W-1:0]                   wdata_r;
  logic   [   AXI_STRB_W-1:0]                   wstrb_r;
  logic                                         wlast_r;

  // bursts awaiting their response, each flagged when it ends its request
  logic   [       NUM_WR-1:0]                   pend_push;
  logic   [       NUM_WR-1:0]                   pend_ready;
  logic   [       NUM_WR-1:0]                   pend_valid;
  logic   [       NUM_WR-1:0]                   pend_pop;
  logic   [       NUM_WR-1:0]                   pend_last;
  logic   [       NUM_WR-1:0][FIFO_COUNT_W-1:0] pend_count;

  // write responses
  logic                                         bhold_valid_r;
  logic                                         bhold_valid_nxt;
  logic   [     CLIENT_W-1:0]                   bhold_client_r;
  logic                                         bhold_err_r;
  logic                                         bhold_decerr_r;
  logic                                         bhold_last;
  logic                                         b_consume;
  logic   [       NUM_WR-1:0]                   err_acc_r;
  logic   [       NUM_WR-1:0]                   err_acc_nxt;
  logic   [       NUM_WR-1:0]                   decerr_acc_r;
  logic   [       NUM_WR-1:0]                   decerr_acc_nxt;
  logic   [       NUM_WR-1:0]                   resp_valid_r;
  logic   [       NUM_WR-1:0]                   resp_valid_nxt;
  logic   [       NUM_WR-1:0]                   resp_err_r;
  logic   [       NUM_WR-1:0]                   resp_err_nxt;
  logic   [       NUM_WR-1:0]                   resp_decerr_r;
  logic   [       NUM_WR-1:0]                   resp_decerr_nxt;

  // a burst needs a response entry and a place in the data order
  assign room = pend_ready & {NUM_WR{order_ready}};

  cel_axi_split #(
      .NUM_CLIENTS(NUM_WR)
  ) u_split (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (i_req_valid),
      .o_req_ready   (o_req_ready),
      .i_req         (i_req),
      .i_room        (room),
      .o_active      (active),
      .o_burst_valid (burst_valid),
      .i_burst_ready (aw_free),
      .o_burst_client(burst_client),
      .o_burst_addr  (burst_addr),
      .o_burst_beats (burst_beats),
      .o_burst_last  (burst_last)
  );

  assign aw_free = !awvalid_r || i_awready;
  assign aw_load = burst_valid && aw_free;
  assign awvalid_nxt = aw_load || (awvalid_r && !i_awready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
    end else begin
      awvalid_r <= awvalid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (aw_load) begin
      awid_r   <= burst_client;
      awaddr_r <= burst_addr;
      awlen_r  <= 8'(burst_beats - 1'b1);
    end
  end

  assign o_awvalid = awvalid_r;
  assign o_awid = AXI_ID_W'(awid_r);
  assign o_awaddr = awaddr_r;
  assign o_awlen = awlen_r;

  // write data in burst order
  assign order_in.client = burst_client;
  assign order_in.len = LEN_W'(burst_beats - 1'b1);
  assign order_in.req_last = burst_last;

  cel_fifo #(
      .WIDTH($bits(order_t)),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(aw_load),
      .o_ready(order_ready),
      .i_data (order_in),
      .o_valid(order_valid),
      .i_ready(order_pop),
      .o_data (order_head),
      .o_count(order_count)
  );

  assign w_slot_free = !wvalid_r || i_wready;
  assign w_take = order_valid && w_slot_free && i_dvalid[order_head.client];
  assign order_pop = w_take && (wbeat_r == order_head.len);

  always_comb begin
    for (int unsigned c = 0; c < NUM_WR; c++) begin
      o_dready[c] = order_valid && w_slot_free && (order_head.client == CLIENT_W'(c));
    end
  end

  always_comb begin
    wvalid_nxt = wvalid_r && !i_wready;
    wbeat_nxt  = wbeat_r;
    if (w_take) begin
      wvalid_nxt = 1'b1;
      wbeat_nxt  = order_pop ? '0 : wbeat_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wvalid_r <= 1'b0;
      wbeat_r  <= '0;
    end else begin
      wvalid_r <= wvalid_nxt;
      wbeat_r  <= wbeat_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wlast_r <= 1'b0;
    end else if (w_take) begin
      wlast_r <= order_pop;
    end
  end

  always_ff @(posedge i_clk) begin
    if (w_take) begin
      wdata_r <= i_data[order_head.client];
      wstrb_r <= i_strb[order_head.client];
    end
  end

  assign o_wvalid = wvalid_r;
  assign o_wdata  = wdata_r;
  assign o_wstrb  = wstrb_r;
  assign o_wlast  = wlast_r;

  // responses
  for (genvar c = 0; c < NUM_WR; c++) begin : g_pend
    localparam int unsigned IDX = c;

    cel_fifo #(
        .WIDTH(1),
        .DEPTH(OUTSTANDING)
    ) u_pend (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(pend_push[c]),
        .o_ready(pend_ready[c]),
        .i_data (burst_last),
        .o_valid(pend_valid[c]),
        .i_ready(pend_pop[c]),
        .o_data (pend_last[c]),
        .o_count(pend_count[c])
    );

    assign pend_push[c] = aw_load && (burst_client == CLIENT_W'(IDX));
    assign pend_pop[c] = b_consume && (bhold_client_r == CLIENT_W'(IDX));
  end

  // The response is parked in a register first, so that bready does not depend on the
  // response id in the same cycle.
  assign bhold_last = pend_last[bhold_client_r];
  assign b_consume = bhold_valid_r && (!bhold_last || !resp_valid_r[bhold_client_r] ||
                                       i_resp_ready[bhold_client_r]);
  assign o_bready = i_rst_n && (!bhold_valid_r || b_consume);

  always_comb begin
    bhold_valid_nxt = bhold_valid_r && !b_consume;
    if (i_bvalid && o_bready) begin
      bhold_valid_nxt = 1'b1;
    end
  end

  // a request answers with its first error response, DECERR or SLVERR
  always_comb begin
    err_acc_nxt     = err_acc_r;
    decerr_acc_nxt  = decerr_acc_r;
    resp_valid_nxt  = resp_valid_r & ~i_resp_ready;
    resp_err_nxt    = resp_err_r;
    resp_decerr_nxt = resp_decerr_r;
    if (b_consume) begin
      if (bhold_last) begin
        resp_valid_nxt[bhold_client_r]  = 1'b1;
        resp_err_nxt[bhold_client_r]    = err_acc_r[bhold_client_r] || bhold_err_r;
        resp_decerr_nxt[bhold_client_r] = err_acc_r[bhold_client_r] ?
            decerr_acc_r[bhold_client_r] : (bhold_err_r && bhold_decerr_r);
        err_acc_nxt[bhold_client_r]     = 1'b0;
        decerr_acc_nxt[bhold_client_r]  = 1'b0;
      end else begin
        err_acc_nxt[bhold_client_r] = err_acc_r[bhold_client_r] || bhold_err_r;
        if (!err_acc_r[bhold_client_r]) begin
          decerr_acc_nxt[bhold_client_r] = bhold_err_r && bhold_decerr_r;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bhold_valid_r <= 1'b0;
      err_acc_r     <= '0;
      decerr_acc_r  <= '0;
      resp_valid_r  <= '0;
      resp_err_r    <= '0;
      resp_decerr_r <= '0;
    end else begin
      bhold_valid_r <= bhold_valid_nxt;
      err_acc_r     <= err_acc_nxt;
      decerr_acc_r  <= decerr_acc_nxt;
      resp_valid_r  <= resp_valid_nxt;
      resp_err_r    <= resp_err_nxt;
      resp_decerr_r <= resp_decerr_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bvalid && o_bready) begin
      bhold_client_r <= CLIENT_W'(i_bid);
      bhold_err_r    <= (i_bresp == AXI_RESP_SLVERR) || (i_bresp == AXI_RESP_DECERR);
      bhold_decerr_r <= (i_bresp == AXI_RESP_DECERR);
    end
  end

  assign o_resp_valid = resp_valid_r;
  assign o_resp_err   = resp_err_r;
  assign o_resp_decerr = resp_decerr_r;

  always_comb begin
    o_busy = awvalid_r || wvalid_r || bhold_valid_r || (order_count != '0) || (resp_valid_r != '0);
    for (int unsigned c = 0; c < NUM_WR; c++) begin
      o_busy = o_busy || active[c] || (pend_count[c] != '0);
    end
  end

  for (genvar c = 0; c < NUM_WR; c++) begin : g_assert
    a_data_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_dvalid[c] && !o_dready[c] |=> i_dvalid[c] && $stable(
        i_data[c]
    ) && $stable(
        i_strb[c]
    ) && $stable(
        i_dlast[c]
    ));

    a_resp_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_resp_valid[c] && !i_resp_ready[c] |=> o_resp_valid[c] && $stable(
        o_resp_err[c]
    ));
  end

  a_dlast_at_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      w_take |-> i_dlast[order_head.client] == (order_pop && order_head.req_last));

  a_bid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> 32'(i_bid) < NUM_WR);

  a_bhold_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      bhold_valid_r |-> pend_valid[bhold_client_r]);

  a_aw_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid && !i_awready |=> o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  ) && $stable(
      o_awid
  ));

  a_w_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wvalid && !i_wready |=> o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wstrb
  ) && $stable(
      o_wlast
  ));

  a_aw_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_awvalid |-> ({1'b0, o_awaddr[PAGE_LOG2-1:0]} +
      ((PAGE_LOG2 + 1)'(o_awlen) << BEAT_LOG2)) < PAGE_BYTES);

endmodule
