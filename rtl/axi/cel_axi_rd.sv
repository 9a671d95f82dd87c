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
  localparam logic [PAGE_LOG2:0] PAGE_BYTES = 1 << PAGE_LOG2;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;
  localparam int unsigned FIFO_COUNT_W = $clog2(OUTSTANDING + 1);

  // burst splitter and address register
  logic [    NUM_RD-1:0]                   active;
  logic                                    burst_valid;
  logic [  CLIENT_W-1:0]                   burst_client;
  logic [AXI_ADDR_W-1:0]                   burst_addr;
  logic [ AXI_LEN_W-1:0]                   burst_beats;
  logic                                    burst_last;
  logic                                    ar_free;
  logic                                    ar_load;
  logic                                    arvalid_r;
  logic                                    arvalid_nxt;
  logic [  CLIENT_W-1:0]                   arid_r;
  logic [AXI_ADDR_W-1:0]                   araddr_r;
  logic [           7:0]                   arlen_r;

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

  cel_axi_split #(
      .NUM_CLIENTS(NUM_RD)
  ) u_split (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (i_req_valid),
      .o_req_ready   (o_req_ready),
      .i_req         (i_req),
      .i_room        (pend_ready),
      .o_active      (active),
      .o_burst_valid (burst_valid),
      .i_burst_ready (ar_free),
      .o_burst_client(burst_client),
      .o_burst_addr  (burst_addr),
      .o_burst_beats (burst_beats),
      .o_burst_last  (burst_last)
  );

  assign ar_free = !arvalid_r || i_arready;
  assign ar_load = burst_valid && ar_free;
  assign arvalid_nxt = ar_load || (arvalid_r && !i_arready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
    end else begin
      arvalid_r <= arvalid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (ar_load) begin
      arid_r   <= burst_client;
      araddr_r <= burst_addr;
      arlen_r  <= 8'(burst_beats - 1'b1);
    end
  end

  assign o_arvalid = arvalid_r;
  assign o_arid = AXI_ID_W'(arid_r);
  assign o_araddr = araddr_r;
  assign o_arlen = arlen_r;

  // read data routing
  assign o_rready = i_rst_n;
  assign beat = i_rvalid && o_rready;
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
        .i_data (burst_last),
        .o_valid(pend_valid[c]),
        .i_ready(pend_pop[c]),
        .o_data (pend_last[c]),
        .o_count(pend_count[c])
    );

    assign pend_push[c] = ar_load && (burst_client == CLIENT_W'(IDX));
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
    if (!i_rst_n) begin
      err_r <= 1'b0;
    end else if (beat) begin
      err_r <= (i_rresp == AXI_RESP_SLVERR) || (i_rresp == AXI_RESP_DECERR);
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat) begin
      data_r <= i_rdata;
    end
  end

  assign o_valid = valid_r;
  assign o_last  = last_r;
  assign o_data  = data_r;
  assign o_err   = err_r;

  always_comb begin
    o_busy = arvalid_r || (valid_r != '0);
    for (int unsigned c = 0; c < NUM_RD; c++) begin
      o_busy = o_busy || active[c] || (pend_count[c] != '0);
    end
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
