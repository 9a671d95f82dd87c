module cel_t1_back
  import cel_pkg::*;
#(
    localparam int unsigned SLOTS = 8,
    localparam int unsigned KMAX = 4,
    localparam int unsigned LANE_W = KMAX + 1,
    localparam int unsigned DELTA_W = Z * LANE_W,
    localparam int unsigned BANKS = 8,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned COL_WORDS = NB_MAX / BANKS,
    localparam int unsigned COL_ADDR_W = $clog2(COL_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    // stage 6: scatter shift
    input logic                          i_valid6,
    input logic [SLOTS-1:0][    Z_W-1:0] i_shift6,
    input logic [SLOTS-1:0][DELTA_W-1:0] i_delta6,
    input logic [SLOTS-1:0][      Z-1:0] i_dec6,
    input logic [SLOTS-1:0][      Z-1:0] i_hard6,
    input logic [SLOTS-1:0]              i_last6,

    // stage 7: commit to the check totals
    input  logic                          i_valid7,
    input  logic [SLOTS-1:0]              i_live7,
    input  logic [SLOTS-1:0][  ROW_W-1:0] i_row7,
    output logic [SLOTS-1:0]              o_up_valid,
    output logic [SLOTS-1:0][  ROW_W-1:0] o_up_row,
    output logic [SLOTS-1:0][DELTA_W-1:0] o_up_delta,

    // stage 8: decision write
    input  logic                             i_valid8,
    input  logic [SLOTS-1:0][     COL_W-1:0] i_fc8,
    output logic [BANKS-1:0]                 o_dec_we,
    output logic [BANKS-1:0][COL_ADDR_W-1:0] o_dec_waddr,
    output logic [BANKS-1:0][         Z-1:0] o_dec_wdata,
    output logic [BANKS-1:0][         Z-1:0] o_dec_whard
);

  logic [SLOTS-1:0][DELTA_W-1:0] scattered;
  logic [SLOTS-1:0]              unused_scatter_valid;
  logic [SLOTS-1:0][      Z-1:0] dec7_r;
  logic [SLOTS-1:0][      Z-1:0] dec8_r;
  logic [SLOTS-1:0][      Z-1:0] hard7_r;
  logic [SLOTS-1:0][      Z-1:0] hard8_r;
  logic [SLOTS-1:0]              last7_r;
  logic [SLOTS-1:0]              last8_r;

  // stage 6
  for (genvar j = 0; j < SLOTS; j++) begin : g_scatter
    cel_circ_shift #(
        .LANES  (Z),
        .LANE_W (LANE_W),
        .STAGES (1),
        .INVERSE(1'b0)
    ) u_scatter (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid6),
        .i_shift(i_shift6[j]),
        .i_data (i_delta6[j]),
        .o_valid(unused_scatter_valid[j]),
        .o_data (scattered[j])
    );
  end

  always_ff @(posedge i_clk) begin
    dec7_r  <= i_dec6;
    last7_r <= i_last6;
    dec8_r  <= dec7_r;
    hard7_r <= i_hard6;
    hard8_r <= hard7_r;
    last8_r <= last7_r;
  end

  // stage 7: every column lies in one word, so each slot commits its own edges
  always_comb begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      o_up_valid[j] = i_valid7 && i_live7[j];
      o_up_row[j]   = i_row7[j];
      o_up_delta[j] = scattered[j];
    end
  end

  // stage 8: one decision per column, each in its own bank, with the column's hard read
  always_comb begin
    o_dec_we    = '0;
    o_dec_waddr = '0;
    o_dec_wdata = '0;
    o_dec_whard = '0;
    for (int unsigned j = 0; j < SLOTS; j++) begin
      if (i_valid8 && last8_r[j]) begin
        o_dec_we[i_fc8[j][BANK_W-1:0]]    = 1'b1;
        o_dec_waddr[i_fc8[j][BANK_W-1:0]] = COL_ADDR_W'(i_fc8[j] >> BANK_W);
        o_dec_wdata[i_fc8[j][BANK_W-1:0]] = dec8_r[j];
        o_dec_whard[i_fc8[j][BANK_W-1:0]] = hard8_r[j];
      end
    end
  end

  a_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid8 |-> $countones(
      o_dec_we
  ) == $countones(
      last8_r
  ));

endmodule
