module cel_code_colmem_ecc
  import cel_pkg::*;
#(
    parameter int unsigned RD_LATENCY = 1
) (
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_bcast_valid,
    input  cel_bcast_t                     i_bcast,
    output logic                           o_bcast_ack,
    input  logic                           i_rd_valid,
    input  logic           [   CODE_W-1:0] i_rd_code,
    input  logic           [    COL_W-1:0] i_rd_col,
    output cel_col_word_t                  o_rd_word,
    output logic                           o_rd_error,
    output logic                           o_rd_failed,
    output logic                           o_rd_corrected,
    output logic           [NUM_CODES-1:0] o_bad,
    output cel_code_dims_t [NUM_CODES-1:0] o_dims
);

  localparam int unsigned DEPTH = NUM_CODES * NB_MAX;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned WORD_W = $bits(cel_col_word_t);
  localparam int unsigned FILL_W = $clog2(COL_WEIGHT_MAX + 1);

  // column being gathered
  logic                            word_open_r;
  logic                            word_open_nxt;
  cel_col_word_t                   word_r;
  cel_col_word_t                   word_nxt;
  logic           [     COL_W-1:0] word_col_r;
  logic           [     COL_W-1:0] word_col_nxt;
  logic           [    CODE_W-1:0] word_code_r;
  logic           [    CODE_W-1:0] word_code_nxt;
  logic           [    FILL_W-1:0] word_fill_r;
  logic           [    FILL_W-1:0] word_fill_nxt;

  // header of the code on the way in
  cel_code_dims_t                  head_dims_r;
  cel_code_dims_t                  head_dims_nxt;
  cel_code_dims_t [ NUM_CODES-1:0] dims_r;
  cel_code_dims_t [ NUM_CODES-1:0] dims_nxt;
  logic                            ack_r;
  logic                            ack_nxt;

  // read side
  logic           [RD_LATENCY-1:0] rd_valid_r;
  logic           [    CODE_W-1:0] rd_code_r        [RD_LATENCY];
  logic           [ NUM_CODES-1:0] bad_r;
  logic                            rd_corrected;
  logic           [ NUM_CODES-1:0] bad_nxt;
  logic                            rd_uncorrectable;

  logic                            is_header;
  logic                            is_entry;
  logic                            is_end;
  logic                            is_commit;
  logic                            entry_in_range;
  logic                            flush_word;
  logic                            ram_we;
  logic           [    ADDR_W-1:0] ram_waddr;
  logic           [    ADDR_W-1:0] ram_raddr;
  logic           [    WORD_W-1:0] ram_wdata;
  logic           [    WORD_W-1:0] ram_rdata;

  assign is_header = i_bcast_valid && (i_bcast.kind == BC_HEADER);
  assign is_entry = i_bcast_valid && (i_bcast.kind == BC_ENTRY);
  assign is_commit = i_bcast_valid && (i_bcast.kind == BC_COMMIT);
  assign is_end = i_bcast_valid && ((i_bcast.kind == BC_COMMIT) || (i_bcast.kind == BC_CANCEL));

  // Entries past NB_MAX would land in the next code's rows, so they are dropped. Such a code is
  // always cancelled.
  assign entry_in_range = (32'(i_bcast.col) < NB_MAX) && (32'(i_bcast.row) < MB_MAX);

  // a new column, a header or the end of the code writes the open word
  assign flush_word = word_open_r && (is_header || is_end ||
                                      (is_entry && (i_bcast.col != word_col_r ||
                                                    i_bcast.code != word_code_r)));

  always_comb begin
    word_open_nxt = word_open_r;
    word_nxt      = word_r;
    word_col_nxt  = word_col_r;
    word_code_nxt = word_code_r;
    word_fill_nxt = word_fill_r;
    head_dims_nxt = head_dims_r;
    dims_nxt      = dims_r;
    ack_nxt       = 1'b0;

    if (flush_word) begin
      word_open_nxt = 1'b0;
    end

    if (is_header) begin
      head_dims_nxt.mb    = i_bcast.mb;
      head_dims_nxt.nb    = i_bcast.nb;
      head_dims_nxt.count = i_bcast.count;
    end

    if (is_entry && entry_in_range) begin
      if (flush_word || !word_open_r) begin
        word_open_nxt     = 1'b1;
        word_nxt          = '0;
        word_col_nxt      = i_bcast.col;
        word_code_nxt     = i_bcast.code;
        word_nxt[0].valid = 1'b1;
        word_nxt[0].row   = i_bcast.row;
        word_nxt[0].shift = i_bcast.shift;
        word_fill_nxt     = FILL_W'(1);
      end else if (32'(word_fill_r) < COL_WEIGHT_MAX) begin
        for (int unsigned k = 1; k < COL_WEIGHT_MAX; k++) begin
          if (word_fill_r == FILL_W'(k)) begin
            word_nxt[k].valid = 1'b1;
            word_nxt[k].row   = i_bcast.row;
            word_nxt[k].shift = i_bcast.shift;
          end
        end
        word_fill_nxt = word_fill_r + 1'b1;
      end
    end

    if (is_commit) begin
      dims_nxt[i_bcast.code] = head_dims_r;
    end

    if (is_end) begin
      ack_nxt = is_commit;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_open_r <= 1'b0;
      word_fill_r <= '0;
      dims_r      <= '0;
      ack_r       <= 1'b0;
    end else begin
      word_open_r <= word_open_nxt;
      word_fill_r <= word_fill_nxt;
      dims_r      <= dims_nxt;
      ack_r       <= ack_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    word_r      <= word_nxt;
    word_col_r  <= word_col_nxt;
    word_code_r <= word_code_nxt;
    head_dims_r <= head_dims_nxt;
  end

  // word address: code * NB_MAX + column
  assign ram_we    = flush_word;
  assign ram_wdata = WORD_W'(word_r);
  assign ram_waddr = ADDR_W'(word_code_r) * ADDR_W'(NB_MAX) + ADDR_W'(word_col_r);
  assign ram_raddr = ADDR_W'(i_rd_code) * ADDR_W'(NB_MAX) + ADDR_W'(i_rd_col);

  // the decode gets its own register stage when the reader allows two cycles
  cel_sram_secded_1r1w #(
      .WIDTH  (WORD_W),
      .DEPTH  (DEPTH),
      .OUT_REG(RD_LATENCY == 2)
  ) u_ram (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_we           (ram_we),
      .i_waddr        (ram_waddr),
      .i_wdata        (ram_wdata),
      .i_re           (i_rd_valid),
      .i_raddr        (ram_raddr),
      .o_rdata        (ram_rdata),
      .o_corrected    (rd_corrected),
      .o_uncorrectable(rd_uncorrectable)
  );

  assign o_rd_word = cel_col_word_t'(ram_rdata);

  // code of each read in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= '0;
    end else begin
      rd_valid_r <= RD_LATENCY'({rd_valid_r, i_rd_valid});
    end
  end

  always_ff @(posedge i_clk) begin
    rd_code_r[0] <= i_rd_code;
    for (int unsigned s = 1; s < RD_LATENCY; s++) begin
      rd_code_r[s] <= rd_code_r[s-1];
    end
  end

  // A code stays bad from its first uncorrectable word until it is committed again, so every
  // later job on the copy fails as well.
  always_comb begin
    bad_nxt = bad_r;
    if (is_commit) begin
      bad_nxt[i_bcast.code] = 1'b0;
    end
    if (rd_uncorrectable) begin
      bad_nxt[rd_code_r[RD_LATENCY-1]] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bad_r <= '0;
    end else begin
      bad_r <= bad_nxt;
    end
  end

  assign o_rd_error = rd_uncorrectable ||
      (rd_valid_r[RD_LATENCY-1] && bad_r[rd_code_r[RD_LATENCY-1]]);
  assign o_rd_failed = rd_uncorrectable && !bad_r[rd_code_r[RD_LATENCY-1]];
  assign o_rd_corrected = rd_corrected && !bad_r[rd_code_r[RD_LATENCY-1]];
  assign o_bad = bad_r;

  assign o_bcast_ack = ack_r;
  assign o_dims = dims_r;

  if (RD_LATENCY < 1 || RD_LATENCY > 2) begin : g_bad_latency
    $error("cel_code_colmem_ecc: RD_LATENCY must be 1 or 2");
  end

  a_rd_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> 32'(i_rd_col) < NB_MAX);

  a_error_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_error || o_rd_corrected |-> rd_valid_r[RD_LATENCY-1]);

  a_ack_after_commit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_bcast_ack |-> $past(is_commit));

endmodule
