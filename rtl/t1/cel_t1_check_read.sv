module cel_t1_check_read
  import cel_pkg::*;
#(
    parameter int unsigned SLOT = 0,
    localparam int unsigned SLOTS = 8,
    localparam int unsigned SPAN = 3,
    localparam int unsigned SLOT_ROWS = MB_MAX * SPAN / SLOTS,
    localparam int unsigned KMAX = 4,
    localparam int unsigned TOTAL_W = Z * KMAX
) (
    input  logic [    ROW_W-1:0]              i_row,
    input  logic [SLOT_ROWS-1:0][TOTAL_W-1:0] i_total,
    output logic [  TOTAL_W-1:0]              o_total
);

  logic [SLOT_ROWS-1:0] pick;

  // entry n is row (SLOT - n mod 3) mod 8, plus 8 in the upper half
  always_comb begin
    for (int unsigned n = 0; n < SLOT_ROWS; n++) begin
      pick[n] = (i_row == ROW_W'(((SLOT + SLOTS - n % SPAN) % SLOTS) + SLOTS * (n / SPAN)));
    end
  end

  always_comb begin
    o_total = '0;
    for (int unsigned n = 0; n < SLOT_ROWS; n++) begin
      o_total |= pick[n] ? i_total[n] : '0;
    end
  end

endmodule
