module cel_t1_code_copy
  import cel_pkg::*;
#(
    localparam int unsigned SLOTS = 8,
    localparam int unsigned ENTRY_W = ROW_W + COL_W + SHIFT_W,
    localparam int unsigned WORD_W = SLOTS * ENTRY_W,
    localparam int unsigned CODE_WORDS = MAX_CIRC / SLOTS,
    localparam int unsigned WORD_DEPTH = NUM_CODES * CODE_WORDS,
    localparam int unsigned WORD_ADDR_W = $clog2(WORD_DEPTH),
    localparam int unsigned START_DEPTH = NUM_CODES * NB_MAX,
    localparam int unsigned START_ADDR_W = $clog2(START_DEPTH)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_bcast_valid,
    input  cel_bcast_t i_bcast,
    output logic       o_bcast_ack,

    input  logic                   i_word_re,
    input  logic [WORD_ADDR_W-1:0] i_word_addr,
    output logic [     WORD_W-1:0] o_word,

    input  logic                    i_start_re,
    input  logic [START_ADDR_W-1:0] i_start_addr,
    output logic [      CIRC_W-1:0] o_start,

    output cel_code_dims_t [NUM_CODES-1:0] o_dims
);

  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);

  typedef enum logic [0:0] {
    ST_IDLE,
    ST_ENTRIES
  } state_e;

  state_e                                         state_r;
  state_e                                         state_nxt;
  logic           [      CODE_W-1:0]              code_r;
  logic           [      CODE_W-1:0]              code_nxt;
  cel_code_dims_t                                 hdr_r;
  cel_code_dims_t                                 hdr_nxt;
  logic           [      CIRC_W-1:0]              index_r;
  logic           [      CIRC_W-1:0]              index_nxt;
  logic           [       COL_W-1:0]              prev_col_r;
  logic           [       COL_W-1:0]              prev_col_nxt;
  logic           [       SLOTS-1:0][ENTRY_W-1:0] fill_r;
  logic           [       SLOTS-1:0][ENTRY_W-1:0] fill_nxt;
  logic           [ WORD_ADDR_W-1:0]              base_r;
  logic           [ WORD_ADDR_W-1:0]              base_nxt;

  logic                                           word_we_r;
  logic                                           word_we_nxt;
  logic           [ WORD_ADDR_W-1:0]              word_waddr_r;
  logic           [ WORD_ADDR_W-1:0]              word_waddr_nxt;
  logic           [      WORD_W-1:0]              word_wdata_r;
  logic           [      WORD_W-1:0]              word_wdata_nxt;
  logic                                           start_we_r;
  logic                                           start_we_nxt;
  logic           [START_ADDR_W-1:0]              start_waddr_r;
  logic           [START_ADDR_W-1:0]              start_waddr_nxt;
  logic           [      CIRC_W-1:0]              start_wdata_r;
  logic           [      CIRC_W-1:0]              start_wdata_nxt;
  logic                                           commit_r;
  logic                                           commit_nxt;
  logic                                           ack_r;

  cel_code_dims_t [   NUM_CODES-1:0]              dims_r;

  logic                                           is_header;
  logic                                           is_entry;
  logic                                           is_commit;
  logic                                           is_cancel;
  logic           [  SLOT_IDX_W-1:0]              entry_slot;
  logic           [       SLOTS-1:0][ENTRY_W-1:0] merged;

  assign is_header  = i_bcast_valid && (i_bcast.kind == BC_HEADER);
  assign is_entry   = i_bcast_valid && (i_bcast.kind == BC_ENTRY) && (state_r == ST_ENTRIES);
  assign is_commit  = i_bcast_valid && (i_bcast.kind == BC_COMMIT) && (state_r == ST_ENTRIES);
  assign is_cancel  = i_bcast_valid && (i_bcast.kind == BC_CANCEL);
  assign entry_slot = index_r[SLOT_IDX_W-1:0];

  always_comb begin
    merged = fill_r;
    merged[entry_slot] = {i_bcast.row, i_bcast.col, i_bcast.shift};
  end

  // broadcast reader
  always_comb begin
    state_nxt       = state_r;
    code_nxt        = code_r;
    hdr_nxt         = hdr_r;
    index_nxt       = index_r;
    prev_col_nxt    = prev_col_r;
    fill_nxt        = fill_r;
    base_nxt        = base_r;
    word_we_nxt     = 1'b0;
    word_waddr_nxt  = word_waddr_r;
    word_wdata_nxt  = word_wdata_r;
    start_we_nxt    = 1'b0;
    start_waddr_nxt = start_waddr_r;
    start_wdata_nxt = start_wdata_r;
    commit_nxt      = 1'b0;

    if (is_header) begin
      state_nxt     = ST_ENTRIES;
      code_nxt      = i_bcast.code;
      hdr_nxt.mb    = i_bcast.mb;
      hdr_nxt.nb    = i_bcast.nb;
      hdr_nxt.count = i_bcast.count;
      index_nxt     = '0;
      fill_nxt      = '0;
      base_nxt      = WORD_ADDR_W'(i_bcast.code) * WORD_ADDR_W'(CODE_WORDS);
    end else if (is_cancel) begin
      state_nxt = ST_IDLE;
    end else if (is_entry) begin
      index_nxt    = index_r + 1'b1;
      prev_col_nxt = i_bcast.col;
      fill_nxt     = merged;

      // full word
      if (entry_slot == SLOT_IDX_W'(SLOTS - 1)) begin
        word_we_nxt    = 1'b1;
        word_waddr_nxt = base_r + (index_r >> SLOT_IDX_W);
        word_wdata_nxt = WORD_W'(merged);
        fill_nxt       = '0;
      end

      // first entry of a column
      if (index_r == '0 || i_bcast.col != prev_col_r) begin
        start_we_nxt = 1'b1;
        start_waddr_nxt = START_ADDR_W'(code_r) * START_ADDR_W'(NB_MAX) + START_ADDR_W'(i_bcast.col);
        start_wdata_nxt = index_r;
      end
    end else if (is_commit) begin
      state_nxt  = ST_IDLE;
      commit_nxt = 1'b1;

      // partial last word
      if (entry_slot != '0) begin
        word_we_nxt    = 1'b1;
        word_waddr_nxt = base_r + (index_r >> SLOT_IDX_W);
        word_wdata_nxt = WORD_W'(fill_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_IDLE;
      word_we_r  <= 1'b0;
      start_we_r <= 1'b0;
      commit_r   <= 1'b0;
      ack_r      <= 1'b0;
      index_r    <= '0;
    end else begin
      state_r    <= state_nxt;
      word_we_r  <= word_we_nxt;
      start_we_r <= start_we_nxt;
      commit_r   <= commit_nxt;
      ack_r      <= commit_r;
      index_r    <= index_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    code_r        <= code_nxt;
    hdr_r         <= hdr_nxt;
    prev_col_r    <= prev_col_nxt;
    fill_r        <= fill_nxt;
    base_r        <= base_nxt;
    word_waddr_r  <= word_waddr_nxt;
    word_wdata_r  <= word_wdata_nxt;
    start_waddr_r <= start_waddr_nxt;
    start_wdata_r <= start_wdata_nxt;
  end

  // dimensions of the committed codes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dims_r <= '0;
    end else if (commit_r) begin
      dims_r[code_r] <= hdr_r;
    end
  end

  assign o_dims = dims_r;
  assign o_bcast_ack = ack_r;

  cel_sram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(WORD_DEPTH)
  ) u_words (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (word_we_r),
      .i_waddr(word_waddr_r),
      .i_wdata(word_wdata_r),
      .i_re   (i_word_re),
      .i_raddr(i_word_addr),
      .o_rdata(o_word)
  );

  cel_sram_1r1w #(
      .WIDTH(CIRC_W),
      .DEPTH(START_DEPTH)
  ) u_starts (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (start_we_r),
      .i_waddr(start_waddr_r),
      .i_wdata(start_wdata_r),
      .i_re   (i_start_re),
      .i_raddr(i_start_addr),
      .o_rdata(o_start)
  );

  a_entry_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_entry |-> index_r < hdr_r.count);

  a_entry_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      is_entry && index_r != '0 |-> i_bcast.col >= prev_col_r);

  a_commit_complete :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_commit |-> index_r == hdr_r.count);

  a_count_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_header |-> i_bcast.count <= CIRC_W'(MAX_CIRC));

  a_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r |=> !ack_r);

endmodule
