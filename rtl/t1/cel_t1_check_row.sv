module cel_t1_check_row
  import cel_pkg::*;
#(
    parameter int unsigned SOURCES = 12,
    parameter int unsigned ROW = 0,
    localparam int unsigned KMAX = 4,
    localparam int unsigned LANE_W = KMAX + 1,
    localparam int unsigned TOTAL_W = Z * KMAX,
    localparam int unsigned DELTA_W = Z * LANE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,

    input logic [SOURCES-1:0]              i_up_valid,
    input logic [SOURCES-1:0][  ROW_W-1:0] i_up_row,
    input logic [SOURCES-1:0][DELTA_W-1:0] i_up_delta,

    output logic [TOTAL_W-1:0] o_total,
    output logic               o_zero
);

  logic [SOURCES-1:0]              hit;
  logic [SOURCES-1:0][DELTA_W-1:0] masked;
  logic [DELTA_W-1:0]              merged;
  logic [TOTAL_W-1:0]              total_r;
  logic [TOTAL_W-1:0]              total_nxt;
  logic [      Z-1:0]              syndrome_r;
  logic [      Z-1:0]              syndrome_nxt;

  // deltas aimed at this row
  always_comb begin
    for (int unsigned s = 0; s < SOURCES; s++) begin
      hit[s]    = i_up_valid[s] && (i_up_row[s] == ROW_W'(ROW));
      masked[s] = hit[s] ? i_up_delta[s] : '0;
    end
  end

  always_comb begin
    merged = '0;
    for (int unsigned s = 0; s < SOURCES; s++) begin
      merged = merged ^ masked[s];
    end
  end

  always_comb begin
    for (int unsigned l = 0; l < Z; l++) begin
      total_nxt[l*KMAX+:KMAX] = total_r[l*KMAX+:KMAX] ^ merged[l*LANE_W+:KMAX];
      syndrome_nxt[l] = syndrome_r[l] ^ merged[l*LANE_W+KMAX];
    end
    if (i_clear) begin
      total_nxt    = '0;
      syndrome_nxt = '0;
    end
  end

  // data state, cleared when a frame starts
  always_ff @(posedge i_clk) begin
    total_r    <= total_nxt;
    syndrome_r <= syndrome_nxt;
  end

  assign o_total = total_r;
  assign o_zero  = ~|syndrome_r;

  a_hit_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(hit));

endmodule
