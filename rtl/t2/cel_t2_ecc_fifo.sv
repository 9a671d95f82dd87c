module cel_t2_ecc_fifo #(
    parameter  int unsigned WIDTH   = 64,
    parameter  int unsigned DEPTH   = 64,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_valid,
    output logic             o_ready,
    input  logic [WIDTH-1:0] i_data,
    output logic             o_valid,
    input  logic             i_ready,
    output logic [WIDTH-1:0] o_data,
    output logic             o_error
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam int unsigned OUT_DEPTH = 2;

  logic                 push;
  logic                 pop;
  logic [  COUNT_W-1:0] count_r;
  logic [  COUNT_W-1:0] count_nxt;

  // head words ahead of the RAM, each with the ECC result of its read
  logic [    WIDTH-1:0] out_data_r    [OUT_DEPTH];
  logic [    WIDTH-1:0] out_data_nxt  [OUT_DEPTH];
  logic [OUT_DEPTH-1:0] out_error_r;
  logic [OUT_DEPTH-1:0] out_error_nxt;
  logic [          1:0] out_count_r;
  logic [          1:0] out_count_nxt;
  logic [          1:0] out_kept;
  logic [  COUNT_W-1:0] ram_count_r;
  logic [  COUNT_W-1:0] ram_count_nxt;
  logic                 pending_r;
  logic                 pending_nxt;
  logic [    PTR_W-1:0] wr_ptr_r;
  logic [    PTR_W-1:0] wr_ptr_nxt;
  logic [    PTR_W-1:0] rd_ptr_r;
  logic [    PTR_W-1:0] rd_ptr_nxt;
  logic                 bypass;
  logic                 ram_we;
  logic                 ram_re;
  logic [    WIDTH-1:0] ram_rdata;
  logic                 ram_failed;
  logic                 unused_corrected;

  assign push = i_valid && o_ready;
  assign pop = o_valid && i_ready;
  assign o_ready = i_rst_n && (count_r != COUNT_W'(DEPTH));
  assign o_valid = i_rst_n && (out_count_r != '0);
  assign o_data = out_data_r[0];
  assign o_error = o_valid && out_error_r[0];

  always_comb begin
    count_nxt = count_r;
    if (push && !pop) begin
      count_nxt = count_r + 1'b1;
    end else if (!push && pop) begin
      count_nxt = count_r - 1'b1;
    end
  end

  // The RAM answers a cycle late, so two output registers keep the head word ready and sustain
  // one word per cycle. A push goes straight to them while the RAM holds nothing, behind a word
  // still in flight from the RAM.
  assign bypass = push && (ram_count_r == '0) && ((out_kept + 2'(pending_r)) < 2'(OUT_DEPTH));
  assign ram_we = push && !bypass;
  assign ram_re = (ram_count_r != '0) && ((out_kept + 2'(pending_r)) < 2'(OUT_DEPTH));
  assign out_kept = out_count_r - 2'(pop);

  always_comb begin
    out_data_nxt  = out_data_r;
    out_error_nxt = out_error_r;
    ram_count_nxt = ram_count_r;
    wr_ptr_nxt    = wr_ptr_r;
    rd_ptr_nxt    = rd_ptr_r;
    pending_nxt   = ram_re;

    // shift out the popped word
    if (pop) begin
      out_data_nxt[0]  = out_data_r[1];
      out_error_nxt[0] = out_error_r[1];
    end

    // refill from the ram or the input
    if (pending_r) begin
      out_data_nxt[out_kept[0]]  = ram_rdata;
      out_error_nxt[out_kept[0]] = ram_failed;
    end
    if (bypass) begin
      out_data_nxt[out_kept[0]|pending_r]  = i_data;
      out_error_nxt[out_kept[0]|pending_r] = 1'b0;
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
      count_r     <= '0;
      out_count_r <= '0;
      out_error_r <= '0;
      ram_count_r <= '0;
      pending_r   <= 1'b0;
      wr_ptr_r    <= '0;
      rd_ptr_r    <= '0;
    end else begin
      count_r     <= count_nxt;
      out_count_r <= out_count_nxt;
      out_error_r <= out_error_nxt;
      ram_count_r <= ram_count_nxt;
      pending_r   <= pending_nxt;
      wr_ptr_r    <= wr_ptr_nxt;
      rd_ptr_r    <= rd_ptr_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_data_r <= out_data_nxt;
  end

  // single errors are corrected on the way to the output registers and not reported
  cel_sram_secded_1r1w #(
      .WIDTH  (WIDTH),
      .DEPTH  (DEPTH),
      .OUT_REG(1'b0)
  ) u_ram (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_we           (ram_we),
      .i_waddr        (wr_ptr_r),
      .i_wdata        (i_data),
      .i_re           (ram_re),
      .i_raddr        (rd_ptr_r),
      .o_rdata        (ram_rdata),
      .o_corrected    (unused_corrected),
      .o_uncorrectable(ram_failed)
  );

  // assertions
  a_out_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) out_count_r <= 2'(OUT_DEPTH));

  a_split_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r == ram_count_r + COUNT_W'(pending_r) + COUNT_W'(out_count_r));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= DEPTH);

  a_error_on_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_failed |-> pending_r);

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(o_data) && $stable(o_error));

endmodule
