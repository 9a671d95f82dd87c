module cel_axi_rd
  import cel_pkg::*;
#(
    parameter int unsigned NUM_RD = NUM_RD_CLIENTS,
    parameter int unsigned OUTSTANDING = 16,
    localparam int unsigned CLIENT_W = (NUM_RD > 1) ? $clog2(NUM_RD) : 1
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic         [    NUM_RD-1:0] i_req_valid,
    output logic         [    NUM_RD-1:0] o_req_ready,
    input  cel_axi_req_t [    NUM_RD-1:0] i_req,
    output logic         [    NUM_RD-1:0] o_valid,
    output logic         [AXI_DATA_W-1:0] o_data,
    output logic         [    NUM_RD-1:0] o_last,
    output logic                          o_err,
    output logic                          o_busy,
    output logic                          o_arvalid,
    input  logic                          i_arready,
    output logic         [  AXI_ID_W-1:0] o_arid,
    output logic         [AXI_ADDR_W-1:0] o_araddr,
    output logic         [           7:0] o_arlen,
    input  logic                          i_rvalid,
    output logic                          o_rready,
    input  logic         [  AXI_ID_W-1:0] i_rid,
    input  logic         [AXI_DATA_W-1:0] i_rdata,
    input  logic         [           1:0] i_rresp,
    input  logic                          i_rlast
);

  localparam int unsigned BEAT_LOG2 = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned PAGE_LOG2 = 12;
  localparam int unsigned PAGE_BEATS = (1 << PAGE_LOG2) / AXI_BEAT_BYTES;
  localparam int unsigned BURST_MAX = 16;
  localparam logic [PAGE_LOG2:0] PAGE_BYTES = 1 << PAGE_LOG2;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam int unsigned FIFO_COUNT_W = $clog2(OUTSTANDING + 1);

  // per-client splitter
  logic [    NUM_RD-1:0]                   active_r;
  logic [    NUM_RD-1:0]                   active_nxt;
  logic [    NUM_RD-1:0][  AXI_ADDR_W-1:0] addr_r;
  logic [    NUM_RD-1:0][  AXI_ADDR_W-1:0] addr_nxt;
  logic [    NUM_RD-1:0][   AXI_LEN_W-1:0] remain_r;
  logic [    NUM_RD-1:0][   AXI_LEN_W-1:0] remain_nxt;
  logic [    NUM_RD-1:0][   AXI_LEN_W-1:0] burst;
  logic [    NUM_RD-1:0][   AXI_LEN_W-1:0] page_left;
  logic [    NUM_RD-1:0]                   burst_last;
  logic [    NUM_RD-1:0]                   eligible;

  // arbitration and address register
  logic [  CLIENT_W-1:0]                   rr_r;
  logic [  CLIENT_W-1:0]                   rr_nxt;
  logic                                    grant_any;
  logic [  CLIENT_W-1:0]                   grant;
  logic                                    ar_load;
  logic                                    arvalid_r;
  logic                                    arvalid_nxt;
  logic [  CLIENT_W-1:0]                   arid_r;
  logic [  CLIENT_W-1:0]                   arid_nxt;
  logic [AXI_ADDR_W-1:0]                   araddr_r;
  logic [AXI_ADDR_W-1:0]                   araddr_nxt;
  logic [           7:0]                   arlen_r;
  logic [           7:0]                   arlen_nxt;

  // bursts in flight, each flagged when it ends its request
  logic [    NUM_RD-1:0]                   pend_push;
  logic [    NUM_RD-1:0]                   pend_ready;
  logic [    NUM_RD-1:0]                   pend_valid;
  logic [    NUM_RD-1:0]                   pend_pop;
  logic [    NUM_RD-1:0]                   pend_last;
  logic [    NUM_RD-1:0][FIFO_COUNT_W-1:0] pend_count;

  // read data
  logic                                    beat;
  logic [  CLIENT_W-1:0]                   beat_client;
  logic [    NUM_RD-1:0]                   valid_r;
  logic [    NUM_RD-1:0]                   valid_nxt;
  logic [    NUM_RD-1:0]                   last_r;
  logic [    NUM_RD-1:0]                   last_nxt;
  logic [AXI_DATA_W-1:0]                   data_r;
  logic                                    err_r;

  // burst sizes
  always_comb begin
    for (int unsigned c = 0; c < NUM_RD; c++) begin
      page_left[c] = AXI_LEN_W'(PAGE_BEATS) - AXI_LEN_W'(addr_r[c][PAGE_LOG2-1:BEAT_LOG2]);
      burst[c] = remain_r[c];
      if (burst[c] > AXI_LEN_W'(BURST_MAX)) begin
        burst[c] = AXI_LEN_W'(BURST_MAX);
      end
      if (burst[c] > page_left[c]) begin
        burst[c] = page_left[c];
      end
      burst_last[c] = (burst[c] == remain_r[c]);
      eligible[c]   = active_r[c] && pend_ready[c];
    end
  end

  // round robin from rr_r
  always_comb begin
    grant_any = 1'b0;
    grant = '0;
    for (int unsigned k = 0; k < NUM_RD; k++) begin
      logic [CLIENT_W:0] idx;
      idx = {1'b0, rr_r} + (CLIENT_W + 1)'(k);
      if (idx >= (CLIENT_W + 1)'(NUM_RD)) begin
        idx = idx - (CLIENT_W + 1)'(NUM_RD);
      end
      if (!grant_any && eligible[idx[CLIENT_W-1:0]]) begin
        grant_any = 1'b1;
        grant = idx[CLIENT_W-1:0];
      end
    end
  end

  assign ar_load = grant_any && (!arvalid_r || i_arready);

  always_comb begin
    active_nxt  = active_r;
    addr_nxt    = addr_r;
    remain_nxt  = remain_r;
    rr_nxt      = rr_r;
    arvalid_nxt = arvalid_r && !i_arready;
    arid_nxt    = arid_r;
    araddr_nxt  = araddr_r;
    arlen_nxt   = arlen_r;
    pend_push   = '0;

    if (ar_load) begin
      arvalid_nxt = 1'b1;
      arid_nxt = grant;
      araddr_nxt = addr_r[grant];
      arlen_nxt = 8'(burst[grant] - 1'b1);
      addr_nxt[grant] = addr_r[grant] + (AXI_ADDR_W'(burst[grant]) << BEAT_LOG2);
      remain_nxt[grant] = remain_r[grant] - burst[grant];
      active_nxt[grant] = !burst_last[grant];
      pend_push[grant] = 1'b1;
      rr_nxt = (grant == CLIENT_W'(NUM_RD - 1)) ? '0 : grant + 1'b1;
    end

    // new requests
    for (int unsigned c = 0; c < NUM_RD; c++) begin
      if (i_req_valid[c] && o_req_ready[c]) begin
        active_nxt[c] = 1'b1;
        addr_nxt[c]   = i_req[c].addr;
        remain_nxt[c] = i_req[c].beats;
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_RD; c++) begin
      o_req_ready[c] = i_rst_n && !active_r[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r  <= '0;
      rr_r      <= '0;
      arvalid_r <= 1'b0;
    end else begin
      active_r  <= active_nxt;
      rr_r      <= rr_nxt;
      arvalid_r <= arvalid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    addr_r   <= addr_nxt;
    remain_r <= remain_nxt;
    arid_r   <= arid_nxt;
    araddr_r <= araddr_nxt;
    arlen_r  <= arlen_nxt;
  end

  assign o_arvalid = arvalid_r;
  assign o_arid = AXI_ID_W'(arid_r);
  assign o_araddr = araddr_r;
  assign o_arlen = arlen_r;

  // read data routing
  assign o_rready = i_rst_n;
  assign beat = i_rvalid && i_rst_n;
  assign beat_client = CLIENT_W'(i_rid);

  for (genvar c = 0; c < NUM_RD; c++) begin : g_pend
    localparam int unsigned IDX = c;

    cel_fifo #(
        .WIDTH(1),
        .DEPTH(OUTSTANDING)
    ) u_pend (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(pend_push[c]),
        .o_ready(pend_ready[c]),
        .i_data (burst_last[c]),
        .o_valid(pend_valid[c]),
        .i_ready(pend_pop[c]),
        .o_data (pend_last[c]),
        .o_count(pend_count[c])
    );

    assign pend_pop[c] = beat && i_rlast && (beat_client == CLIENT_W'(IDX));
  end

  always_comb begin
    valid_nxt = '0;
    last_nxt  = '0;
    if (beat) begin
      valid_nxt[beat_client] = 1'b1;
      last_nxt[beat_client]  = i_rlast && pend_last[beat_client];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
      last_r  <= '0;
    end else begin
      valid_r <= valid_nxt;
      last_r  <= last_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat) begin
      data_r <= i_rdata;
      err_r  <= (i_rresp == AXI_RESP_SLVERR) || (i_rresp == AXI_RESP_DECERR);
    end
  end

  assign o_valid = valid_r;
  assign o_last  = last_r;
  assign o_data  = data_r;
  assign o_err   = err_r;

  always_comb begin
    o_busy = arvalid_r || (valid_r != '0);
    for (int unsigned c = 0; c < NUM_RD; c++) begin
      o_busy = o_busy || active_r[c] || (pend_count[c] != '0);
    end
  end

  for (genvar c = 0; c < NUM_RD; c++) begin : g_assert
    a_req_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[c] |-> i_req[c].beats != '0);

    a_req_align :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[c] |-> i_req[c].addr[BEAT_LOG2-1:0] == '0);

    a_req_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[c] && !o_req_ready[c] |=> i_req_valid[c] && $stable(
        i_req[c]
    ));

    a_burst_size :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        active_r[c] |-> burst[c] != '0 && burst[c] <= AXI_LEN_W'(BURST_MAX));
  end

  a_rid_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> 32'(i_rid) < NUM_RD);

  a_rid_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rvalid |-> pend_valid[beat_client]);

  a_ar_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_araddr
  ) && $stable(
      o_arlen
  ) && $stable(
      o_arid
  ));

  a_ar_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid |-> ({1'b0, o_araddr[PAGE_LOG2-1:0]} +
      ((PAGE_LOG2 + 1)'(o_arlen) << BEAT_LOG2)) < PAGE_BYTES);

endmodule
