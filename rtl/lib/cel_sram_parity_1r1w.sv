module cel_sram_parity_1r1w #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 64,
    parameter  int unsigned GROUP_W = 64,
    localparam int unsigned GROUPS  = (WIDTH + GROUP_W - 1) / GROUP_W,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic [ WIDTH-1:0] o_rdata,
    output logic              o_error
);

  localparam int unsigned STORED_W = WIDTH + GROUPS;
  localparam int unsigned CHUNKS = (WIDTH + GROUPS - 1) / GROUPS;
  localparam int unsigned PADDED_W = CHUNKS * GROUPS;

  logic [  GROUPS-1:0] wparity;
  logic [  GROUPS-1:0] rparity;
  logic [STORED_W-1:0] stored_rdata;
  logic [PADDED_W-1:0] wdata_padded;
  logic [PADDED_W-1:0] rdata_padded;
  logic                read_r;

  // Bit i belongs to group i mod GROUPS, so that two flipped neighbours land in different groups
  // and are both seen. Folding GROUPS-wide chunks gives that grouping with word-wide operations.
  assign wdata_padded = PADDED_W'(i_wdata);
  assign rdata_padded = PADDED_W'(stored_rdata[WIDTH-1:0]);

  always_comb begin
    wparity = '0;
    rparity = stored_rdata[STORED_W-1:WIDTH];
    for (int unsigned c = 0; c < CHUNKS; c++) begin
      wparity ^= wdata_padded[c*GROUPS+:GROUPS];
      rparity ^= rdata_padded[c*GROUPS+:GROUPS];
    end
  end

  // parity bits sit above the data in every stored word
  cel_sram_1r1w #(
      .WIDTH(STORED_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (i_we),
      .i_waddr(i_waddr),
      .i_wdata({wparity, i_wdata}),
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .o_rdata(stored_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
    end else begin
      read_r <= i_re;
    end
  end

  assign o_rdata = stored_rdata[WIDTH-1:0];
  assign o_error = read_r && (rparity != '0);

endmodule
