module cel_t1_count
  import cel_pkg::*;
#(
    localparam int unsigned BANKS = 8,
    localparam int unsigned BANK_W = $clog2(BANKS),
    localparam int unsigned COL_WORDS = NB_MAX / BANKS,
    localparam int unsigned COL_ADDR_W = $clog2(COL_WORDS),
    localparam int unsigned COUNT_W = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic             i_go,
    input  logic             i_buf,
    input  logic [COL_W-1:0] i_nfc,
    output logic             o_busy,

    output logic                         o_scan_re,
    output logic                         o_scan_buf,
    output logic [COL_ADDR_W-1:0]        o_scan_addr,
    input  logic [     BANKS-1:0][Z-1:0] i_scan_hard,
    input  logic [     BANKS-1:0][Z-1:0] i_scan_dec,

    output logic               o_done,
    output logic [COUNT_W-1:0] o_count_0to1,
    output logic [COUNT_W-1:0] o_count_1to0
);

  // sixteen lanes a chunk, counted in the cycle the data arrives
  localparam int unsigned CHUNK = 16;
  localparam int unsigned CHUNKS = Z / CHUNK;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK) + 1;
  localparam int unsigned BANK_COUNT_W = Z_W + 1;
  localparam int unsigned SUM_W = BANK_COUNT_W + BANK_W;
  localparam int unsigned DIRS = 2;

  logic                                                                    run_r;
  logic                                                                    run_nxt;
  logic                                                                    buf_r;
  logic [     COL_W-1:0]                                                   nfc_r;
  logic [COL_ADDR_W-1:0]                                                   addr_r;
  logic [COL_ADDR_W-1:0]                                                   addr_nxt;
  logic                                                                    last_read;
  logic [     BANKS-1:0]                                                   in_frame;
  logic [     BANKS-1:0]                                                   in_frame_r;
  logic [           3:0]                                                   valid_r;
  logic [           3:0]                                                   last_r;
  logic                                                                    done_r;
  logic [      DIRS-1:0][  BANKS-1:0][      CHUNKS-1:0][CHUNK_COUNT_W-1:0] chunk;
  logic [      DIRS-1:0][  BANKS-1:0][      CHUNKS-1:0][CHUNK_COUNT_W-1:0] chunk_r;
  logic [      DIRS-1:0][  BANKS-1:0][BANK_COUNT_W-1:0]                    bank;
  logic [      DIRS-1:0][  BANKS-1:0][BANK_COUNT_W-1:0]                    bank_r;
  logic [      DIRS-1:0][  SUM_W-1:0]                                      word;
  logic [      DIRS-1:0][  SUM_W-1:0]                                      word_r;
  logic [      DIRS-1:0][COUNT_W-1:0]                                      total_r;

  assign last_read = (addr_r == COL_ADDR_W'((nfc_r - 1'b1) >> BANK_W));

  always_comb begin
    run_nxt  = run_r;
    addr_nxt = addr_r;
    if (i_go) begin
      run_nxt  = 1'b1;
      addr_nxt = '0;
    end else if (run_r) begin
      addr_nxt = addr_r + 1'b1;
      if (last_read) begin
        run_nxt = 1'b0;
      end
    end
  end

  // frame columns past the last one read as empty
  always_comb begin
    for (int unsigned k = 0; k < BANKS; k++) begin
      in_frame[k] = ({addr_r, BANK_W'(k)} < nfc_r);
    end
  end

  // valid and last flags of the read, chunk, bank and word stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r   <= 1'b0;
      valid_r <= '0;
      done_r  <= 1'b0;
    end else begin
      run_r   <= run_nxt;
      valid_r <= {valid_r[2:0], run_r};
      done_r  <= valid_r[3] && last_r[3];
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_go) begin
      buf_r <= i_buf;
      nfc_r <= i_nfc;
    end
    addr_r     <= addr_nxt;
    in_frame_r <= in_frame;
    last_r     <= {last_r[2:0], last_read};
  end

  assign o_scan_re   = run_r;
  assign o_scan_buf  = buf_r;
  assign o_scan_addr = addr_r;

  // corrected bits 0 to 1 (direction 0) and 1 to 0 (direction 1)
  for (genvar k = 0; k < BANKS; k++) begin : g_bank
    logic [Z-1:0] rise;
    logic [Z-1:0] fall;

    assign rise = in_frame_r[k] ? (i_scan_dec[k] & ~i_scan_hard[k]) : '0;
    assign fall = in_frame_r[k] ? (~i_scan_dec[k] & i_scan_hard[k]) : '0;

    for (genvar c = 0; c < CHUNKS; c++) begin : g_chunk
      cel_t1_popcount #(
          .WIDTH(CHUNK)
      ) u_rise (
          .i_bits (rise[c*CHUNK+:CHUNK]),
          .o_count(chunk[0][k][c])
      );

      cel_t1_popcount #(
          .WIDTH(CHUNK)
      ) u_fall (
          .i_bits (fall[c*CHUNK+:CHUNK]),
          .o_count(chunk[1][k][c])
      );
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < DIRS; d++) begin
      word[d] = '0;
      for (int unsigned k = 0; k < BANKS; k++) begin
        bank[d][k] = '0;
        for (int unsigned c = 0; c < CHUNKS; c++) begin
          bank[d][k] = bank[d][k] + BANK_COUNT_W'(chunk_r[d][k][c]);
        end
        word[d] = word[d] + SUM_W'(bank_r[d][k]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    chunk_r <= chunk;
    bank_r  <= bank;
    word_r  <= word;
    for (int unsigned d = 0; d < DIRS; d++) begin
      if (i_go) begin
        total_r[d] <= '0;
      end else if (valid_r[3]) begin
        total_r[d] <= total_r[d] + COUNT_W'(word_r[d]);
      end
    end
  end

  assign o_busy       = run_r || (valid_r != '0) || done_r;
  assign o_done       = done_r;
  assign o_count_0to1 = total_r[0];
  assign o_count_1to0 = total_r[1];

  a_go_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> !o_busy);

  a_frame_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> i_nfc != '0);

  a_frame_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> i_nfc <= COL_W'(NB_MAX));

endmodule
