module cel_t1_frame_mem
  import cel_pkg::*;
#(
    localparam int unsigned SLOTS = 8,
    localparam int unsigned BUFFERS = 2,
    localparam int unsigned BANKS = 8,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned COL_WORDS = NB_MAX / BANKS,
    localparam int unsigned COL_ADDR_W = $clog2(COL_WORDS),
    localparam int unsigned WORD_W = 2 * Z
) (
    input logic i_clk,
    input logic i_rst_n,

    // hard read of a frame being loaded
    input logic             i_load_we,
    input logic             i_load_buf,
    input logic [COL_W-1:0] i_load_fc,
    input logic [    Z-1:0] i_load_data,

    // decode: priors and old decisions read in stage 3, returned in stage 5
    input  logic                        i_cur_buf,
    input  logic                        i_rd_valid3,
    input  logic [SLOTS-1:0]            i_rd_live3,
    input  logic [SLOTS-1:0][COL_W-1:0] i_rd_fc3,
    output logic [SLOTS-1:0][    Z-1:0] o_hard5,
    output logic [SLOTS-1:0][    Z-1:0] o_dec_old5,

    // decode: new decisions, written back with the column's hard read
    input logic [BANKS-1:0]                 i_dec_we,
    input logic [BANKS-1:0][COL_ADDR_W-1:0] i_dec_waddr,
    input logic [BANKS-1:0][         Z-1:0] i_dec_wdata,
    input logic [BANKS-1:0][         Z-1:0] i_dec_whard,

    // corrected-bit scan, eight columns a cycle
    input  logic                         i_scan_re,
    input  logic                         i_scan_buf,
    input  logic [COL_ADDR_W-1:0]        i_scan_addr,
    output logic [     BANKS-1:0][Z-1:0] o_scan_hard,
    output logic [     BANKS-1:0][Z-1:0] o_scan_dec,

    // unload, one column a cycle
    input  logic             i_unl_re,
    input  logic             i_unl_buf,
    input  logic [COL_W-1:0] i_unl_fc,
    output logic [    Z-1:0] o_unl_data,

    // parity errors: per buffer for the decode and the scan, and any read at all
    input  logic [  COL_W-1:0] i_scan_nfc,
    output logic [BUFFERS-1:0] o_error_buf,
    output logic               o_error
);

  logic [  BANKS-1:0]                        bank_used;
  logic [  BANKS-1:0][COL_ADDR_W-1:0]        bank_addr;
  logic [  SLOTS-1:0][     COL_W-1:0]        fc4_r;
  logic                                      scan_buf_r;
  logic                                      unl_buf_r;
  logic [ BANK_W-1:0]                        unl_bank_r;

  logic [BUFFERS-1:0][     BANKS-1:0][Z-1:0] hard_rdata;
  logic [BUFFERS-1:0][     BANKS-1:0][Z-1:0] dec_rdata;
  logic [  SLOTS-1:0][         Z-1:0]        hard5_r;
  logic [  SLOTS-1:0][         Z-1:0]        dec_old5_r;

  logic [BUFFERS-1:0][     BANKS-1:0]        ram_error;
  logic [BUFFERS-1:0][     BANKS-1:0]        checked_r;
  logic [BUFFERS-1:0][     BANKS-1:0]        judged_r;
  logic [BUFFERS-1:0]                        error_buf_r;
  logic                                      error_r;

  // the columns of one word sit in distinct banks
  always_comb begin
    bank_used = '0;
    bank_addr = '0;
    for (int unsigned j = 0; j < SLOTS; j++) begin
      if (i_rd_live3[j]) begin
        bank_used[i_rd_fc3[j][BANK_W-1:0]] = 1'b1;
        bank_addr[i_rd_fc3[j][BANK_W-1:0]] |= COL_ADDR_W'(i_rd_fc3[j] >> BANK_W);
      end
    end
  end

  // The hard read and the decisions of a column share one word, so that each bank is large enough
  // to map onto register-file macros in both builds. The RAM wrapper has no write mask, so a
  // decision write carries the column's hard read back with it.
  for (genvar b = 0; b < BUFFERS; b++) begin : g_buf
    for (genvar k = 0; k < BANKS; k++) begin : g_bank
      localparam logic BUF_ID = (b == 1);
      localparam logic [BANK_W-1:0] BANK_ID = BANK_W'(unsigned'(k));

      logic                  decode_re;
      logic                  scan_re;
      logic                  unl_re;
      logic                  load_we;
      logic                  dec_we;
      logic                  we;
      logic [COL_ADDR_W-1:0] waddr;
      logic [    WORD_W-1:0] wdata;
      logic                  re;
      logic [COL_ADDR_W-1:0] raddr;
      logic [    WORD_W-1:0] rdata;

      assign decode_re = i_rd_valid3 && (i_cur_buf == BUF_ID) && bank_used[k];
      assign scan_re = i_scan_re && (i_scan_buf == BUF_ID);
      assign unl_re = i_unl_re && (i_unl_buf == BUF_ID) && (i_unl_fc[BANK_W-1:0] == BANK_ID);

      assign load_we = i_load_we && (i_load_buf == BUF_ID) && (i_load_fc[BANK_W-1:0] == BANK_ID);
      assign dec_we = i_dec_we[k] && (i_cur_buf == BUF_ID);

      assign we = load_we || dec_we;
      assign waddr = load_we ? COL_ADDR_W'(i_load_fc >> BANK_W) : i_dec_waddr[k];
      assign wdata = load_we ? {{Z{1'b0}}, i_load_data} : {i_dec_wdata[k], i_dec_whard[k]};

      assign re = decode_re || scan_re || unl_re;
      assign raddr = decode_re ? bank_addr[k] :
          scan_re ? i_scan_addr : COL_ADDR_W'(i_unl_fc >> BANK_W);

      cel_sram_parity_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(COL_WORDS)
      ) u_ram (
          .i_clk  (i_clk),
          .i_rst_n(i_rst_n),
          .i_we   (we),
          .i_waddr(waddr),
          .i_wdata(wdata),
          .i_re   (re),
          .i_raddr(raddr),
          .o_rdata(rdata),
          .o_error(ram_error[b][k])
      );

      // The scan runs over whole words, so the banks past the frame's last column hold stale
      // words and are not checked. Unload errors count only as events, since the result has
      // already been taken.
      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          checked_r[b][k] <= 1'b0;
          judged_r[b][k]  <= 1'b0;
        end else begin
          checked_r[b][k] <= decode_re || unl_re ||
              (scan_re && ((32'(i_scan_addr) * BANKS + k) < 32'(i_scan_nfc)));
          judged_r[b][k] <= decode_re ||
              (scan_re && ((32'(i_scan_addr) * BANKS + k) < 32'(i_scan_nfc)));
        end
      end

      assign hard_rdata[b][k] = rdata[Z-1:0];
      assign dec_rdata[b][k]  = rdata[WORD_W-1:Z];

      a_one_reader :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
          {decode_re, scan_re, unl_re}
      ));

      a_one_writer :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) !(load_we && dec_we));

      a_load_not_decoded :
      assert property (@(posedge i_clk) disable iff (!i_rst_n) load_we |-> !decode_re && !scan_re);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_buf_r <= '0;
      error_r     <= 1'b0;
    end else begin
      for (int unsigned b = 0; b < BUFFERS; b++) begin
        error_buf_r[b] <= (ram_error[b] & judged_r[b]) != '0;
      end
      error_r <= (ram_error & checked_r) != '0;
    end
  end

  assign o_error_buf = error_buf_r;
  assign o_error     = error_r;

  // stage 4: route the banks to the slots
  always_ff @(posedge i_clk) begin
    fc4_r      <= i_rd_fc3;
    scan_buf_r <= i_scan_buf;
    unl_buf_r  <= i_unl_buf;
    unl_bank_r <= i_unl_fc[BANK_W-1:0];
  end

  always_ff @(posedge i_clk) begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      hard5_r[j]    <= hard_rdata[i_cur_buf][fc4_r[j][BANK_W-1:0]];
      dec_old5_r[j] <= dec_rdata[i_cur_buf][fc4_r[j][BANK_W-1:0]];
    end
  end

  assign o_hard5     = hard5_r;
  assign o_dec_old5  = dec_old5_r;
  assign o_scan_hard = hard_rdata[scan_buf_r];
  assign o_scan_dec  = dec_rdata[scan_buf_r];
  assign o_unl_data  = dec_rdata[unl_buf_r][unl_bank_r];

  a_load_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load_we |-> i_load_fc < COL_W'(NB_MAX));

endmodule
