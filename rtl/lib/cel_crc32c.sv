module cel_crc32c #(
    parameter int unsigned W = 256,
    localparam int unsigned BYTES = W / 8,
    localparam int unsigned BYTES_W = $clog2(BYTES + 1)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_init,
    input  logic               i_valid,
    input  logic [      W-1:0] i_data,
    input  logic [BYTES_W-1:0] i_bytes,
    output logic [       31:0] o_crc
);

  localparam int unsigned CRC_W = 32;
  localparam int unsigned VEC_W = CRC_W + W;
  localparam logic [CRC_W-1:0] POLY_REFLECTED = 32'h82F6_3B78;
  localparam logic [CRC_W-1:0] CRC_INIT = '1;

  typedef logic [CRC_W-1:0][VEC_W-1:0] update_matrix_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] square_matrix_t;

  // One beat: crc' = f(crc, data) over all W bits, state in vector bits [31:0] and data bit b
  // in vector bit 32 + b.
  function automatic update_matrix_t update_masks();
    update_matrix_t crc;
    logic [VEC_W-1:0] feedback;
    for (int unsigned i = 0; i < CRC_W; i++) begin
      crc[i] = '0;
      crc[i][i] = 1'b1;
    end
    for (int unsigned b = 0; b < W; b++) begin
      feedback = crc[0];
      feedback[CRC_W+b] = ~feedback[CRC_W+b];
      for (int unsigned i = 0; i < CRC_W - 1; i++) begin
        crc[i] = crc[i+1] ^ (POLY_REFLECTED[i] ? feedback : '0);
      end
      crc[CRC_W-1] = POLY_REFLECTED[CRC_W-1] ? feedback : '0;
    end
    return crc;
  endfunction

  // Undo the given number of zero bits. The polynomial has its x^0 term, so the step is invertible.
  function automatic square_matrix_t unshift_masks(int unsigned bits);
    square_matrix_t crc;
    square_matrix_t prev;
    for (int unsigned i = 0; i < CRC_W; i++) begin
      crc[i] = '0;
      crc[i][i] = 1'b1;
    end
    for (int unsigned n = 0; n < bits; n++) begin
      prev[0] = crc[CRC_W-1];
      for (int unsigned i = 0; i < CRC_W - 1; i++) begin
        prev[i+1] = crc[i] ^ (POLY_REFLECTED[i] ? crc[CRC_W-1] : '0);
      end
      crc = prev;
    end
    return crc;
  endfunction

  localparam update_matrix_t UPDATE_MASKS = update_masks();

  logic [  CRC_W-1:0] crc_r;
  logic [  CRC_W-1:0] crc_nxt;
  logic [  CRC_W-1:0] crc_start;
  logic [      W-1:0] data_masked;
  logic [  VEC_W-1:0] vector;
  logic [  CRC_W-1:0] crc_full;
  logic [BYTES_W-1:0] missing;
  logic [  CRC_W-1:0] crc_fixed   [BYTES_W+1];

  assign crc_start = i_init ? CRC_INIT : crc_r;
  assign missing   = BYTES_W'(BYTES) - i_bytes;

  for (genvar b = 0; b < BYTES; b++) begin : g_mask
    localparam logic [BYTES_W-1:0] INDEX = b;
    assign data_masked[8*b+:8] = (i_bytes > INDEX) ? i_data[8*b+:8] : 8'h00;
  end

  assign vector = {data_masked, crc_start};

  for (genvar i = 0; i < CRC_W; i++) begin : g_update
    assign crc_full[i] = ^(UPDATE_MASKS[i] & vector);
  end

  // The missing bytes went in as zeros at the end of the beat. They are taken back out with one
  // fixed matrix per bit of the missing byte count.
  assign crc_fixed[0] = crc_full;

  for (genvar k = 0; k < BYTES_W; k++) begin : g_fix
    localparam square_matrix_t FIX_MASKS = unshift_masks(8 * (1 << k));
    logic [CRC_W-1:0] unshifted;

    for (genvar i = 0; i < CRC_W; i++) begin : g_bit
      assign unshifted[i] = ^(FIX_MASKS[i] & crc_fixed[k]);
    end

    assign crc_fixed[k+1] = missing[k] ? unshifted : crc_fixed[k];
  end

  always_comb begin
    crc_nxt = crc_r;
    if (i_valid) begin
      crc_nxt = crc_fixed[BYTES_W];
    end else if (i_init) begin
      crc_nxt = CRC_INIT;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      crc_r <= CRC_INIT;
    end else begin
      crc_r <= crc_nxt;
    end
  end

  assign o_crc = ~crc_r;

  a_bytes_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_bytes <= BYTES_W'(BYTES));

endmodule
