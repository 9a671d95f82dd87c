module cel_fb_bank
  import cel_pkg::*;
#(
    parameter int unsigned NUM_REQ = 8,
    parameter int unsigned NUM_WRITERS = 2,
    localparam int unsigned ROWS_PER_PLANE = (FB_PLANE_WORDS + FB_BANKS - 2) / FB_BANKS + 1,
    localparam int unsigned DEPTH = FB_PLANES * ROWS_PER_PLANE,
    localparam int unsigned BANK_ROW_W = $clog2(DEPTH),
    localparam int unsigned ECC_GROUPS = Z / 64,
    localparam int unsigned SRAM_W = Z + 8 * ECC_GROUPS
) (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic [    NUM_REQ-1:0]                 i_req,
    input  logic [    NUM_REQ-1:0][BANK_ROW_W-1:0] i_row,
    input  logic [NUM_WRITERS-1:0][    SRAM_W-1:0] i_wdata,
    output logic [    NUM_REQ-1:0]                 o_grant,
    output logic                                   o_rd_valid,
    output logic [          Z-1:0]                 o_rd_data,
    output logic                                   o_rd_single,
    output logic                                   o_rd_double
);

  localparam int CHECK_BASE = Z;

  logic                  ram_en;
  logic                  ram_we;
  logic [BANK_ROW_W-1:0] ram_row;
  logic [    SRAM_W-1:0] ram_wdata;
  logic [    SRAM_W-1:0] ram_rdata;
  logic                  read_req_r;
  logic                  read_r;
  logic [ECC_GROUPS-1:0] group_valid;
  logic [ECC_GROUPS-1:0] group_single;
  logic [ECC_GROUPS-1:0] group_double;

  cel_fb_rr_arb #(
      .N(NUM_REQ)
  ) u_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (i_req),
      .i_advance(1'b1),
      .o_grant  (o_grant)
  );

  // writers are requesters 0 to NUM_WRITERS-1
  always_comb begin
    ram_row   = '0;
    ram_wdata = '0;
    ram_we    = 1'b0;
    for (int unsigned r = 0; r < NUM_REQ; r++) begin
      if (o_grant[r]) begin
        ram_row = ram_row | i_row[r];
      end
    end
    for (int unsigned w = 0; w < NUM_WRITERS; w++) begin
      if (o_grant[w]) begin
        ram_wdata = ram_wdata | i_wdata[w];
        ram_we    = 1'b1;
      end
    end
  end

  assign ram_en = (o_grant != '0);

  // The RAM registers the request, one address copy per row of tiles, because the arbitration
  // leaves no time to drive the enables of every macro of the bank in the grant cycle. The
  // decoders register the corrected word too, so that the row select and the correction have the
  // whole cycle and the outputs leave from flops. Read data reaches the lanes three cycles after
  // the grant.
  cel_sram_1rw #(
      .WIDTH     (SRAM_W),
      .DEPTH     (DEPTH),
      .GROUP_ROWS(1)
  ) u_ram (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_en   (ram_en),
      .i_we   (ram_we),
      .i_addr (ram_row),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_req_r <= 1'b0;
      read_r     <= 1'b0;
    end else begin
      read_req_r <= ram_en && !ram_we;
      read_r     <= read_req_r;
    end
  end

  // correct into the output registers
  for (genvar g = 0; g < ECC_GROUPS; g++) begin : g_ecc
    cel_secded_dec #(
        .OUT_REG(1'b1)
    ) u_dec (
        .i_clk   (i_clk),
        .i_rst_n (i_rst_n),
        .i_valid (read_r),
        .i_data  (ram_rdata[64*g+:64]),
        .i_check (ram_rdata[CHECK_BASE+8*g+:8]),
        .o_valid (group_valid[g]),
        .o_data  (o_rd_data[64*g+:64]),
        .o_single(group_single[g]),
        .o_double(group_double[g])
    );
  end

  assign o_rd_valid  = &group_valid;
  assign o_rd_single = |group_single;
  assign o_rd_double = |group_double;

  a_writer_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) NUM_WRITERS <= NUM_REQ);

endmodule
