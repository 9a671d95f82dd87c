module cel_qc_accum #(
    parameter int unsigned Z = cel_pkg::Z,
    parameter int unsigned MB_MAX = cel_pkg::MB_MAX,
    parameter int unsigned WEIGHT = cel_pkg::COL_WEIGHT_MAX,
    parameter int unsigned SHIFT_STAGES = 2
) (
    input  logic                                       i_clk,
    input  logic                                       i_rst_n,
    input  logic                                       i_clear,
    input  logic                                       i_valid,
    input  logic                   [     Z-1:0]        i_data,
    input  cel_pkg::cel_col_word_t                     i_col,
    output logic                   [MB_MAX-1:0][Z-1:0] o_rows,
    output logic                                       o_busy
);

  localparam int unsigned LANE_SHIFT_W = $clog2(Z);

  logic [WEIGHT-1:0][             Z-1:0] shifted;
  logic [WEIGHT-1:0]                     shifted_valid;
  logic [WEIGHT-1:0][cel_pkg::ROW_W-1:0] shifted_row;
  logic [MB_MAX-1:0][             Z-1:0] rows_r;
  logic [MB_MAX-1:0][             Z-1:0] rows_nxt;
  logic [WEIGHT-1:0]                     stage_busy;

  // one shifter per entry slot
  for (genvar k = 0; k < WEIGHT; k++) begin : g_slot
    logic [cel_pkg::ROW_W-1:0] row_delay [SHIFT_STAGES+1];
    logic                      busy_delay[SHIFT_STAGES+1];

    cel_circ_shift #(
        .LANES  (Z),
        .LANE_W (1),
        .STAGES (SHIFT_STAGES),
        .INVERSE(1'b0)
    ) u_shift (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid && i_col[k].valid),
        .i_shift(i_col[k].shift[LANE_SHIFT_W-1:0]),
        .i_data (i_data),
        .o_valid(shifted_valid[k]),
        .o_data (shifted[k])
    );

    assign row_delay[0]  = i_col[k].row;
    assign busy_delay[0] = 1'b0;

    for (genvar s = 0; s < SHIFT_STAGES; s++) begin : g_delay
      logic [cel_pkg::ROW_W-1:0] row_r;
      logic                      busy_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          busy_r <= 1'b0;
        end else begin
          busy_r <= (s == 0) ? (i_valid && i_col[k].valid) : busy_delay[s];
        end
      end

      always_ff @(posedge i_clk) begin
        row_r <= row_delay[s];
      end

      assign row_delay[s+1]  = row_r;
      assign busy_delay[s+1] = busy_r;
    end

    assign shifted_row[k] = row_delay[SHIFT_STAGES];

    logic [SHIFT_STAGES:0] busy_any;
    for (genvar s = 0; s <= SHIFT_STAGES; s++) begin : g_busy
      assign busy_any[s] = busy_delay[s];
    end
    assign stage_busy[k] = |busy_any;
  end

  // fold the shifted words into their rows
  always_comb begin
    rows_nxt = rows_r;
    if (i_clear) begin
      rows_nxt = '{default: '0};
    end
    for (int unsigned k = 0; k < WEIGHT; k++) begin
      for (int unsigned r = 0; r < MB_MAX; r++) begin
        if (shifted_valid[k] && (shifted_row[k] == cel_pkg::ROW_W'(r))) begin
          rows_nxt[r] = rows_nxt[r] ^ shifted[k];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rows_r <= '0;
    end else begin
      rows_r <= rows_nxt;
    end
  end

  assign o_rows = rows_r;
  assign o_busy = |stage_busy;

  for (genvar k = 0; k < WEIGHT; k++) begin : g_check
    a_row_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_valid && i_col[k].valid |-> 32'(i_col[k].row) < MB_MAX);
  end

endmodule
