module cel_t1_checks
  import cel_pkg::*;
#(
    parameter int unsigned SOURCES = 12,
    localparam int unsigned SLOTS = 8,
    localparam int unsigned KMAX = 4,
    localparam int unsigned LANE_W = KMAX + 1,
    localparam int unsigned TOTAL_W = Z * KMAX,
    localparam int unsigned DELTA_W = Z * LANE_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_clear,

    input  logic [SLOTS-1:0][  ROW_W-1:0] i_rd_row,
    output logic [SLOTS-1:0][TOTAL_W-1:0] o_rd_total,

    input logic [SOURCES-1:0]              i_up_valid,
    input logic [SOURCES-1:0][  ROW_W-1:0] i_up_row,
    input logic [SOURCES-1:0][DELTA_W-1:0] i_up_delta,

    output logic o_zero
);

  logic [MB_MAX-1:0][TOTAL_W-1:0] total_r;
  logic [MB_MAX-1:0][TOTAL_W-1:0] total_nxt;
  logic [MB_MAX-1:0][      Z-1:0] syndrome_r;
  logic [MB_MAX-1:0][      Z-1:0] syndrome_nxt;
  logic [MB_MAX-1:0][SOURCES-1:0] hit;

  always_comb begin
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      for (int unsigned s = 0; s < SOURCES; s++) begin
        hit[r][s] = i_up_valid[s] && (i_up_row[s] == ROW_W'(r));
      end
    end
  end

  // each row merges the deltas that hit it before they meet its running total
  for (genvar r = 0; r < MB_MAX; r++) begin : g_row
    logic [SOURCES-1:0][DELTA_W-1:0] masked;
    logic [DELTA_W-1:0]              merged;

    for (genvar q = 0; q < SOURCES; q++) begin : g_source
      assign masked[q] = hit[r][q] ? i_up_delta[q] : '0;
    end

    always_comb begin
      merged = '0;
      for (int unsigned q = 0; q < SOURCES; q++) begin
        merged = merged ^ masked[q];
      end
    end

    always_comb begin
      for (int unsigned l = 0; l < Z; l++) begin
        total_nxt[r][l*KMAX+:KMAX] = total_r[r][l*KMAX+:KMAX] ^ merged[l*LANE_W+:KMAX];
        syndrome_nxt[r][l] = syndrome_r[r][l] ^ merged[l*LANE_W+KMAX];
      end
      if (i_clear) begin
        total_nxt[r]    = '0;
        syndrome_nxt[r] = '0;
      end
    end
  end

  // data state, cleared when a frame starts
  always_ff @(posedge i_clk) begin
    total_r    <= total_nxt;
    syndrome_r <= syndrome_nxt;
  end

  // row read ports
  always_comb begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      o_rd_total[j] = total_r[i_rd_row[j]];
    end
  end

  assign o_zero = ~|syndrome_r;

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_up_valid));

  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> i_up_valid == '0);

endmodule
