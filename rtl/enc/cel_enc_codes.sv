module cel_enc_codes
  import cel_pkg::*;
(
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    input  logic                                    i_bcast_valid,
    input  cel_bcast_t                              i_bcast,
    output logic       [NUM_CODES-1:0][SHIFT_W-1:0] o_shift_a,
    output logic       [NUM_CODES-1:0][  ROW_W-1:0] o_row_mid
);

  logic [    COL_W-1:0]              kb_r;
  logic [    COL_W-1:0]              kb_nxt;
  logic [    ROW_W-1:0]              last_row_r;
  logic [    ROW_W-1:0]              last_row_nxt;
  logic [  SHIFT_W-1:0]              shift_a_r;
  logic [  SHIFT_W-1:0]              shift_a_nxt;
  logic [    ROW_W-1:0]              row_mid_r;
  logic [    ROW_W-1:0]              row_mid_nxt;
  logic [NUM_CODES-1:0][SHIFT_W-1:0] code_shift_a_r;
  logic [NUM_CODES-1:0][SHIFT_W-1:0] code_shift_a_nxt;
  logic [NUM_CODES-1:0][  ROW_W-1:0] code_row_mid_r;
  logic [NUM_CODES-1:0][  ROW_W-1:0] code_row_mid_nxt;
  logic                              unused_count;

  assign unused_count = ^i_bcast.count;

  // the first parity column (kb) carries a in rows 0 and mb-1 and the identity in row r_mid
  always_comb begin
    kb_nxt           = kb_r;
    last_row_nxt     = last_row_r;
    shift_a_nxt      = shift_a_r;
    row_mid_nxt      = row_mid_r;
    code_shift_a_nxt = code_shift_a_r;
    code_row_mid_nxt = code_row_mid_r;

    if (i_bcast_valid) begin
      case (i_bcast.kind)
        BC_HEADER: begin
          kb_nxt       = i_bcast.nb - COL_W'(i_bcast.mb);
          last_row_nxt = ROW_W'(i_bcast.mb - 1'b1);
          shift_a_nxt  = '0;
          row_mid_nxt  = '0;
        end
        BC_ENTRY: begin
          if (i_bcast.col == kb_r) begin
            if (i_bcast.row == '0) begin
              shift_a_nxt = i_bcast.shift;
            end else if (i_bcast.row != last_row_r) begin
              row_mid_nxt = i_bcast.row;
            end
          end
        end
        BC_COMMIT: begin
          code_shift_a_nxt[i_bcast.code] = shift_a_r;
          code_row_mid_nxt[i_bcast.code] = row_mid_r;
        end
        BC_CANCEL: begin
        end
        default: begin
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kb_r           <= '0;
      last_row_r     <= '0;
      shift_a_r      <= '0;
      row_mid_r      <= '0;
      code_shift_a_r <= '0;
      code_row_mid_r <= '0;
    end else begin
      kb_r           <= kb_nxt;
      last_row_r     <= last_row_nxt;
      shift_a_r      <= shift_a_nxt;
      row_mid_r      <= row_mid_nxt;
      code_shift_a_r <= code_shift_a_nxt;
      code_row_mid_r <= code_row_mid_nxt;
    end
  end

  assign o_shift_a = code_shift_a_r;
  assign o_row_mid = code_row_mid_r;

  // the code table commits only codes with a dual-diagonal parity part
  a_row_mid_found :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_bcast_valid && i_bcast.kind == BC_COMMIT |-> row_mid_r != '0 && row_mid_r < last_row_r);

endmodule
