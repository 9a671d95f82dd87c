module cel_lib_parity_proof #(
    parameter  int unsigned WIDTH    = 256,
    parameter  int unsigned GROUP_W  = 64,
    localparam int unsigned DEPTH    = 2,
    localparam int unsigned GROUPS   = (WIDTH + GROUP_W - 1) / GROUP_W,
    localparam int unsigned STORED_W = WIDTH + GROUPS,
    localparam int unsigned ADDR_W   = $clog2(DEPTH)
) (
    input logic              i_clk,
    input logic              i_we,
    input logic [ADDR_W-1:0] i_waddr,
    input logic [ WIDTH-1:0] i_wdata,
    input logic              i_re,
    input logic [ADDR_W-1:0] i_raddr
);

  typedef logic [GROUPS-1:0][STORED_W-1:0] masks_t;

  // data bit i is checked by group i mod GROUPS, and parity bit g sits above the data
  function automatic masks_t group_masks();
    masks_t masks;
    masks = '0;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      masks[i%GROUPS][i] = 1'b1;
    end
    for (int unsigned g = 0; g < GROUPS; g++) begin
      masks[g][WIDTH+g] = 1'b1;
    end
    return masks;
  endfunction

  localparam masks_t MASKS = group_masks();

  logic [   WIDTH-1:0] rdata;
  logic                error;
  logic                read_r = 1'b0;
  logic [STORED_W-1:0] flips;
  logic [  GROUPS-1:0] odd;

  cel_sram_parity_1r1w #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .GROUP_W(GROUP_W)
  ) u_dut (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_we   (i_we),
      .i_waddr(i_waddr),
      .i_wdata(i_wdata),
      .i_re   (i_re),
      .i_raddr(i_raddr),
      .o_rdata(rdata),
      .o_error(error)
  );

  // the wrapper flags the word in the cycle after its read
  always_ff @(posedge i_clk) begin
    read_r <= i_re;
  end

  // flips that the model placed in the word read
  assign flips = u_dut.u_ram.flips;

  for (genvar g = 0; g < GROUPS; g++) begin : g_odd
    assign odd[g] = ^(flips & MASKS[g]);
  end

  always_comb begin
    if (read_r) begin
      // a group with an odd number of flips is seen, and only then
      assert (error == (|odd));

      // every single flip is flagged
      if ($countones(flips) == 1) begin
        assert (error);
      end
    end
  end

endmodule
