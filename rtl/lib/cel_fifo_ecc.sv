module cel_fifo_ecc #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 4,
    parameter int unsigned FLOP_MAX_BITS = 4096,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_valid,
    output logic               o_ready,
    input  logic [  WIDTH-1:0] i_data,
    output logic               o_valid,
    input  logic               i_ready,
    output logic [  WIDTH-1:0] o_data,
    output logic               o_corrected,
    output logic               o_uncorrectable,
    output logic [COUNT_W-1:0] o_count
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam bit USE_RAM = (WIDTH * DEPTH) > FLOP_MAX_BITS;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  logic               push;
  logic               pop;
  logic [COUNT_W-1:0] count_r;
  logic [COUNT_W-1:0] count_nxt;
  logic               has_data;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign o_ready = (count_r != COUNT_W'(DEPTH));
  assign o_valid = has_data;
  assign o_count = count_r;

  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (!push && pop) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r <= '0;
    end else begin
      count_r <= count_nxt;
    end
  end

  if (!USE_RAM) begin : g_flops

    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [PTR_W-1:0] wr_ptr_r;
    logic [PTR_W-1:0] wr_ptr_nxt;
    logic [PTR_W-1:0] rd_ptr_r;
    logic [PTR_W-1:0] rd_ptr_nxt;

    assign has_data = (count_r != '0);
    assign o_data = mem_r[rd_ptr_r];

    assign o_corrected = 1'b0;
    assign o_uncorrectable = 1'b0;

    always_comb begin
      wr_ptr_nxt = wr_ptr_r;
      rd_ptr_nxt = rd_ptr_r;
      if (push) begin
        wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
      end
      if (pop) begin
        rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
      end else begin
        wr_ptr_r <= wr_ptr_nxt;
        rd_ptr_r <= rd_ptr_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      if (push) begin
        mem_r[wr_ptr_r] <= i_data;
      end
    end

  end else begin : g_ram

    // The RAM answers a cycle late, so two output registers keep the head word ready and
    // sustain one word per cycle. A push goes straight to them while the RAM holds nothing,
    // behind a word still in flight from the RAM. The ECC flags of a word travel with it.
    localparam int unsigned OUT_DEPTH = 2;

    typedef struct packed {
      logic             corrected;
      logic             uncorrectable;
      logic [WIDTH-1:0] data;
    } out_word_t;

    out_word_t               out_data_r        [OUT_DEPTH];
    out_word_t               out_data_nxt      [OUT_DEPTH];
    out_word_t               ram_word;
    out_word_t               in_word;
    logic      [        1:0] out_count_r;
    logic      [        1:0] out_count_nxt;
    logic      [COUNT_W-1:0] ram_count_r;
    logic      [COUNT_W-1:0] ram_count_nxt;
    logic                    pending_r;
    logic                    pending_nxt;
    logic      [  PTR_W-1:0] wr_ptr_r;
    logic      [  PTR_W-1:0] wr_ptr_nxt;
    logic      [  PTR_W-1:0] rd_ptr_r;
    logic      [  PTR_W-1:0] rd_ptr_nxt;
    logic                    bypass;
    logic                    ram_we;
    logic                    ram_re;
    logic      [  WIDTH-1:0] ram_rdata;
    logic                    ram_corrected;
    logic                    ram_uncorrectable;
    logic      [        1:0] out_kept;

    assign has_data = (out_count_r != '0);
    assign o_data = out_data_r[0].data;
    assign o_corrected = has_data && out_data_r[0].corrected;
    assign o_uncorrectable = has_data && out_data_r[0].uncorrectable;

    assign ram_word.corrected = ram_corrected;
    assign ram_word.uncorrectable = ram_uncorrectable;
    assign ram_word.data = ram_rdata;
    assign in_word.corrected = 1'b0;
    assign in_word.uncorrectable = 1'b0;
    assign in_word.data = i_data;

    assign bypass = push && (ram_count_r == '0) && ((out_kept + 2'(pending_r)) < 2'(OUT_DEPTH));
    assign ram_we = push && !bypass;
    assign ram_re = (ram_count_r != '0) && ((out_kept + 2'(pending_r)) < 2'(OUT_DEPTH));
    assign out_kept = out_count_r - 2'(pop);

    always_comb begin
      out_data_nxt  = out_data_r;
      out_count_nxt = out_kept;
      ram_count_nxt = ram_count_r;
      wr_ptr_nxt    = wr_ptr_r;
      rd_ptr_nxt    = rd_ptr_r;
      pending_nxt   = ram_re;

      // shift out the popped word
      if (pop) begin
        out_data_nxt[0] = out_data_r[1];
      end

      // refill from the ram or the input
      if (pending_r) begin
        out_data_nxt[out_kept[0]] = ram_word;
      end
      if (bypass) begin
        out_data_nxt[out_kept[0]|pending_r] = in_word;
      end
      out_count_nxt = out_kept + 2'(pending_r) + 2'(bypass);

      if (ram_we) begin
        wr_ptr_nxt = (wr_ptr_r == LAST_PTR) ? '0 : wr_ptr_r + 1'b1;
      end
      if (ram_re) begin
        rd_ptr_nxt = (rd_ptr_r == LAST_PTR) ? '0 : rd_ptr_r + 1'b1;
      end
      if (ram_we && !ram_re) begin
        ram_count_nxt = ram_count_r + 1'b1;
      end else if (!ram_we && ram_re) begin
        ram_count_nxt = ram_count_r - 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        out_count_r <= '0;
        ram_count_r <= '0;
        pending_r   <= 1'b0;
        wr_ptr_r    <= '0;
        rd_ptr_r    <= '0;
      end else begin
        out_count_r <= out_count_nxt;
        ram_count_r <= ram_count_nxt;
        pending_r   <= pending_nxt;
        wr_ptr_r    <= wr_ptr_nxt;
        rd_ptr_r    <= rd_ptr_nxt;
      end
    end

    always_ff @(posedge i_clk) begin
      out_data_r <= out_data_nxt;
    end

    cel_sram_secded_1r1w #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_ram (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_we           (ram_we),
        .i_waddr        (wr_ptr_r),
        .i_wdata        (i_data),
        .i_re           (ram_re),
        .i_raddr        (rd_ptr_r),
        .o_rdata        (ram_rdata),
        .o_corrected    (ram_corrected),
        .o_uncorrectable(ram_uncorrectable)
    );

    a_out_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) out_count_r <= 2'(OUT_DEPTH));

    a_split_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        count_r == ram_count_r + COUNT_W'(pending_r) + COUNT_W'(out_count_r));

  end

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  a_flags_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_corrected && o_uncorrectable));

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) count_r == COUNT_W'(DEPTH) |-> !o_ready);

endmodule
