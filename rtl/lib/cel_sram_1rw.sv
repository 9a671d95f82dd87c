module cel_sram_1rw
  import cel_macro_pkg::*;
#(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 1024,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_en,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_addr,
    input  logic [ WIDTH-1:0] i_wdata,
    output logic [ WIDTH-1:0] o_rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;

  logic unused_rst_n;

  assign unused_rst_n = i_rst_n;

  // benches that place faults in the stored words build with CEL_SRAM_BEHAVIOURAL
`ifdef CEL_SRAM_BEHAVIOURAL
  localparam bit BEHAVIOURAL = 1'b1;
`else
  localparam bit BEHAVIOURAL = 1'b0;
`endif

  if (BEHAVIOURAL || WIDTH * DEPTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] mem_r[DEPTH];
    logic [WIDTH-1:0] rdata_r;

    // contents and read data are not reset
    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
      if (i_en && !i_we) begin
        rdata_r <= mem_r[i_addr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros
    localparam macro_e MACRO = cheapest_macro(1'b0, WIDTH, DEPTH);
    localparam int unsigned TILE_W = MACRO_WIDTH[MACRO];
    localparam int unsigned TILE_D = MACRO_DEPTH[MACRO];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_D);
    localparam int unsigned COLS = tile_cols(MACRO, WIDTH);
    localparam int unsigned ROWS = tile_rows(MACRO, DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE_W = COLS * TILE_W;

    logic [TILE_ADDR_W-1:0]             tile_addr;
    logic [      ROW_W-1:0]             row;
    logic [      ROW_W-1:0]             read_row_r;
    logic [     WIDE_W-1:0]             wdata_wide;
    logic [       ROWS-1:0][WIDE_W-1:0] rdata_wide;

    assign tile_addr  = TILE_ADDR_W'(i_addr);
    assign row        = ROW_W'(32'(i_addr) >> TILE_ADDR_W);
    assign wdata_wide = WIDE_W'(i_wdata);

    // the row of the last read picks the macro outputs, which hold between reads
    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        read_row_r <= row;
      end
    end

    assign o_rdata = rdata_wide[read_row_r][WIDTH-1:0];

    if (WIDE_W > WIDTH) begin : g_pad
      logic [WIDE_W-WIDTH-1:0] unused_rdata;

      assign unused_rdata = rdata_wide[read_row_r][WIDE_W-1:WIDTH];
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic ce;

      assign ce = i_en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_W-1:0] wd;
        logic [TILE_W-1:0] rd;

        assign wd = wdata_wide[c*TILE_W+:TILE_W];
        assign rdata_wide[r][c*TILE_W+:TILE_W] = rd;

        case (MACRO)
          RAM_64X21: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          RAM_64X25: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          RAM_64X28: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          RAM_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          RAM_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          RAM_256X34: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          RAM_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          RAM_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (i_we),
                .addr_in(tile_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
        endcase
      end
    end
  end

  a_addr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_en |-> 32'(i_addr) < DEPTH);

endmodule
