module cel_t2_ecc_ram #(
    parameter  int unsigned WIDTH       = 2048,
    parameter  int unsigned DEPTH       = 80,
    parameter  bit          OUT_REG     = 1'b1,
    parameter  int unsigned PART_GROUPS = 8,
    localparam int unsigned ADDR_W      = $clog2(DEPTH)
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
  localparam int unsigned GROUPS = WIDTH / GROUP_W;
  localparam int unsigned PARTS = (GROUPS + PART_GROUPS - 1) / PART_GROUPS;
  localparam int unsigned PART_W = PART_GROUPS * GROUP_W;

  logic [PARTS-1:0] part_valid;
  logic [PARTS-1:0] part_single;
  logic [PARTS-1:0] part_double;

  // parts of PART_GROUPS groups, the last one takes the rest
  for (genvar p = 0; p < PARTS; p++) begin : g_part
    localparam int unsigned LOW = p * PART_W;
    localparam int unsigned SIZE = (p + 1 < PARTS) ? PART_W : WIDTH - LOW;

    cel_t2_ram_part #(
        .WIDTH  (SIZE),
        .DEPTH  (DEPTH),
        .OUT_REG(OUT_REG)
    ) u_part (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_we_next   (i_we_next),
        .i_waddr_next(i_waddr_next),
        .i_wdata     (i_wdata[LOW+:SIZE]),
        .i_re_next   (i_re_next),
        .i_raddr_next(i_raddr_next),
        .o_valid     (part_valid[p]),
        .o_rdata     (o_rdata[LOW+:SIZE]),
        .o_single    (part_single[p]),
        .o_double    (part_double[p])
    );
  end

  assign o_valid  = &part_valid;
  assign o_single = |part_single;
  assign o_double = |part_double;

  // assertions
  a_whole_groups :
  assert property (@(posedge i_clk) WIDTH % GROUP_W == 0);

endmodule
