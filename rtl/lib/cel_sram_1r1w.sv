module cel_sram_1r1w
  import cel_macro_pkg::*;
#(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_we,
    input  logic [ADDR_W-1:0] i_waddr,
    input  logic [ WIDTH-1:0] i_wdata,
    input  logic              i_re,
    input  logic [ADDR_W-1:0] i_raddr,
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

    // a read of the address being written returns the old word
    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
      if (i_re) begin
        rdata_r <= mem_r[i_raddr];
      end
    end

    assign o_rdata = rdata_r;

  end else begin : g_macros
    localparam macro_e MACRO = cheapest_macro(1'b1, WIDTH, DEPTH);
    localparam int unsigned TILE_W = MACRO_WIDTH[MACRO];
    localparam int unsigned TILE_D = MACRO_DEPTH[MACRO];
    localparam int unsigned TILE_ADDR_W = $clog2(TILE_D);
    localparam int unsigned COLS = tile_cols(MACRO, WIDTH);
    localparam int unsigned ROWS = tile_rows(MACRO, DEPTH);
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned WIDE_W = COLS * TILE_W;

    logic [TILE_ADDR_W-1:0]             tile_waddr;
    logic [TILE_ADDR_W-1:0]             tile_raddr;
    logic [      ROW_W-1:0]             write_row;
    logic [      ROW_W-1:0]             read_row;
    logic [      ROW_W-1:0]             read_row_r;
    logic [     WIDE_W-1:0]             wdata_wide;
    logic [       ROWS-1:0][WIDE_W-1:0] rdata_wide;

    assign tile_waddr = TILE_ADDR_W'(i_waddr);
    assign tile_raddr = TILE_ADDR_W'(i_raddr);
    assign write_row  = ROW_W'(32'(i_waddr) >> TILE_ADDR_W);
    assign read_row   = ROW_W'(32'(i_raddr) >> TILE_ADDR_W);
    assign wdata_wide = WIDE_W'(i_wdata);

    // the row of the last read picks the macro outputs, which hold between reads
    always_ff @(posedge i_clk) begin
      if (i_re) begin
        read_row_r <= read_row;
      end
    end

    assign o_rdata = rdata_wide[read_row_r][WIDTH-1:0];

    if (WIDE_W > WIDTH) begin : g_pad
      logic [WIDE_W-WIDTH-1:0] unused_rdata;

      assign unused_rdata = rdata_wide[read_row_r][WIDE_W-1:WIDTH];
    end

    // the macros return the old word on a read of the word being written, so no bypass
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic wen;
      logic ren;

      assign wen = i_we && (write_row == ROW_W'(r));
      assign ren = i_re && (read_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_W-1:0] wd;
        logic [TILE_W-1:0] rd;

        assign wd = wdata_wide[c*TILE_W+:TILE_W];
        assign rdata_wide[r][c*TILE_W+:TILE_W] = rd;

        case (MACRO)
          REGFILE_32X46: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (i_clk),
                .wen_in   (wen),
                .waddr_in (tile_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rclk     (i_clk),
                .ren_in   (ren),
                .raddr_in (tile_raddr),
                .rdata_out(rd)
            );
          end
          REGFILE_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (i_clk),
                .wen_in   (wen),
                .waddr_in (tile_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rclk     (i_clk),
                .ren_in   (ren),
                .raddr_in (tile_raddr),
                .rdata_out(rd)
            );
          end
          REGFILE_128X64: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (i_clk),
                .wen_in   (wen),
                .waddr_in (tile_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rclk     (i_clk),
                .ren_in   (ren),
                .raddr_in (tile_raddr),
                .rdata_out(rd)
            );
          end
        endcase
      end
    end
  end

  a_waddr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_we |-> 32'(i_waddr) < DEPTH);

  a_raddr_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_re |-> 32'(i_raddr) < DEPTH);

endmodule
