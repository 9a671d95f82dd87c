module cel_pc_weight
  import cel_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_capture,
    input  logic [     MB_MAX-1:0][Z-1:0] i_rows,
    input  logic [  PC_ONES_W-1:0]        i_ones,
    input  logic                          i_ecc_fail,
    output logic                          o_busy,
    output logic                          o_valid,
    output logic [PC_WEIGHT_W-1:0]        o_weight,
    output logic [  PC_ONES_W-1:0]        o_ones,
    output logic                          o_ecc_fail
);

  localparam int unsigned ROW_COUNT_W = $clog2(MB_MAX + 1);
  localparam int unsigned LANE_COUNT_W = $clog2(Z + 1);
  localparam logic [ROW_COUNT_W-1:0] LAST_ROW = 1;

  // captured syndrome, shifted out one block row a cycle
  logic [      MB_MAX-1:0][Z-1:0] rows_r;
  logic [      MB_MAX-1:0][Z-1:0] rows_nxt;
  logic [ ROW_COUNT_W-1:0]        left_r;
  logic [ ROW_COUNT_W-1:0]        left_nxt;
  logic [ PC_WEIGHT_W-1:0]        weight_r;
  logic [ PC_WEIGHT_W-1:0]        weight_nxt;
  logic [   PC_ONES_W-1:0]        ones_r;
  logic [   PC_ONES_W-1:0]        ones_nxt;
  logic                           ecc_fail_r;
  logic                           ecc_fail_nxt;
  logic                           valid_r;
  logic                           valid_nxt;
  logic                           busy_r;
  logic                           busy_nxt;

  logic                           scan;
  logic                           row_valid;
  logic [LANE_COUNT_W-1:0]        row_count;
  logic                           row_last;

  assign scan = (left_r != '0);

  cel_pc_popcount #(
      .WIDTH(Z),
      .TAG_W(1)
  ) u_count (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(scan),
      .i_data (rows_r[0]),
      .i_tag  (left_r == LAST_ROW),
      .o_valid(row_valid),
      .o_count(row_count),
      .o_tag  (row_last)
  );

  always_comb begin
    rows_nxt     = rows_r;
    left_nxt     = left_r;
    weight_nxt   = weight_r;
    ones_nxt     = ones_r;
    ecc_fail_nxt = ecc_fail_r;
    valid_nxt    = 1'b0;
    busy_nxt     = busy_r;

    if (scan) begin
      rows_nxt = rows_r >> Z;
      left_nxt = left_r - 1'b1;
    end

    if (row_valid) begin
      weight_nxt = weight_r + PC_WEIGHT_W'(row_count);
      valid_nxt  = row_last;
      busy_nxt   = !row_last;
    end

    if (i_capture) begin
      rows_nxt     = i_rows;
      left_nxt     = ROW_COUNT_W'(MB_MAX);
      weight_nxt   = '0;
      ones_nxt     = i_ones;
      ecc_fail_nxt = i_ecc_fail;
      busy_nxt     = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      left_r  <= '0;
      valid_r <= 1'b0;
      busy_r  <= 1'b0;
    end else begin
      left_r  <= left_nxt;
      valid_r <= valid_nxt;
      busy_r  <= busy_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    rows_r     <= rows_nxt;
    weight_r   <= weight_nxt;
    ones_r     <= ones_nxt;
    ecc_fail_r <= ecc_fail_nxt;
  end

  assign o_busy = busy_r;
  assign o_valid = valid_r;
  assign o_weight = weight_r;
  assign o_ones = ones_r;
  assign o_ecc_fail = ecc_fail_r;

  a_scan_in_busy :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) scan |-> busy_r);

  a_capture_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_capture |-> !o_busy);

endmodule
