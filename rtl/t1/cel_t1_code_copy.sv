module cel_t1_code_copy
  import cel_pkg::*;
#(
    localparam int unsigned SLOTS = 8,
    localparam int unsigned SLOT_IDX_W = $clog2(SLOTS),
    localparam int unsigned ENTRY_W = 1 + ROW_W + COL_W + SHIFT_W,
    localparam int unsigned WORD_W = SLOTS * ENTRY_W,
    localparam int unsigned CODE_WORDS = NB_MAX,
    localparam int unsigned WIDX_W = $clog2(CODE_WORDS + 1),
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
    input  logic [     CODE_W-1:0] i_word_code,
    output logic [     WORD_W-1:0] o_word,
    output logic                   o_word_error,

    input  logic                    i_start_re,
    input  logic [START_ADDR_W-1:0] i_start_addr,
    input  logic [      CODE_W-1:0] i_start_code,
    output logic [      WIDX_W-1:0] o_start,
    output logic                    o_start_error,

    output logic                 o_corrected,
    output logic                 o_failed,
    output logic                 o_report_start,
    output logic [NUM_CODES-1:0] o_bad,

    output cel_code_dims_t [NUM_CODES-1:0]             o_dims,
    output logic           [NUM_CODES-1:0][WIDX_W-1:0] o_info_words,
    output logic           [NUM_CODES-1:0][WIDX_W-1:0] o_parity_words
);

  localparam int unsigned WINDOW = 3;
  localparam int unsigned CANDS = WINDOW + 1;
  localparam int unsigned WEIGHT = COL_WEIGHT_MAX;
  localparam int unsigned WEIGHT_W = $clog2(WEIGHT + 1);
  localparam int unsigned POS_W = $clog2(CANDS);
  localparam int unsigned VARIANTS = 2;

  typedef struct packed {
    logic               filled;
    logic [ROW_W-1:0]   row;
    logic [COL_W-1:0]   col;
    logic [SHIFT_W-1:0] shift;
  } entry_t;

  typedef entry_t [SLOTS-1:0] word_t;

  typedef enum logic [0:0] {
    ST_IDLE,
    ST_ENTRIES
  } state_e;

  // first free slot of a row's set, in one of the two preference orders
  function automatic logic [SLOT_IDX_W:0] take(input logic [SLOTS-1:0] used, input logic [2:0] base,
                                               input logic variant);
    logic [2:0][SLOT_IDX_W-1:0] choice;
    take = '0;
    choice[0] = variant ? base + 3'd2 : base;
    choice[1] = variant ? base : base + 3'd2;
    choice[2] = base + 3'd1;
    for (int i = 2; i >= 0; i--) begin
      if (!used[choice[i]]) begin
        take = {1'b1, choice[i]};
      end
    end
  endfunction

  state_e                                                                      state_r;
  state_e                                                                      state_nxt;
  logic           [      CODE_W-1:0]                                           code_r;
  cel_code_dims_t                                                              hdr_r;
  logic           [       COL_W-1:0]                                           kb_r;
  logic           [ WORD_ADDR_W-1:0]                                           base_r;

  // column being received
  logic                                                                        gather_valid_r;
  logic           [       COL_W-1:0]                                           gather_col_r;
  logic           [    WEIGHT_W-1:0]                                           gather_count_r;
  logic           [      WEIGHT-1:0][   ROW_W-1:0]                             gather_row_r;
  logic           [      WEIGHT-1:0][ SHIFT_W-1:0]                             gather_shift_r;

  // column being placed, its rows already in placing order
  logic                                                                        place_r;
  logic           [       COL_W-1:0]                                           place_col_r;
  logic           [      WEIGHT-1:0]                                           place_member_r;
  logic           [      WEIGHT-1:0][   ROW_W-1:0]                             place_row_r;
  logic           [      WEIGHT-1:0][ SHIFT_W-1:0]                             place_shift_r;
  logic           [      WEIGHT-1:0]                                           place_sorted_valid_r;
  logic           [      WEIGHT-1:0][         2:0]                             place_sorted_base_r;
  logic           [      WEIGHT-1:0][WEIGHT_W-1:0]                             place_sorted_index_r;

  // open cycles, oldest first; position WINDOW - 1 holds cycle top_r
  logic                                                                        parity_r;
  logic           [      WIDX_W-1:0]                                           top_r;
  logic           [      WIDX_W-1:0]                                           info_words_r;
  logic           [      WINDOW-1:0]                                           open_r;
  logic           [      WINDOW-1:0][   SLOTS-1:0]                             used_r;
  logic           [      WINDOW-1:0][   SLOTS-1:0]                             banks_r;
  word_t          [      WINDOW-1:0]                                           words_r;

  logic                                                                        word_we_r;
  logic           [ WORD_ADDR_W-1:0]                                           word_waddr_r;
  word_t                                                                       word_wdata_r;
  logic                                                                        start_we_r;
  logic           [START_ADDR_W-1:0]                                           start_waddr_r;
  logic           [      WIDX_W-1:0]                                           start_wdata_r;
  logic           [             2:0]                                           commit_r;
  logic                                                                        ack_r;

  cel_code_dims_t [   NUM_CODES-1:0]                                           dims_r;
  logic           [   NUM_CODES-1:0][  WIDX_W-1:0]                             info_r;
  logic           [   NUM_CODES-1:0][  WIDX_W-1:0]                             parity_words_r;

  // read checks
  logic           [      CODE_W-1:0]                                           word_code_r;
  logic           [      CODE_W-1:0]                                           start_code_r;
  logic                                                                        word_reported;
  logic                                                                        start_reported;
  logic                                                                        word_failed;
  logic                                                                        start_failed;
  logic                                                                        word_corrected;
  logic                                                                        start_corrected;
  logic           [   NUM_CODES-1:0]                                           bad_r;
  logic           [   NUM_CODES-1:0]                                           bad_nxt;

  logic                                                                        is_header;
  logic                                                                        is_entry;
  logic                                                                        is_commit;
  logic                                                                        is_cancel;
  logic                                                                        hand_over;

  logic                                                                        new_segment;
  logic           [      WINDOW-1:0]                                           live_open;
  logic           [      WEIGHT-1:0][         3:0]                             key;
  logic           [      WEIGHT-1:0][WEIGHT_W-1:0]                             rank;
  logic           [      WEIGHT-1:0]                                           member;
  logic           [       CANDS-1:0][   SLOTS-1:0]                             cand_used;
  logic           [       CANDS-1:0]                                           cand_ok;
  logic           [       CANDS-1:0][VARIANTS-1:0]                             fits;
  logic           [       CANDS-1:0][VARIANTS-1:0][ SLOTS-1:0]                 fit_used;
  logic           [       CANDS-1:0][VARIANTS-1:0][  WEIGHT:0][     SLOTS-1:0] chain_used;
  logic           [       CANDS-1:0][VARIANTS-1:0][WEIGHT-1:0][  SLOT_IDX_W:0] chain_pick;
  logic           [      WEIGHT-1:0]                                           sorted_valid;
  logic           [      WEIGHT-1:0][         2:0]                             sorted_base;
  logic           [      WEIGHT-1:0][WEIGHT_W-1:0]                             sorted_index;
  logic           [       CANDS-1:0][VARIANTS-1:0][WEIGHT-1:0][SLOT_IDX_W-1:0] fit_slot;
  logic           [       POS_W-1:0]                                           chosen;
  logic                                                                        chosen_variant;
  logic                                                                        fresh;
  logic           [       SLOTS-1:0]                                           bank;
  word_t                                                                       placed_word;
  logic           [      WIDX_W-1:0]                                           placed_cycle;
  logic           [      WIDX_W-1:0]                                           top_next;

  assign is_header = i_bcast_valid && (i_bcast.kind == BC_HEADER);
  assign is_entry  = i_bcast_valid && (i_bcast.kind == BC_ENTRY) && (state_r == ST_ENTRIES);
  assign is_commit = i_bcast_valid && (i_bcast.kind == BC_COMMIT) && (state_r == ST_ENTRIES);
  assign is_cancel = i_bcast_valid && (i_bcast.kind == BC_CANCEL);
  assign hand_over = gather_valid_r && ((is_entry && i_bcast.col != gather_col_r) || is_commit);

  // broadcast reader
  always_comb begin
    state_nxt = state_r;
    if (is_header) begin
      state_nxt = ST_ENTRIES;
    end else if (is_cancel || is_commit) begin
      state_nxt = ST_IDLE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ST_IDLE;
      gather_valid_r <= 1'b0;
      place_r        <= 1'b0;
      commit_r       <= '0;
      ack_r          <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      place_r  <= hand_over && !is_cancel;
      commit_r <= {commit_r[1:0], is_commit};
      ack_r    <= commit_r[2];
      if (is_header || is_cancel || is_commit) begin
        gather_valid_r <= 1'b0;
      end else if (is_entry) begin
        gather_valid_r <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (is_header) begin
      code_r      <= i_bcast.code;
      hdr_r.mb    <= i_bcast.mb;
      hdr_r.nb    <= i_bcast.nb;
      hdr_r.count <= i_bcast.count;
      kb_r        <= i_bcast.nb - COL_W'(i_bcast.mb);
      base_r      <= WORD_ADDR_W'(i_bcast.code) * WORD_ADDR_W'(CODE_WORDS);
    end
  end

  // gather one column
  always_ff @(posedge i_clk) begin
    if (is_entry) begin
      if (!gather_valid_r || hand_over) begin
        gather_count_r <= WEIGHT_W'(1);
        gather_row_r[0] <= i_bcast.row;
        gather_shift_r[0] <= i_bcast.shift;
      end else begin
        gather_count_r <= gather_count_r + 1'b1;
        gather_row_r[gather_count_r] <= i_bcast.row;
        gather_shift_r[gather_count_r] <= i_bcast.shift;
      end
      gather_col_r <= i_bcast.col;
    end
  end

  // rows in order of row mod 8, then row
  always_comb begin
    for (int unsigned i = 0; i < WEIGHT; i++) begin
      member[i] = (WEIGHT_W'(i) < gather_count_r);
      key[i]    = {gather_row_r[i][2:0], gather_row_r[i][3]};
    end
    for (int unsigned i = 0; i < WEIGHT; i++) begin
      rank[i] = '0;
      for (int unsigned j = 0; j < WEIGHT; j++) begin
        if (member[j] && j != i && key[j] < key[i]) begin
          rank[i] = rank[i] + 1'b1;
        end
      end
    end
  end

  // entries in placing order
  always_comb begin
    for (int unsigned n = 0; n < WEIGHT; n++) begin
      sorted_valid[n] = 1'b0;
      sorted_base[n]  = '0;
      sorted_index[n] = '0;
      for (int unsigned i = 0; i < WEIGHT; i++) begin
        if (member[i] && rank[i] == WEIGHT_W'(n)) begin
          sorted_valid[n] = 1'b1;
          sorted_base[n]  = gather_row_r[i][2:0];
          sorted_index[n] = WEIGHT_W'(i);
        end
      end
    end
  end

  // The sort is registered at hand-over, one cycle ahead of the placing, to keep it off the
  // window recurrence.
  always_ff @(posedge i_clk) begin
    if (hand_over) begin
      place_col_r          <= gather_col_r;
      place_member_r       <= member;
      place_row_r          <= gather_row_r;
      place_shift_r        <= gather_shift_r;
      place_sorted_valid_r <= sorted_valid;
      place_sorted_base_r  <= sorted_base;
      place_sorted_index_r <= sorted_index;
    end
  end

  // parity columns open a new segment
  assign new_segment = place_col_r >= kb_r && !parity_r;
  assign live_open = new_segment ? '0 : open_r;
  assign bank = SLOTS'(1) << place_col_r[SLOT_IDX_W-1:0];

  // every open cycle and one new cycle, each in both preference orders
  always_comb begin
    for (int unsigned c = 0; c < CANDS; c++) begin
      cand_used[c] = (c < WINDOW) ? used_r[c] : '0;
      cand_ok[c]   = (c < WINDOW) ? live_open[c] && ((banks_r[c] & bank) == '0) : 1'b1;
      for (int unsigned v = 0; v < VARIANTS; v++) begin
        chain_used[c][v][0] = cand_used[c];
        for (int unsigned n = 0; n < WEIGHT; n++) begin
          chain_pick[c][v][n]   = take(chain_used[c][v][n], place_sorted_base_r[n], v[0]);
          chain_used[c][v][n+1] = chain_used[c][v][n];
          if (place_sorted_valid_r[n]) begin
            chain_used[c][v][n+1][chain_pick[c][v][n][SLOT_IDX_W-1:0]] = 1'b1;
          end
        end
        fits[c][v] = 1'b1;
        fit_slot[c][v] = '0;
        for (int unsigned n = 0; n < WEIGHT; n++) begin
          if (place_sorted_valid_r[n]) begin
            fits[c][v] = fits[c][v] && chain_pick[c][v][n][SLOT_IDX_W];
            fit_slot[c][v][place_sorted_index_r[n]] = chain_pick[c][v][n][SLOT_IDX_W-1:0];
          end
        end
        fit_used[c][v] = chain_used[c][v][WEIGHT];
      end
    end
  end

  // oldest open cycle that takes the column, else a new cycle
  always_comb begin
    chosen = POS_W'(WINDOW);
    chosen_variant = !fits[WINDOW][0];
    for (int c = WINDOW - 1; c >= 0; c--) begin
      if (cand_ok[c] && (fits[c][0] || fits[c][1])) begin
        chosen = POS_W'(c);
        chosen_variant = !fits[c][0];
      end
    end
  end

  assign fresh = (chosen == POS_W'(WINDOW));
  assign top_next = fresh ? top_r + 1'b1 : top_r;

  always_comb begin
    placed_word = fresh ? '0 : words_r[chosen];
    for (int unsigned i = 0; i < WEIGHT; i++) begin
      if (place_member_r[i]) begin
        placed_word[fit_slot[chosen][chosen_variant][i]] = '{
            filled: 1'b1,
            row: place_row_r[i],
            col: place_col_r,
            shift: place_shift_r[i]
        };
      end
    end
    placed_cycle = fresh ? top_r + 1'b1 : top_r - WIDX_W'(WINDOW - 1 - 32'(chosen));
  end

  // window update
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r   <= '0;
      parity_r <= 1'b0;
    end else if (is_header) begin
      open_r   <= '0;
      parity_r <= 1'b0;
    end else if (place_r) begin
      parity_r <= parity_r || new_segment;
      if (fresh) begin
        open_r <= {1'b1, live_open[WINDOW-1:1]};
      end else begin
        open_r <= live_open;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (is_header) begin
      top_r <= '1;
    end else if (place_r) begin
      top_r <= top_next;
      if (new_segment) begin
        info_words_r <= top_r + 1'b1;
      end
      if (fresh) begin
        for (int unsigned k = 0; k + 1 < WINDOW; k++) begin
          used_r[k]  <= used_r[k+1];
          banks_r[k] <= banks_r[k+1];
          words_r[k] <= words_r[k+1];
        end
        used_r[WINDOW-1]  <= fit_used[WINDOW][chosen_variant];
        banks_r[WINDOW-1] <= bank;
        words_r[WINDOW-1] <= placed_word;
      end else begin
        used_r[chosen]  <= fit_used[chosen][chosen_variant];
        banks_r[chosen] <= banks_r[chosen] | bank;
        words_r[chosen] <= placed_word;
      end
    end
  end

  // changed word and column reach
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_we_r  <= 1'b0;
      start_we_r <= 1'b0;
    end else begin
      word_we_r  <= place_r;
      start_we_r <= place_r;
    end
  end

  always_ff @(posedge i_clk) begin
    word_waddr_r  <= base_r + WORD_ADDR_W'(placed_cycle);
    word_wdata_r  <= placed_word;
    start_waddr_r <= START_ADDR_W'(code_r) * START_ADDR_W'(NB_MAX) + START_ADDR_W'(place_col_r);
    start_wdata_r <= top_next + 1'b1;
  end

  // sizes of the committed codes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dims_r <= '0;
    end else if (commit_r[2]) begin
      dims_r[code_r] <= hdr_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (commit_r[2]) begin
      info_r[code_r]         <= info_words_r;
      parity_words_r[code_r] <= top_r + 1'b1 - info_words_r;
    end
  end

  assign o_dims         = dims_r;
  assign o_info_words   = info_r;
  assign o_parity_words = parity_words_r;
  assign o_bcast_ack    = ack_r;

  cel_sram_secded_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(WORD_DEPTH)
  ) u_words (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_we           (word_we_r),
      .i_waddr        (word_waddr_r),
      .i_wdata        (word_wdata_r),
      .i_re           (i_word_re),
      .i_raddr        (i_word_addr),
      .o_rdata        (o_word),
      .o_corrected    (word_corrected),
      .o_uncorrectable(o_word_error)
  );

  cel_sram_secded_1r1w #(
      .WIDTH(WIDX_W),
      .DEPTH(START_DEPTH)
  ) u_starts (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_we           (start_we_r),
      .i_waddr        (start_waddr_r),
      .i_wdata        (start_wdata_r),
      .i_re           (i_start_re),
      .i_raddr        (i_start_addr),
      .o_rdata        (o_start),
      .o_corrected    (start_corrected),
      .o_uncorrectable(o_start_error)
  );

  // A code whose copy returned an uncorrectable word stays bad until its next broadcast commits,
  // because the copy cannot tell which other words are also damaged.
  always_ff @(posedge i_clk) begin
    if (i_word_re) begin
      word_code_r <= i_word_code;
    end
    if (i_start_re) begin
      start_code_r <= i_start_code;
    end
  end

  always_comb begin
    bad_nxt = bad_r;
    if (commit_r[2]) begin
      bad_nxt[code_r] = 1'b0;
    end
    if (o_word_error) begin
      bad_nxt[word_code_r] = 1'b1;
    end
    if (o_start_error) begin
      bad_nxt[start_code_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_r <= '0;
    end else begin
      bad_r <= bad_nxt;
    end
  end

  // Only the read that marks a code bad is reported as uncorrectable, and no read of a bad code
  // after it. When a word read and a start read are reported together, the failed one names the
  // frame, and the start read when both failed or neither did.
  assign word_reported = (word_corrected || o_word_error) && !bad_r[word_code_r];
  assign start_reported = (start_corrected || o_start_error) && !bad_r[start_code_r];
  assign word_failed = o_word_error && !bad_r[word_code_r];
  assign start_failed = o_start_error && !bad_r[start_code_r];
  assign o_failed = word_failed || start_failed;
  assign o_corrected = (word_reported || start_reported) && !o_failed;
  assign o_report_start = start_failed || (start_reported && !word_failed);
  assign o_bad = bad_r;

  a_column_weight :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      is_entry && gather_valid_r && !hand_over |-> gather_count_r < WEIGHT_W'(WEIGHT));

  a_entry_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      is_entry && gather_valid_r |-> i_bcast.col >= gather_col_r);

  a_new_cycle_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_r |-> fits[WINDOW][0] || fits[WINDOW][1]);

  a_sorted_members :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_r |-> place_sorted_valid_r == place_member_r);

  for (genvar n = 0; n + 1 < WEIGHT; n++) begin : g_sorted_order
    a_sorted_order :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        place_r && place_sorted_valid_r[n+1]
        |-> place_sorted_base_r[n] <= place_sorted_base_r[n+1]);
  end

  a_place_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) place_r |=> !place_r);

  a_words_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      place_r |-> placed_cycle < WIDX_W'(CODE_WORDS));

  a_count_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) is_header |-> i_bcast.count <= CIRC_W'(MAX_CIRC));

  a_ack_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r |=> !ack_r);

endmodule
