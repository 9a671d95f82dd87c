module cel_sram_1r1w
  import cel_macro_pkg::*;
#(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 64,
    parameter int unsigned GROUP_ROWS = 0,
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
    logic [ WIDTH-1:0] mem_r   [DEPTH];
    logic [ WIDTH-1:0] rdata_r;
    logic              we;
    logic [ADDR_W-1:0] waddr;
    logic [ WIDTH-1:0] wdata;
    logic              re;
    logic [ADDR_W-1:0] raddr;

    if (GROUP_ROWS != 0) begin : g_req
      logic              we_r;
      logic [ADDR_W-1:0] waddr_r;
      logic [ WIDTH-1:0] wdata_r;
      logic              re_r;
      logic [ADDR_W-1:0] raddr_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          we_r <= 1'b0;
          re_r <= 1'b0;
        end else begin
          we_r <= i_we;
          re_r <= i_re;
        end
      end

      always_ff @(posedge i_clk) begin
        waddr_r <= i_waddr;
        wdata_r <= i_wdata;
        raddr_r <= i_raddr;
      end

      assign we    = we_r;
      assign waddr = waddr_r;
      assign wdata = wdata_r;
      assign re    = re_r;
      assign raddr = raddr_r;
    end else begin : g_direct
      assign we    = i_we;
      assign waddr = i_waddr;
      assign wdata = i_wdata;
      assign re    = i_re;
      assign raddr = i_raddr;
    end

    // a read of the address being written returns the old word
    always_ff @(posedge i_clk) begin
      if (we) begin
        mem_r[waddr] <= wdata;
      end
      if (re) begin
        rdata_r <= mem_r[raddr];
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

    localparam int unsigned GROUPS = (GROUP_ROWS == 0) ? 1 : (ROWS + GROUP_ROWS - 1) / GROUP_ROWS;

    logic [TILE_ADDR_W-1:0]                  tile_waddr;
    logic [TILE_ADDR_W-1:0]                  tile_raddr;
    logic [      ROW_W-1:0]                  write_row;
    logic [      ROW_W-1:0]                  read_row;
    logic [      ROW_W-1:0]                  read_row_r;
    logic [     WIDE_W-1:0]                  wdata_wide;
    logic [       ROWS-1:0][     WIDE_W-1:0] rdata_wide;
    logic [       ROWS-1:0]                  row_wen;
    logic [       ROWS-1:0]                  row_ren;
    logic [       ROWS-1:0][TILE_ADDR_W-1:0] row_waddr;
    logic [       ROWS-1:0][TILE_ADDR_W-1:0] row_raddr;
    logic [     WIDE_W-1:0]                  row_wdata;
    logic                                    read;
    logic [      ROW_W-1:0]                  read_row_sel;

    assign tile_waddr = TILE_ADDR_W'(i_waddr);
    assign tile_raddr = TILE_ADDR_W'(i_raddr);
    assign write_row  = ROW_W'(32'(i_waddr) >> TILE_ADDR_W);
    assign read_row   = ROW_W'(32'(i_raddr) >> TILE_ADDR_W);
    assign wdata_wide = WIDE_W'(i_wdata);

    // Each group of tile rows gets its own copy of the addresses, loaded only when the group is
    // addressed, so no net drives more than one group and synthesis cannot merge the copies. The
    // enables are decoded ahead of their registers.
    if (GROUP_ROWS != 0) begin : g_req
      logic [  ROWS-1:0]                  wen_r;
      logic [  ROWS-1:0]                  ren_r;
      logic [GROUPS-1:0][TILE_ADDR_W-1:0] waddr_r;
      logic [GROUPS-1:0][TILE_ADDR_W-1:0] raddr_r;
      logic [WIDE_W-1:0]                  wdata_r;
      logic                               read_r;
      logic [ ROW_W-1:0]                  row_r;

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          wen_r  <= '0;
          ren_r  <= '0;
          read_r <= 1'b0;
        end else begin
          for (int unsigned r = 0; r < ROWS; r++) begin
            wen_r[r] <= i_we && (32'(write_row) == r);
            ren_r[r] <= i_re && (32'(read_row) == r);
          end
          read_r <= i_re;
        end
      end

      always_ff @(posedge i_clk) begin
        for (int unsigned g = 0; g < GROUPS; g++) begin
          if (i_we && (32'(write_row) >= g * GROUP_ROWS) &&
              (32'(write_row) < (g + 1) * GROUP_ROWS)) begin
            waddr_r[g] <= tile_waddr;
          end
          if (i_re && (32'(read_row) >= g * GROUP_ROWS) && (32'(read_row) < (g + 1) * GROUP_ROWS))
          begin
            raddr_r[g] <= tile_raddr;
          end
        end
        if (i_we) begin
          wdata_r <= wdata_wide;
        end
        if (i_re) begin
          row_r <= read_row;
        end
      end

      for (genvar r = 0; r < ROWS; r++) begin : g_fan
        assign row_wen[r]   = wen_r[r];
        assign row_ren[r]   = ren_r[r];
        assign row_waddr[r] = waddr_r[r/GROUP_ROWS];
        assign row_raddr[r] = raddr_r[r/GROUP_ROWS];
      end

      assign row_wdata    = wdata_r;
      assign read         = read_r;
      assign read_row_sel = row_r;
    end else begin : g_direct
      for (genvar r = 0; r < ROWS; r++) begin : g_fan
        assign row_wen[r]   = i_we && (write_row == ROW_W'(r));
        assign row_ren[r]   = i_re && (read_row == ROW_W'(r));
        assign row_waddr[r] = tile_waddr;
        assign row_raddr[r] = tile_raddr;
      end

      assign row_wdata    = wdata_wide;
      assign read         = i_re;
      assign read_row_sel = read_row;
    end

    // the row of the last read picks the macro outputs, which hold between reads
    always_ff @(posedge i_clk) begin
      if (read) begin
        read_row_r <= read_row_sel;
      end
    end

    assign o_rdata = rdata_wide[read_row_r][WIDTH-1:0];

    if (WIDE_W > WIDTH) begin : g_pad
      logic [WIDE_W-WIDTH-1:0] unused_rdata;

      assign unused_rdata = rdata_wide[read_row_r][WIDE_W-1:WIDTH];
    end

    // the macros return the old word on a read of the word being written, so no bypass
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic                   wen;
      logic                   ren;
      logic [TILE_ADDR_W-1:0] macro_waddr;
      logic [TILE_ADDR_W-1:0] macro_raddr;

      assign wen         = row_wen[r];
      assign ren         = row_ren[r];
      assign macro_waddr = row_waddr[r];
      assign macro_raddr = row_raddr[r];

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_W-1:0] wd;
        logic [TILE_W-1:0] rd;

        assign wd = row_wdata[c*TILE_W+:TILE_W];
        assign rdata_wide[r][c*TILE_W+:TILE_W] = rd;

        case (MACRO)
          REGFILE_32X46: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (i_clk),
                .wen_in   (wen),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rclk     (i_clk),
                .ren_in   (ren),
                .raddr_in (macro_raddr),
                .rdata_out(rd)
            );
          end
          REGFILE_64X64: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (i_clk),
                .wen_in   (wen),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rclk     (i_clk),
                .ren_in   (ren),
                .raddr_in (macro_raddr),
                .rdata_out(rd)
            );
          end
          REGFILE_128X64: begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (i_clk),
                .wen_in   (wen),
                .waddr_in (macro_waddr),
                .wdata_in (wd),
                .wmask_in ('1),
                .rclk     (i_clk),
                .ren_in   (ren),
                .raddr_in (macro_raddr),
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
