module cel_t1_back
  import cel_pkg::*;
#(
    localparam int unsigned SLOTS = 8,
    localparam int unsigned KMAX = 4,
    localparam int unsigned LANE_W = KMAX + 1,
    localparam int unsigned DELTA_W = Z * LANE_W,
    localparam int unsigned HOLD = COL_WEIGHT_MAX - 1,
    localparam int unsigned SOURCES = SLOTS + HOLD,
    localparam int unsigned BANKS = 8,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned COL_WORDS = NB_MAX / BANKS,
    localparam int unsigned COL_ADDR_W = $clog2(COL_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_kill,

    // stage 6: scatter shift
    input logic                          i_valid6,
    input logic [SLOTS-1:0][    Z_W-1:0] i_shift6,
    input logic [SLOTS-1:0][DELTA_W-1:0] i_delta6,
    input logic [SLOTS-1:0][      Z-1:0] i_dec6,
    input logic [SLOTS-1:0][      Z-1:0] i_hard6,
    input logic [SLOTS-1:0]              i_carry6,
    input logic [SLOTS-1:0]              i_last6,

    // stage 7: commit to the check totals
    input  logic                            i_valid7,
    input  logic [  SLOTS-1:0]              i_live7,
    input  logic [  SLOTS-1:0][  ROW_W-1:0] i_row7,
    output logic [SOURCES-1:0]              o_up_valid,
    output logic [SOURCES-1:0][  ROW_W-1:0] o_up_row,
    output logic [SOURCES-1:0][DELTA_W-1:0] o_up_delta,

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
  logic [SLOTS-1:0]              carry7_r;
  logic [SLOTS-1:0]              last7_r;
  logic [SLOTS-1:0]              last8_r;

  logic [ HOLD-1:0]              hold_valid_r;
  logic [ HOLD-1:0]              hold_valid_nxt;
  logic [ HOLD-1:0][  ROW_W-1:0] hold_row_r;
  logic [ HOLD-1:0][DELTA_W-1:0] hold_delta_r;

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
    dec7_r   <= i_dec6;
    carry7_r <= i_carry6;
    last7_r  <= i_last6;
    dec8_r   <= dec7_r;
    hard7_r  <= i_hard6;
    hard8_r  <= hard7_r;
    last8_r  <= last7_r;
  end

  // stage 7: a column that goes on in the next word commits with it, so its first part waits
  always_comb begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      o_up_valid[j] = i_valid7 && i_live7[j] && !carry7_r[j];
      o_up_row[j]   = i_row7[j];
      o_up_delta[j] = scattered[j];
    end
    for (int unsigned h = 0; h < HOLD; h++) begin
      o_up_valid[SLOTS+h] = hold_valid_r[h];
      o_up_row[SLOTS+h]   = hold_row_r[h];
      o_up_delta[SLOTS+h] = hold_delta_r[h];
      hold_valid_nxt[h]   = i_valid7 && i_live7[SLOTS-HOLD+h] && carry7_r[SLOTS-HOLD+h] && !i_kill;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hold_valid_r <= '0;
    end else begin
      hold_valid_r <= hold_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned h = 0; h < HOLD; h++) begin
      hold_row_r[h]   <= i_row7[SLOTS-HOLD+h];
      hold_delta_r[h] <= scattered[SLOTS-HOLD+h];
    end
  end

  // stage 8: one decision per finished column, each in its own bank, with the column's hard read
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

  a_carry_low_slots :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid7 |-> carry7_r[SLOTS-HOLD-1:0] == '0);

  a_carry_then_word :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hold_valid_r != '0 |-> i_valid7);

  a_banks_distinct :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid8 |-> $countones(
      o_dec_we
  ) == $countones(
      last8_r
  ));

endmodule
