module cel_t2_ram_part #(
    parameter  int unsigned WIDTH   = 512,
    parameter  int unsigned DEPTH   = 80,
    parameter  bit          OUT_REG = 1'b1,
    localparam int unsigned ADDR_W  = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_we_next,
    input logic [ADDR_W-1:0] i_waddr_next,
    input logic [ WIDTH-1:0] i_wdata,

    input  logic              i_re_next,
    input  logic [ADDR_W-1:0] i_raddr_next,
    output logic              o_valid,
    output logic [ WIDTH-1:0] o_rdata,
    output logic              o_single,
    output logic              o_double
);

  localparam int unsigned GROUP_W = 64;
  localparam int unsigned CHECK_W = 8;
  localparam int unsigned GROUPS = WIDTH / GROUP_W;
  localparam int unsigned STORED_W = WIDTH + GROUPS * CHECK_W;

  logic                we_r;
  logic [  ADDR_W-1:0] waddr_r;
  logic                re_r;
  logic [  ADDR_W-1:0] raddr_r;
  logic                read_r;
  logic [STORED_W-1:0] stored_wdata;
  logic [STORED_W-1:0] stored_rdata;
  logic [  GROUPS-1:0] group_valid;
  logic [  GROUPS-1:0] group_single;
  logic [  GROUPS-1:0] group_double;

  // Every part keeps its own address registers, so each drives only the tiles of its part. The
  // part is a module of its own so that synthesis does not merge the copies of its neighbours.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      we_r   <= 1'b0;
      re_r   <= 1'b0;
      read_r <= 1'b0;
    end else begin
      we_r   <= i_we_next;
      re_r   <= i_re_next;
      read_r <= re_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_we_next) begin
      waddr_r <= i_waddr_next;
    end
    if (i_re_next) begin
      raddr_r <= i_raddr_next;
    end
  end

  // check bits follow the data of every group
  for (genvar g = 0; g < GROUPS; g++) begin : g_encode
    logic [CHECK_W-1:0] check;

    cel_secded_enc u_enc (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_data (i_wdata[g*GROUP_W+:GROUP_W]),
        .o_check(check)
    );

    assign stored_wdata[g*GROUP_W+:GROUP_W] = i_wdata[g*GROUP_W+:GROUP_W];
    assign stored_wdata[WIDTH+g*CHECK_W+:CHECK_W] = check;
  end

  for (genvar g = 0; g < GROUPS; g++) begin : g_decode
    cel_secded_dec #(
        .OUT_REG(OUT_REG)
    ) u_dec (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (read_r),
        .i_data  (stored_rdata[g*GROUP_W+:GROUP_W]),
        .i_check (stored_rdata[WIDTH+g*CHECK_W+:CHECK_W]),
        .o_valid (group_valid[g]),
        .o_data  (o_rdata[g*GROUP_W+:GROUP_W]),
        .o_single(group_single[g]),
        .o_double(group_double[g])
    );
  end

  cel_sram_1r1w #(
      .WIDTH(STORED_W),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (we_r),
      .i_waddr(waddr_r),
      .i_wdata(stored_wdata),
      .i_re   (re_r),
      .i_raddr(raddr_r),
      .o_rdata(stored_rdata)
  );

  assign o_valid  = &group_valid;
  assign o_single = |group_single;
  assign o_double = |group_double;

  // assertions
  a_whole_groups :
  assert property (@(posedge i_clk) WIDTH % GROUP_W == 0);

  a_write_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we_next |-> 32'(i_waddr_next) < DEPTH);

  a_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_re_next |-> 32'(i_raddr_next) < DEPTH);

endmodule
