module cel_t1_check_read
  import cel_pkg::*;
#(
    localparam int unsigned KMAX = 4,
    localparam int unsigned TOTAL_W = Z * KMAX
) (
    input  logic [  ROW_W-1:0]              i_row,
    input  logic [ MB_MAX-1:0][TOTAL_W-1:0] i_total,
    output logic [TOTAL_W-1:0]              o_total
);

  assign o_total = i_total[i_row];

endmodule
