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
    input  logic [CODE_W-1:0]            i_list_code,
    input  logic [ROWS_W-1:0]            i_list_row,
    input  logic [PAIR_W-1:0]            i_list_pair,
    output logic [ SLOTS-1:0][COL_W-1:0] o_list_col,
    output logic [ SLOTS-1:0][  Z_W-1:0] o_list_shift,

    input  logic [CODE_W-1:0]                   i_count_code,
    input  logic [ROWS_W-1:0]                   i_count_row,
    output logic [ SLOTS-1:0][LIST_COUNT_W-1:0] o_count,

    output cel_code_dims_t [NUM_CODES-1:0] o_dims
);

  typedef enum logic [0:0] {
    ST_IDLE,
    ST_ENTRIES
  } state_e;

  state_e                                                                           state_r;
  state_e                                                                           state_nxt;
  logic           [      CODE_W-1:0]                                                code_r;
  logic           [      CODE_W-1:0]                                                code_nxt;
  cel_code_dims_t                                                                   hdr_r;
  cel_code_dims_t                                                                   hdr_nxt;
  logic           [   NUM_CODES-1:0][      MB_MAX-1:0][SLOTS-1:0][LIST_COUNT_W-1:0] count_r;
  logic           [   NUM_CODES-1:0][      MB_MAX-1:0][SLOTS-1:0][LIST_COUNT_W-1:0] count_nxt;
  cel_code_dims_t [   NUM_CODES-1:0]                                                dims_r;
  cel_code_dims_t [   NUM_CODES-1:0]                                                dims_nxt;
  logic                                                                             commit_r;
  logic                                                                             ack_r;

  logic           [       SLOTS-1:0]                                                list_we_r;
  logic           [       SLOTS-1:0]                                                list_we_nxt;
  logic           [ LIST_ADDR_W-1:0]                                                list_waddr_r;
  logic           [ LIST_ADDR_W-1:0]                                                list_waddr_nxt;
  logic           [LIST_ENTRY_W-1:0]                                                list_wdata_r;
  logic           [LIST_ENTRY_W-1:0]                                                list_wdata_nxt;

  logic                                                                             is_header;
  logic                                                                             is_entry;
  logic                                                                             is_commit;
  logic                                                                             is_cancel;
  logic                                                                             parity;
  logic           [LIST_COUNT_W-1:0]                                                entry_index;
  logic           [ LIST_ADDR_W-1:0]                                                read_addr;
  logic           [       SLOTS-1:0][LIST_ENTRY_W-1:0]                              list_rdata;

  // rows of every code are laid out LIST_LEN entries apart
  function automatic logic [LIST_ADDR_W-1:0] list_addr(
      logic [CODE_W-1:0] code, logic [ROWS_W-1:0] row, logic [LIST_COUNT_W-1:0] index);
    logic [LIST_ADDR_W-1:0] base;
    base = LIST_ADDR_W'({code, row}) * LIST_ADDR_W'(LIST_LEN);
    return base + LIST_ADDR_W'(index);
  endfunction

  assign is_header   = i_bcast_valid && (i_bcast.kind == BC_HEADER);
  assign is_entry    = i_bcast_valid && (i_bcast.kind == BC_ENTRY) && (state_r == ST_ENTRIES);
  assign is_commit   = i_bcast_valid && (i_bcast.kind == BC_COMMIT) && (state_r == ST_ENTRIES);
  assign is_cancel   = i_bcast_valid && (i_bcast.kind == BC_CANCEL);
  assign parity      = i_bcast.col[0];
  assign entry_index = count_r[code_r][i_bcast.row[ROWS_W-1:0]][parity];

  // broadcast reader
  always_comb begin
    state_nxt      = state_r;
    code_nxt       = code_r;
    hdr_nxt        = hdr_r;
    count_nxt      = count_r;
    dims_nxt       = dims_r;
    list_we_nxt    = '0;
    list_waddr_nxt = list_waddr_r;
    list_wdata_nxt = list_wdata_r;

    if (is_header) begin
      state_nxt               = ST_ENTRIES;
      code_nxt                = i_bcast.code;
      hdr_nxt.mb              = i_bcast.mb;
      hdr_nxt.nb              = i_bcast.nb;
      hdr_nxt.count           = i_bcast.count;
      count_nxt[i_bcast.code] = '0;
    end else if (is_cancel) begin
      state_nxt = ST_IDLE;
    end else if (is_entry) begin
      count_nxt[code_r][i_bcast.row[ROWS_W-1:0]][parity] = entry_index + 1'b1;
      list_we_nxt[parity] = 1'b1;
      list_waddr_nxt = list_addr(code_r, i_bcast.row[ROWS_W-1:0], entry_index);
      list_wdata_nxt = {i_bcast.col[COL_W-1:1], i_bcast.shift};
    end else if (is_commit) begin
      state_nxt        = ST_IDLE;
      dims_nxt[code_r] = hdr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= ST_IDLE;
      dims_r    <= '0;
      list_we_r <= '0;
      commit_r  <= 1'b0;
      ack_r     <= 1'b0;
    end else begin
      state_r   <= state_nxt;
      dims_r    <= dims_nxt;
      list_we_r <= list_we_nxt;
      commit_r  <= is_commit;
      ack_r     <= commit_r;
    end
  end

  always_ff @(posedge i_clk) begin
    code_r       <= code_nxt;
    hdr_r        <= hdr_nxt;
    count_r      <= count_nxt;
    list_waddr_r <= list_waddr_nxt;
    list_wdata_r <= list_wdata_nxt;
  end

  assign o_bcast_ack = ack_r;
  assign o_dims      = dims_r;
  assign o_count     = count_r[i_count_code][i_count_row];

  // row lists, one RAM per column parity
  assign read_addr   = list_addr(i_list_code, i_list_row, LIST_COUNT_W'(i_list_pair));

  for (genvar s = 0; s < SLOTS; s++) begin : g_list
    cel_sram_1r1w #(
        .WIDTH(LIST_ENTRY_W),
        .DEPTH(LIST_DEPTH)
    ) u_list (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_we   (list_we_r[s]),
        .i_waddr(list_waddr_r),
        .i_wdata(list_wdata_r),
        .i_re   (i_list_re),
        .i_raddr(read_addr),
        .o_rdata(list_rdata[s])
    );

    assign o_list_col[s]   = {list_rdata[s][LIST_ENTRY_W-1:SHIFT_W], 1'(s)};
    assign o_list_shift[s] = list_rdata[s][Z_W-1:0];
  end

  // assertions
  a_entry_in_header :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_bcast_valid && i_bcast.kind == BC_ENTRY) |-> state_r == ST_ENTRIES);

  a_row_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      is_entry |-> entry_index < LIST_COUNT_W'(LIST_LEN));

  a_row_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_entry |-> 32'(i_bcast.row) < MB_MAX);

endmodule
