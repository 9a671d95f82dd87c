module cel_sram_1rw
  import cel_macro_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 1024,
    parameter int unsigned GROUP_ROWS = 0,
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
    logic [ WIDTH-1:0] mem_r   [DEPTH];
    logic [ WIDTH-1:0] rdata_r;
    logic              en;
    logic              we;
    logic [ADDR_W-1:0] addr;
    logic [ WIDTH-1:0] wdata;

    if (GROUP_ROWS != 0) begin : g_req
      logic              en_r;
      logic              we_r;
      logic [ADDR_W-1:0] addr_r;
      logic [ WIDTH-1:0] wdata_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          en_r <= 1'b0;
        end else begin
          en_r <= i_en;
        end
      end

      always_ff @(posedge i_clk) begin
        we_r    <= i_we;
        addr_r  <= i_addr;
        wdata_r <= i_wdata;
      end

      assign en    = en_r;
      assign we    = we_r;
      assign addr  = addr_r;
      assign wdata = wdata_r;
    end else begin : g_direct
      assign en    = i_en;
      assign we    = i_we;
      assign addr  = i_addr;
      assign wdata = i_wdata;
    end

    // contents and read data are not reset
    always_ff @(posedge i_clk) begin
      if (en && we) begin
        mem_r[addr] <= wdata;
      end
      if (en && !we) begin
        rdata_r <= mem_r[addr];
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

    localparam int unsigned GROUPS = (GROUP_ROWS == 0) ? 1 : (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;

    logic [TILE_ADDR_W-1:0]                  tile_addr;
    logic [      ROW_W-1:0]                  row;
    logic [      ROW_W-1:0]                  read_row_r;
    logic [     WIDE_W-1:0]                  wdata_wide;
    logic [       ROWS-1:0][     WIDE_W-1:0] rdata_wide;
    logic [       ROWS-1:0]                  row_ce;
    logic [       ROWS-1:0]                  row_we;
    logic [       ROWS-1:0][TILE_ADDR_W-1:0] row_addr;
    logic [     WIDE_W-1:0]                  row_wdata;
    logic                                    read;
    logic [      ROW_W-1:0]                  read_row;

    assign tile_addr  = TILE_ADDR_W'(i_addr);
    assign row        = ROW_W'(32'(i_addr) >> TILE_ADDR_W);
    assign wdata_wide = WIDE_W'(i_wdata);

    // Each group of tile rows gets its own copy of the address and write enable, loaded only
    // when the group is addressed, so no net drives more than one group and synthesis cannot
    // merge the copies. The chip enables are decoded ahead of their registers.
    if (GROUP_ROWS != 0) begin : g_req
      logic [  ROWS-1:0]                  ce_r;
      logic [GROUPS-1:0]                  we_r;
      logic [GROUPS-1:0][TILE_ADDR_W-1:0] addr_r;
      logic [WIDE_W-1:0]                  wdata_r;
      logic                               read_r;
      logic [ ROW_W-1:0]                  row_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          ce_r   <= '0;
          read_r <= 1'b0;
        end else begin
          for (int unsigned r = 0; r < ROWS; r++) begin
            ce_r[r] <= i_en && (32'(row) == r);
          end
          read_r <= i_en && !i_we;
        end
      end

      always_ff @(posedge i_clk) begin
        for (int unsigned g = 0; g < GROUPS; g++) begin
          if (i_en && (32'(row) >= g * GROUP_ROWS) && (32'(row) < (g + 1) * GROUP_ROWS)) begin
            we_r[g]   <= i_we;
            addr_r[g] <= tile_addr;
          end
        end
        if (i_en && i_we) begin
          wdata_r <= wdata_wide;
        end
        if (i_en && !i_we) begin
          row_r <= row;
        end
      end

      for (genvar r = 0; r < ROWS; r++) begin : g_fan
        assign row_ce[r]   = ce_r[r];
        assign row_we[r]   = we_r[r/GROUP_ROWS];
        assign row_addr[r] = addr_r[r/GROUP_ROWS];
      end

      assign row_wdata = wdata_r;
      assign read      = read_r;
      assign read_row  = row_r;
    end else begin : g_direct
      for (genvar r = 0; r < ROWS; r++) begin : g_fan
        assign row_ce[r]   = i_en && (row == ROW_W'(r));
        assign row_we[r]   = i_we;
        assign row_addr[r] = tile_addr;
      end

      assign row_wdata = wdata_wide;
      assign read      = i_en && !i_we;
      assign read_row  = row;
    end

    // the row of the last read picks the macro outputs, which hold between reads
    always_ff @(posedge i_clk) begin
      if (read) begin
        read_row_r <= read_row;
      end
    end

    assign o_rdata = rdata_wide[read_row_r][WIDTH-1:0];

    if (WIDE_W > WIDTH) begin : g_pad
      logic [WIDE_W-WIDTH-1:0] unused_rdata;

      assign unused_rdata = rdata_wide[read_row_r][WIDE_W-1:WIDTH];
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic                   ce;
      logic                   we;
      logic [TILE_ADDR_W-1:0] macro_addr;

      assign ce         = row_ce[r];
      assign we         = row_we[r];
      assign macro_addr = row_addr[r];

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_W-1:0] wd;
        logic [TILE_W-1:0] rd;

        assign wd = row_wdata[c*TILE_W+:TILE_W];
        assign rdata_wide[r][c*TILE_W+:TILE_W] = rd;

        case (MACRO)
          RAM_64X21: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          RAM_64X25: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          RAM_64X28: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          RAM_128X64: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          RAM_256X32: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          RAM_256X34: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          RAM_256X256: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
                .wd_in  (wd),
                .rd_out (rd)
            );
          end
          RAM_2048X39: begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (i_clk),
                .ce_in  (ce),
                .we_in  (we),
                .addr_in(macro_addr),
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
