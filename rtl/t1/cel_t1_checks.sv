module cel_t1_checks
  import cel_pkg::*;
#(
    localparam int unsigned SLOTS = 8,
    localparam int unsigned SPAN = 3,
    localparam int unsigned SLOT_ROWS = MB_MAX * SPAN / SLOTS,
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

    input logic [SLOTS-1:0]              i_up_valid,
    input logic [SLOTS-1:0][  ROW_W-1:0] i_up_row,
    input logic [SLOTS-1:0][DELTA_W-1:0] i_up_delta,

    output logic o_zero
);

  logic [MB_MAX-1:0][TOTAL_W-1:0] total;
  logic [MB_MAX-1:0]              row_zero;

  // row r takes its updates from slots r mod 8 to r mod 8 + 2
  for (genvar r = 0; r < MB_MAX; r++) begin : g_row
    localparam int unsigned BASE = r % SLOTS;

    logic [SPAN-1:0]              up_valid;
    logic [SPAN-1:0][  ROW_W-1:0] up_row;
    logic [SPAN-1:0][DELTA_W-1:0] up_delta;

    for (genvar i = 0; i < SPAN; i++) begin : g_source
      localparam int unsigned SLOT = (BASE + i) % SLOTS;
      assign up_valid[i] = i_up_valid[SLOT];
      assign up_row[i]   = i_up_row[SLOT];
      assign up_delta[i] = i_up_delta[SLOT];
    end

    cel_t1_check_row #(
        .SOURCES(SPAN),
        .ROW    (r)
    ) u_row (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_n),
        .i_clear   (i_clear),
        .i_up_valid(up_valid),
        .i_up_row  (up_row),
        .i_up_delta(up_delta),
        .o_total   (total[r]),
        .o_zero    (row_zero[r])
    );
  end

  // slot j reads the rows whose residue is j, j - 1 or j - 2
  for (genvar j = 0; j < SLOTS; j++) begin : g_read
    logic [SLOT_ROWS-1:0][TOTAL_W-1:0] slot_total;

    for (genvar n = 0; n < SLOT_ROWS; n++) begin : g_pick
      localparam int unsigned ROW = ((j + SLOTS - n % SPAN) % SLOTS) + SLOTS * (n / SPAN);
      assign slot_total[n] = total[ROW];
    end

    cel_t1_check_read #(
        .SLOT(j)
    ) u_read (
        .i_row  (i_rd_row[j]),
        .i_total(slot_total),
        .o_total(o_rd_total[j])
    );
  end

  assign o_zero = &row_zero;

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_up_valid));

  a_clear_alone :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_clear |-> i_up_valid == '0);

  for (genvar j = 0; j < SLOTS; j++) begin : g_bound
    a_row_of_slot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_up_valid[j] |-> ((32'(i_up_row[j]) % SLOTS) + SLOTS - j) % SLOTS == 0
        || ((32'(i_up_row[j]) % SLOTS) + SLOTS - j) % SLOTS >= SLOTS - SPAN + 1);
  end

endmodule
