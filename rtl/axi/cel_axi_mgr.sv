module cel_axi_mgr
  import cel_pkg::*;
#(
    parameter int unsigned NUM_RD = NUM_RD_CLIENTS,
    parameter int unsigned NUM_WR = NUM_WR_CLIENTS,
    parameter int unsigned RD_OUTSTANDING = 16,
    parameter int unsigned WR_OUTSTANDING = 16
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic         [    NUM_RD-1:0]                 i_rd_req_valid,
    output logic         [    NUM_RD-1:0]                 o_rd_req_ready,
    input  cel_axi_req_t [    NUM_RD-1:0]                 i_rd_req,
    output logic         [    NUM_RD-1:0]                 o_rd_valid,
    output logic         [AXI_DATA_W-1:0]                 o_rd_data,
    output logic         [    NUM_RD-1:0]                 o_rd_last,
    output logic                                          o_rd_err,
    input  logic         [    NUM_WR-1:0]                 i_wr_req_valid,
    output logic         [    NUM_WR-1:0]                 o_wr_req_ready,
    input  cel_axi_req_t [    NUM_WR-1:0]                 i_wr_req,
    input  logic         [    NUM_WR-1:0]                 i_wr_dvalid,
    output logic         [    NUM_WR-1:0]                 o_wr_dready,
    input  logic         [    NUM_WR-1:0][AXI_DATA_W-1:0] i_wr_data,
    input  logic         [    NUM_WR-1:0][AXI_STRB_W-1:0] i_wr_strb,
    input  logic         [    NUM_WR-1:0]                 i_wr_dlast,
    output logic         [    NUM_WR-1:0]                 o_wr_resp_valid,
    input  logic         [    NUM_WR-1:0]                 i_wr_resp_ready,
    output logic         [    NUM_WR-1:0]                 o_wr_resp_err,
    output logic         [    NUM_WR-1:0]                 o_wr_resp_decerr,
    output logic                                          o_busy,
    output logic                                          o_axi_awvalid,
    input  logic                                          i_axi_awready,
    output logic         [  AXI_ID_W-1:0]                 o_axi_awid,
    output logic         [AXI_ADDR_W-1:0]                 o_axi_awaddr,
    output logic         [           7:0]                 o_axi_awlen,
    output logic         [           2:0]                 o_axi_awsize,
    output logic         [           1:0]                 o_axi_awburst,
    output logic         [           3:0]                 o_axi_awcache,
    output logic         [           2:0]                 o_axi_awprot,
    output logic                                          o_axi_awlock,
    output logic                                          o_axi_wvalid,
    input  logic                                          i_axi_wready,
    output logic         [AXI_DATA_W-1:0]                 o_axi_wdata,
    output logic         [AXI_STRB_W-1:0]                 o_axi_wstrb,
    output logic                                          o_axi_wlast,
    input  logic                                          i_axi_bvalid,
    output logic                                          o_axi_bready,
    input  logic         [  AXI_ID_W-1:0]                 i_axi_bid,
    input  logic         [           1:0]                 i_axi_bresp,
    output logic                                          o_axi_arvalid,
    input  logic                                          i_axi_arready,
    output logic         [  AXI_ID_W-1:0]                 o_axi_arid,
    output logic         [AXI_ADDR_W-1:0]                 o_axi_araddr,
    output logic         [           7:0]                 o_axi_arlen,
    output logic         [           2:0]                 o_axi_arsize,
    output logic         [           1:0]                 o_axi_arburst,
    output logic         [           3:0]                 o_axi_arcache,
    output logic         [           2:0]                 o_axi_arprot,
    output logic                                          o_axi_arlock,
    input  logic                                          i_axi_rvalid,
    output logic                                          o_axi_rready,
    input  logic         [  AXI_ID_W-1:0]                 i_axi_rid,
    input  logic         [AXI_DATA_W-1:0]                 i_axi_rdata,
    input  logic         [           1:0]                 i_axi_rresp,
    input  logic                                          i_axi_rlast
);

  localparam logic [2:0] AXI_SIZE = 3'($clog2(AXI_BEAT_BYTES));
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [3:0] AXI_CACHE_NORMAL = 4'b0011;

  logic rd_busy;
  logic wr_busy;

  cel_axi_rd #(
      .NUM_RD     (NUM_RD),
      .OUTSTANDING(RD_OUTSTANDING)
  ) u_rd (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_req_valid(i_rd_req_valid),
      .o_req_ready(o_rd_req_ready),
      .i_req      (i_rd_req),
      .o_valid    (o_rd_valid),
      .o_data     (o_rd_data),
      .o_last     (o_rd_last),
      .o_err      (o_rd_err),
      .o_busy     (rd_busy),
      .o_arvalid  (o_axi_arvalid),
      .i_arready  (i_axi_arready),
      .o_arid     (o_axi_arid),
      .o_araddr   (o_axi_araddr),
      .o_arlen    (o_axi_arlen),
      .i_rvalid   (i_axi_rvalid),
      .o_rready   (o_axi_rready),
      .i_rid      (i_axi_rid),
      .i_rdata    (i_axi_rdata),
      .i_rresp    (i_axi_rresp),
      .i_rlast    (i_axi_rlast)
  );

  cel_axi_wr #(
      .NUM_WR     (NUM_WR),
      .OUTSTANDING(WR_OUTSTANDING)
  ) u_wr (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (i_wr_req_valid),
      .o_req_ready (o_wr_req_ready),
      .i_req       (i_wr_req),
      .i_dvalid    (i_wr_dvalid),
      .o_dready    (o_wr_dready),
      .i_data      (i_wr_data),
      .i_strb      (i_wr_strb),
      .i_dlast     (i_wr_dlast),
      .o_resp_valid(o_wr_resp_valid),
      .i_resp_ready(i_wr_resp_ready),
      .o_resp_err  (o_wr_resp_err),
      .o_resp_decerr(o_wr_resp_decerr),
      .o_busy      (wr_busy),
      .o_awvalid   (o_axi_awvalid),
      .i_awready   (i_axi_awready),
      .o_awid      (o_axi_awid),
      .o_awaddr    (o_axi_awaddr),
      .o_awlen     (o_axi_awlen),
      .o_wvalid    (o_axi_wvalid),
      .i_wready    (i_axi_wready),
      .o_wdata     (o_axi_wdata),
      .o_wstrb     (o_axi_wstrb),
      .o_wlast     (o_axi_wlast),
      .i_bvalid    (i_axi_bvalid),
      .o_bready    (o_axi_bready),
      .i_bid       (i_axi_bid),
      .i_bresp     (i_axi_bresp)
  );

  assign o_busy = rd_busy || wr_busy;

  // fixed attributes
  assign o_axi_awsize = AXI_SIZE;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awcache = AXI_CACHE_NORMAL;
  assign o_axi_awprot = '0;
  assign o_axi_awlock = 1'b0;
  assign o_axi_arsize = AXI_SIZE;
  assign o_axi_arburst = AXI_BURST_INCR;
  assign o_axi_arcache = AXI_CACHE_NORMAL;
  assign o_axi_arprot = '0;
  assign o_axi_arlock = 1'b0;

endmodule
