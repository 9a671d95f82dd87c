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

  logic [MB_MAX-1:0][TOTAL_W-1:0] total;
  logic [MB_MAX-1:0]              row_zero;

  // One module per row and one per read slot, so that hierarchical synthesis maps them one at a
  // time. Every row merges every source because any slot and any held part can reach any row.
  for (genvar r = 0; r < MB_MAX; r++) begin : g_row
    cel_t1_check_row #(
        .SOURCES(SOURCES),
        .ROW    (r)
    ) u_row (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_clear   (i_clear),
        .i_up_valid(i_up_valid),
        .i_up_row  (i_up_row),
        .i_up_delta(i_up_delta),
        .o_total   (total[r]),
        .o_zero    (row_zero[r])
    );
  end

  for (genvar j = 0; j < SLOTS; j++) begin : g_read
    cel_t1_check_read u_read (
        .i_row  (i_rd_row[j]),
        .i_total(total),
        .o_total(o_rd_total[j])
    );
  end

  assign o_zero = &row_zero;

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_up_valid));

  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> i_up_valid == '0);

endmodule
