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
  localparam int unsigned MISSING_W = $clog2(BYTES);
  localparam int unsigned VEC_W = CRC_W + W;
  localparam logic [CRC_W-1:0] POLY_REFLECTED = 32'h82F6_3B78;
  localparam logic [CRC_W-1:0] CRC_INIT = '1;

  typedef logic [CRC_W-1:0][VEC_W-1:0] update_matrix_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] square_matrix_t;

  // one beat, with the state in vector bits [31:0] and data bit b in vector bit 32 + b
  function automatic update_matrix_t update_masks();
    update_matrix_t masks;
    logic [VEC_W-1:0] feedback;
    for (int unsigned i = 0; i < CRC_W; i++) begin
      masks[i] = '0;
      masks[i][i] = 1'b1;
    end
    for (int unsigned b = 0; b < W; b++) begin
      feedback = masks[0];
      feedback[CRC_W+b] = ~feedback[CRC_W+b];
      for (int unsigned i = 0; i < CRC_W - 1; i++) begin
        masks[i] = masks[i+1] ^ (POLY_REFLECTED[i] ? feedback : '0);
      end
      masks[CRC_W-1] = POLY_REFLECTED[CRC_W-1] ? feedback : '0;
    end
    return masks;
  endfunction

  // Steps the state back over the given number of zero bits. The polynomial has its x^0 term, so
  // every step can be undone.
  function automatic square_matrix_t unshift_masks(int unsigned bits);
    square_matrix_t masks;
    square_matrix_t prev;
    for (int unsigned i = 0; i < CRC_W; i++) begin
      masks[i] = '0;
      masks[i][i] = 1'b1;
    end
    for (int unsigned n = 0; n < bits; n++) begin
      prev[0] = masks[CRC_W-1];
      for (int unsigned i = 0; i < CRC_W - 1; i++) begin
        prev[i+1] = masks[i] ^ (POLY_REFLECTED[i] ? masks[CRC_W-1] : '0);
      end
      masks = prev;
    end
    return masks;
  endfunction

  localparam update_matrix_t UPDATE_MASKS = update_masks();

  logic                 update;
  logic [MISSING_W-1:0] missing;
  logic [        W-1:0] data_masked;
  logic [    CRC_W-1:0] sum_start;
  logic [    VEC_W-1:0] vector;
  logic [    CRC_W-1:0] sum_nxt;
  logic [    CRC_W-1:0] sum_r;
  logic [MISSING_W-1:0] missing_r;
  logic [    CRC_W-1:0] fixed       [MISSING_W+1];
  logic [    CRC_W-1:0] crc_r;

  // running sum over whole beats, a short beat padded with zero bytes
  assign update  = i_valid && (i_bytes != '0);
  assign missing = MISSING_W'(BYTES_W'(BYTES) - i_bytes);

  for (genvar b = 0; b < BYTES; b++) begin : g_mask
    localparam logic [BYTES_W-1:0] INDEX = b;
    assign data_masked[8*b+:8] = (i_bytes > INDEX) ? i_data[8*b+:8] : 8'h00;
  end

  assign sum_start = i_init ? CRC_INIT : sum_r;
  assign vector    = {data_masked, sum_start};

  for (genvar i = 0; i < CRC_W; i++) begin : g_update
    assign sum_nxt[i] = ^(UPDATE_MASKS[i] & vector);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r     <= CRC_INIT;
      missing_r <= '0;
    end else if (update) begin
      sum_r     <= sum_nxt;
      missing_r <= missing;
    end else if (i_init) begin
      sum_r     <= CRC_INIT;
      missing_r <= '0;
    end
  end

  // Only the last beat of a message can be short, so its padding is taken back out of the
  // registered sum in the next stage, with one fixed matrix per bit of the missing byte count.
  // This keeps those matrices off the beat-to-beat loop.
  assign fixed[0] = sum_r;

  for (genvar k = 0; k < MISSING_W; k++) begin : g_fix
    localparam square_matrix_t FIX_MASKS = unshift_masks(8 * (1 << k));
    logic [CRC_W-1:0] unshifted;

    for (genvar i = 0; i < CRC_W; i++) begin : g_bit
      assign unshifted[i] = ^(FIX_MASKS[i] & fixed[k]);
    end

    assign fixed[k+1] = missing_r[k] ? unshifted : fixed[k];
  end

  always_ff @(posedge i_clk) begin
    crc_r <= fixed[MISSING_W];
  end

  assign o_crc = ~crc_r;

  a_bytes_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> i_bytes <= BYTES_W'(BYTES));

  a_short_beat_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) update && (missing_r != '0) |-> i_init);

endmodule
