module cel_code_check
  import cel_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_start,
    input  cel_code_dims_t               i_dims,
    input  logic                         i_valid,
    input  logic           [  ROW_W-1:0] i_row,
    input  logic           [  COL_W-1:0] i_col,
    input  logic           [SHIFT_W-1:0] i_shift,
    input  logic                         i_finish,
    output logic                         o_fail,
    output logic           [        3:0] o_reason
);

  localparam logic [3:0] REASON_ROWS = 4'd1;
  localparam logic [3:0] REASON_COLUMNS = 4'd2;
  localparam logic [3:0] REASON_COUNT = 4'd3;
  localparam logic [3:0] REASON_ENTRY = 4'd4;
  localparam logic [3:0] REASON_PARITY = 4'd5;
  localparam logic [3:0] REASON_WEIGHT = 4'd6;
  localparam logic [2:0] PARITY_FIRST_WEIGHT = 3'd3;
  localparam logic [2:0] PARITY_WEIGHT = 3'd2;

  logic             first_r;
  logic             first_nxt;
  logic [ MB_W-1:0] mb_r;
  logic [ MB_W-1:0] mb_nxt;
  logic [COL_W-1:0] nb_r;
  logic [COL_W-1:0] nb_nxt;
  logic [COL_W-1:0] kb_r;
  logic [COL_W-1:0] kb_nxt;
  logic [COL_W-1:0] prev_col_r;
  logic [COL_W-1:0] prev_col_nxt;
  logic [ROW_W-1:0] prev_row_r;
  logic [ROW_W-1:0] prev_row_nxt;
  logic [      2:0] weight_r;
  logic [      2:0] weight_nxt;
  logic [  Z_W-1:0] parity_shift_r;
  logic [  Z_W-1:0] parity_shift_nxt;

  logic             dims_fail;
  logic [      3:0] dims_reason;
  logic [ MB_W-1:0] row_ext;
  logic             last_row;
  logic [  Z_W-1:0] shift_mod;
  logic             identity;
  logic [COL_W-1:0] stair;
  logic             new_col;
  logic [      2:0] weight;
  logic [COL_W-1:0] lowest_skipped;
  logic             entry_bad;
  logic             close_fail;
  logic [      3:0] close_reason;
  logic             skip_fail;
  logic             place_fail;
  logic [      3:0] place_reason;
  logic             final_skip_fail;
  logic             unused_shift;

  function automatic logic column_short(input logic [COL_W-1:0] col, input logic [2:0] count,
                                        input logic [COL_W-1:0] kb);
    if (col < kb) begin
      return count < 3'(INFO_WEIGHT_MIN);
    end else if (col == kb) begin
      return count != PARITY_FIRST_WEIGHT;
    end
    return count != PARITY_WEIGHT;
  endfunction

  // dimensions
  always_comb begin
    dims_fail   = 1'b1;
    dims_reason = '0;
    if ((i_dims.mb < MB_W'(MB_MIN)) || (i_dims.mb > MB_W'(MB_MAX))) begin
      dims_reason = REASON_ROWS;
    end else if ((i_dims.nb > COL_W'(NB_MAX)) || (i_dims.nb <= COL_W'(i_dims.mb))) begin
      dims_reason = REASON_COLUMNS;
    end else if (i_dims.count > CIRC_W'(MAX_CIRC)) begin
      dims_reason = REASON_COUNT;
    end else begin
      dims_fail = 1'b0;
    end
  end

  // the small build takes shifts modulo its Z
  assign unused_shift = ^i_shift;

  // one entry
  assign row_ext = MB_W'(i_row);
  assign last_row = (row_ext + 1'b1) == mb_r;
  assign shift_mod = i_shift[Z_W-1:0];
  assign identity = (shift_mod == '0);
  assign stair = i_col - kb_r;
  assign new_col = first_r || (i_col != prev_col_r);
  assign weight = new_col ? 3'd0 : weight_r;
  assign lowest_skipped = first_r ? '0 : prev_col_r + 1'b1;

  assign entry_bad = (row_ext >= mb_r) || (i_col >= nb_r)
      || (!first_r && ((i_col < prev_col_r) || ((i_col == prev_col_r) && (i_row <= prev_row_r))));

  assign close_fail = new_col && !first_r && column_short(prev_col_r, weight_r, kb_r);
  assign close_reason = (prev_col_r < kb_r) ? REASON_WEIGHT : REASON_PARITY;
  assign skip_fail = new_col && (i_col > lowest_skipped);

  always_comb begin
    place_fail   = 1'b0;
    place_reason = REASON_PARITY;
    if (i_col < kb_r) begin
      place_fail   = (weight >= 3'(INFO_WEIGHT_MAX));
      place_reason = REASON_WEIGHT;
    end else if (i_col == kb_r) begin
      unique case (weight)
        3'd0: place_fail = (i_row != '0);
        3'd1: place_fail = last_row || !identity;
        3'd2: place_fail = !last_row || (shift_mod != parity_shift_r);
        default: place_fail = 1'b1;
      endcase
    end else begin
      unique case (weight)
        3'd0: place_fail = ((COL_W'(i_row) + 1'b1) != stair) || !identity;
        3'd1: place_fail = (COL_W'(i_row) != stair) || !identity;
        default: place_fail = 1'b1;
      endcase
    end
  end

  assign final_skip_fail = lowest_skipped < nb_r;

  // first failure in entry order, an out-of-order entry first
  always_comb begin
    o_fail   = 1'b0;
    o_reason = '0;
    if (i_start) begin
      o_fail   = dims_fail;
      o_reason = dims_reason;
    end else if (i_valid) begin
      o_fail = 1'b1;
      if (entry_bad) begin
        o_reason = REASON_ENTRY;
      end else if (close_fail) begin
        o_reason = close_reason;
      end else if (skip_fail) begin
        o_reason = (lowest_skipped < kb_r) ? REASON_WEIGHT : REASON_PARITY;
      end else if (place_fail) begin
        o_reason = place_reason;
      end else begin
        o_fail = 1'b0;
      end
    end else if (i_finish) begin
      o_fail = 1'b1;
      if (!first_r && column_short(prev_col_r, weight_r, kb_r)) begin
        o_reason = close_reason;
      end else if (final_skip_fail) begin
        o_reason = (lowest_skipped < kb_r) ? REASON_WEIGHT : REASON_PARITY;
      end else begin
        o_fail = 1'b0;
      end
    end
  end

  always_comb begin
    first_nxt = first_r;
    mb_nxt = mb_r;
    nb_nxt = nb_r;
    kb_nxt = kb_r;
    prev_col_nxt = prev_col_r;
    prev_row_nxt = prev_row_r;
    weight_nxt = weight_r;
    parity_shift_nxt = parity_shift_r;
    if (i_start) begin
      first_nxt = 1'b1;
      mb_nxt = i_dims.mb;
      nb_nxt = i_dims.nb;
      kb_nxt = i_dims.nb - COL_W'(i_dims.mb);
      weight_nxt = '0;
    end else if (i_valid) begin
      first_nxt = 1'b0;
      prev_col_nxt = i_col;
      prev_row_nxt = i_row;
      weight_nxt = (weight == 3'd7) ? weight : weight + 1'b1;
      if ((i_col == kb_r) && (weight == '0)) begin
        parity_shift_nxt = shift_mod;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_r <= 1'b1;
      mb_r <= '0;
      nb_r <= '0;
      kb_r <= '0;
      prev_col_r <= '0;
      prev_row_r <= '0;
      weight_r <= '0;
      parity_shift_r <= '0;
    end else begin
      first_r <= first_nxt;
      mb_r <= mb_nxt;
      nb_r <= nb_nxt;
      kb_r <= kb_nxt;
      prev_col_r <= prev_col_nxt;
      prev_row_r <= prev_row_nxt;
      weight_r <= weight_nxt;
      parity_shift_r <= parity_shift_nxt;
    end
  end

  a_one_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0({i_start, i_valid, i_finish}));

endmodule
