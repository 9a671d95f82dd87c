module cel_t2_ecc_ram #(
    parameter  int unsigned WIDTH  = 2048,
    parameter  int unsigned DEPTH  = 80,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_we,
    input logic [ADDR_W-1:0] i_waddr,
    input logic [ WIDTH-1:0] i_wdata,

    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
    output logic              o_valid,
    output logic [ WIDTH-1:0] o_rdata,
    output logic              o_single,
    output logic              o_double
);

  localparam int unsigned GROUP_W = 64;
  localparam int unsigned CHECK_W = 8;
  localparam int unsigned GROUPS = WIDTH / GROUP_W;
  localparam int unsigned STORED_W = WIDTH + GROUPS * CHECK_W;

  logic [STORED_W-1:0] stored_wdata;
  logic [STORED_W-1:0] stored_rdata;
  logic                read_r;
  logic [  GROUPS-1:0] group_valid;
  logic [  GROUPS-1:0] group_single;
  logic [  GROUPS-1:0] group_double;

  // check bits are placed after the data of every group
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
        .OUT_REG(1'b1)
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
      .i_we   (i_we),
      .i_waddr(i_waddr),
      .i_wdata(stored_wdata),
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

  assign o_valid  = &group_valid;
  assign o_single = |group_single;
  assign o_double = |group_double;

  // assertions
  a_whole_groups :
  assert property (@(posedge i_clk) WIDTH % GROUP_W == 0);

  a_write_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> 32'(i_waddr) < DEPTH);

  a_read_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_re |-> 32'(i_raddr) < DEPTH);

endmodule
