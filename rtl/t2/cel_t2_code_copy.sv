module cel_t2_code_copy
  import cel_pkg::*;
  import cel_t2_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_bcast_valid,
    input  cel_bcast_t i_bcast,
    output logic       o_bcast_ack,

    input  logic                         i_list_re,
    input  logic [ SLOTS-1:0]            i_list_present,
    input  logic [CODE_W-1:0]            i_list_code,
    input  logic [ROWS_W-1:0]            i_list_row,
    input  logic [PAIR_W-1:0]            i_list_pair,
    output logic [ SLOTS-1:0][COL_W-1:0] o_list_col,
    output logic [ SLOTS-1:0][  Z_W-1:0] o_list_shift,
    output logic                         o_list_error,

    input  logic [CODE_W-1:0]                   i_count_code,
    input  logic [ROWS_W-1:0]                   i_count_row,
    output logic [ SLOTS-1:0][LIST_COUNT_W-1:0] o_count,

    output logic                 o_corrected,
    output logic                 o_failed,
    output logic [NUM_CODES-1:0] o_bad,

    output cel_code_dims_t [NUM_CODES-1:0] o_dims
);

  localparam int unsigned CODE_DEPTH = MB_MAX * LIST_LEN;
  localparam int unsigned CODE_ADDR_W = $clog2(CODE_DEPTH);

  typedef enum logic [0:0] {
    ST_IDLE,
    ST_ENTRIES
  } state_e;

  state_e state_r;
  state_e state_nxt;
  logic [CODE_W-1:0] code_r;
  logic [CODE_W-1:0] code_nxt;
  cel_code_dims_t hdr_r;
  cel_code_dims_t hdr_nxt;
  logic [NUM_CODES-1:0][MB_MAX-1:0][SLOTS-1:0][LIST_COUNT_W-1:0] count_r;
  logic [NUM_CODES-1:0][MB_MAX-1:0][SLOTS-1:0][LIST_COUNT_W-1:0] count_nxt;
  cel_code_dims_t [NUM_CODES-1:0] dims_r;
  cel_code_dims_t [NUM_CODES-1:0] dims_nxt;
  logic commit_r;
  logic ack_r;

  logic [SLOTS-1:0] list_we_nxt;
  logic [CODE_ADDR_W-1:0] list_waddr_nxt;
  logic [LIST_ENTRY_W-1:0] list_wdata_nxt;

  logic [NUM_CODES-1:0][MB_MAX-1:0][SLOTS-1:0][LIST_COUNT_W-1:0] lead_r;
  logic [NUM_CODES-1:0][MB_MAX-1:0][SLOTS-1:0][LIST_COUNT_W-1:0] lead_nxt;

  // entry held until the next one shows whether its column continues in the next row
  logic held_r;
  logic held_nxt;
  logic [ROWS_W-1:0] held_row_r;
  logic [ROWS_W-1:0] held_row_nxt;
  logic [COL_W-1:0] held_col_r;
  logic [COL_W-1:0] held_col_nxt;
  logic [SHIFT_W-1:0] held_shift_r;
  logic [SHIFT_W-1:0] held_shift_nxt;
  logic col_row0_r;
  logic col_row0_nxt;
  logic place;
  logic leading;
  logic held_parity;
  logic [LIST_COUNT_W-1:0] held_lead;
  logic [LIST_COUNT_W-1:0] held_count;

  logic is_header;
  logic is_entry;
  logic is_commit;
  logic is_cancel;
  logic [SLOTS-1:0][CODE_ADDR_W-1:0] read_addr;
  logic [CODE_W-1:0] read_code_r;
  logic [CODE_W-1:0] data_code_r;
  logic read_r;
  logic data_r;
  logic [NUM_CODES-1:0][SLOTS-1:0][LIST_ENTRY_W-1:0] list_rdata;
  logic [NUM_CODES-1:0][SLOTS-1:0] list_corrected;
  logic [NUM_CODES-1:0][SLOTS-1:0] list_failed;
  logic word_failed;
  logic [NUM_CODES-1:0] bad_r;
  logic [NUM_CODES-1:0] bad_nxt;
  logic corrected_r;
  logic failed_r;

  // rows of a code are laid out LIST_LEN entries apart
  function automatic logic [CODE_ADDR_W-1:0] list_addr(logic [ROWS_W-1:0] row,
                                                       logic [LIST_COUNT_W-1:0] index);
    return CODE_ADDR_W'(row) * CODE_ADDR_W'(LIST_LEN) + CODE_ADDR_W'(index);
  endfunction

  assign is_header = i_bcast_valid && (i_bcast.kind == BC_HEADER);
  assign is_entry = i_bcast_valid && (i_bcast.kind == BC_ENTRY) && (state_r == ST_ENTRIES);
  assign is_commit = i_bcast_valid && (i_bcast.kind == BC_COMMIT) && (state_r == ST_ENTRIES);
  assign is_cancel = i_bcast_valid && (i_bcast.kind == BC_CANCEL);

  // an entry leads its row list when its column also holds the next row, mb - 1 wrapping to 0
  assign place = held_r && (is_entry || is_commit);
  assign leading     = (is_entry && i_bcast.col == held_col_r &&
                        i_bcast.row[ROWS_W-1:0] == held_row_r + 1'b1) ||
                       (col_row0_r && MB_W'(held_row_r) + 1'b1 == hdr_r.mb);
  assign held_parity = held_col_r[0];
  assign held_lead = lead_r[code_r][held_row_r][held_parity];
  assign held_count = count_r[code_r][held_row_r][held_parity];

  // broadcast reader
  always_comb begin
    state_nxt      = state_r;
    code_nxt       = code_r;
    hdr_nxt        = hdr_r;
    count_nxt      = count_r;
    lead_nxt       = lead_r;
    dims_nxt       = dims_r;
    held_nxt       = held_r;
    held_row_nxt   = held_row_r;
    held_col_nxt   = held_col_r;
    held_shift_nxt = held_shift_r;
    col_row0_nxt   = col_row0_r;
    list_we_nxt    = '0;
    list_waddr_nxt = '0;
    list_wdata_nxt = '0;

    // leading entries fill the row list from the front, the others from the back
    if (place) begin
      count_nxt[code_r][held_row_r][held_parity] = held_count + 1'b1;
      list_we_nxt[held_parity] = 1'b1;
      list_wdata_nxt = {held_col_r[COL_W-1:1], held_shift_r};
      if (leading) begin
        lead_nxt[code_r][held_row_r][held_parity] = held_lead + 1'b1;
        list_waddr_nxt = list_addr(held_row_r, held_lead);
      end else begin
        list_waddr_nxt =
            list_addr(held_row_r, LIST_COUNT_W'(LIST_LEN - 1) - (held_count - held_lead));
      end
    end

    if (is_header) begin
      state_nxt               = ST_ENTRIES;
      code_nxt                = i_bcast.code;
      hdr_nxt.mb              = i_bcast.mb;
      hdr_nxt.nb              = i_bcast.nb;
      hdr_nxt.count           = i_bcast.count;
      count_nxt[i_bcast.code] = '0;
      lead_nxt[i_bcast.code]  = '0;
      held_nxt                = 1'b0;
    end else if (is_cancel) begin
      state_nxt = ST_IDLE;
      held_nxt  = 1'b0;
    end else if (is_entry) begin
      held_nxt       = 1'b1;
      held_row_nxt   = i_bcast.row[ROWS_W-1:0];
      held_col_nxt   = i_bcast.col;
      held_shift_nxt = i_bcast.shift;
      if (!held_r || i_bcast.col != held_col_r) begin
        col_row0_nxt = (i_bcast.row == '0);
      end
    end else if (is_commit) begin
      state_nxt        = ST_IDLE;
      dims_nxt[code_r] = hdr_r;
      held_nxt         = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ST_IDLE;
      dims_r   <= '0;
      held_r   <= 1'b0;
      commit_r <= 1'b0;
      ack_r    <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      dims_r   <= dims_nxt;
      held_r   <= held_nxt;
      commit_r <= is_commit;
      ack_r    <= commit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    code_r       <= code_nxt;
    hdr_r        <= hdr_nxt;
    count_r      <= count_nxt;
    lead_r       <= lead_nxt;
    held_row_r   <= held_row_nxt;
    held_col_r   <= held_col_nxt;
    held_shift_r <= held_shift_nxt;
    col_row0_r   <= col_row0_nxt;
  end

  assign o_bcast_ack = ack_r;
  assign o_dims      = dims_r;
  assign o_count     = count_r[i_count_code][i_count_row];

  // read address of the leading entries first, then the others from the last word down
  for (genvar s = 0; s < SLOTS; s++) begin : g_read
    logic [LIST_COUNT_W-1:0] lead;
    logic [LIST_COUNT_W-1:0] index;

    assign lead = lead_r[i_list_code][i_list_row][s];
    assign index = (LIST_COUNT_W'(i_list_pair) < lead) ? LIST_COUNT_W'(i_list_pair)
                   : LIST_COUNT_W'(LIST_LEN - 1) - (LIST_COUNT_W'(i_list_pair) - lead);
    assign read_addr[s] = list_addr(i_list_row, index);
  end

  always_ff @(posedge i_clk) begin
    if (i_list_re) begin
      read_code_r <= i_list_code;
    end
    data_code_r <= read_code_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r <= 1'b0;
      data_r <= 1'b0;
    end else begin
      read_r <= i_list_re;
      data_r <= read_r;
    end
  end

  // Row lists, one RAM per code and column parity, read a cycle after the request. Every RAM has
  // its own address and data registers, which load only for that RAM, so synthesis keeps them
  // apart and no address net drives more than one RAM's tiles. Only the slots that hold an entry
  // are read, because a word past the end of a list may never have been written and would give a
  // false uncorrectable error.
  for (genvar c = 0; c < NUM_CODES; c++) begin : g_code
    for (genvar s = 0; s < SLOTS; s++) begin : g_list
      logic                    we_r;
      logic [ CODE_ADDR_W-1:0] waddr_r;
      logic [LIST_ENTRY_W-1:0] wdata_r;
      logic                    re_r;
      logic [ CODE_ADDR_W-1:0] raddr_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          we_r <= 1'b0;
          re_r <= 1'b0;
        end else begin
          we_r <= list_we_nxt[s] && (code_r == CODE_W'(c));
          re_r <= i_list_re && i_list_present[s] && (i_list_code == CODE_W'(c));
        end
      end

      always_ff @(posedge i_clk) begin
        if (list_we_nxt[s] && (code_r == CODE_W'(c))) begin
          waddr_r <= list_waddr_nxt;
          wdata_r <= list_wdata_nxt;
        end
        if (i_list_re && (i_list_code == CODE_W'(c))) begin
          raddr_r <= read_addr[s];
        end
      end

      cel_sram_secded_1r1w #(
          .WIDTH  (LIST_ENTRY_W),
          .DEPTH  (CODE_DEPTH),
          .OUT_REG(1'b0)
      ) u_list (
          .i_clk          (i_clk),
          .i_rst_n        (i_rst_n),
          .i_we           (we_r),
          .i_waddr        (waddr_r),
          .i_wdata        (wdata_r),
          .i_re           (re_r),
          .i_raddr        (raddr_r),
          .o_rdata        (list_rdata[c][s]),
          .o_corrected    (list_corrected[c][s]),
          .o_uncorrectable(list_failed[c][s])
      );
    end
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_out
    assign o_list_col[s]   = {list_rdata[data_code_r][s][LIST_ENTRY_W-1:SHIFT_W], 1'(s)};
    assign o_list_shift[s] = list_rdata[data_code_r][s][Z_W-1:0];
  end

  // only the RAMs of one code are read in a cycle, so the flags of all of them belong to that code
  assign word_failed = |list_failed;

  // A code stays bad from its first uncorrectable word until its next commit, so every later
  // frame on it fails, even one that never reads the damaged word. Only the read that marks the
  // code bad is reported, and no read of a bad code after it.
  always_comb begin
    bad_nxt = bad_r;
    if (is_commit) begin
      bad_nxt[code_r] = 1'b0;
    end
    if (word_failed) begin
      bad_nxt[data_code_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_r       <= '0;
      corrected_r <= 1'b0;
      failed_r    <= 1'b0;
    end else begin
      bad_r       <= bad_nxt;
      corrected_r <= (|list_corrected) && !word_failed && !bad_r[data_code_r];
      failed_r    <= word_failed && !bad_r[data_code_r];
    end
  end

  assign o_list_error = word_failed || (data_r && bad_r[data_code_r]);
  assign o_corrected  = corrected_r;
  assign o_failed     = failed_r;
  assign o_bad        = bad_r;

  // assertions
  a_entry_in_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_bcast_valid && i_bcast.kind == BC_ENTRY) |-> state_r == ST_ENTRIES);

  a_row_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place |-> held_count < LIST_COUNT_W'(LIST_LEN));

  a_lead_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) place |-> held_lead <= held_count);

  a_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_entry |-> 32'(i_bcast.row) < MB_MAX);

  a_flags_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((|list_corrected) || word_failed) |-> data_r);

  a_read_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_list_re |-> i_list_present != '0);

endmodule
