module cel_enc_scramble
  import cel_pkg::*;
  import cel_enc_pkg::*;
#(
    localparam int unsigned CRC_W = 32,
    localparam int unsigned VEC_W = CRC_W + Z
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  cel_enc_ctx_t     [    NUM_CTX-1:0] i_ctx,
    input  logic                               i_col_valid,
    input  logic             [          Z-1:0] i_col_data,
    input  cel_enc_col_tag_t                   i_col_tag,
    input  logic             [COL_BYTES_W-1:0] i_col_crc_bytes,
    output logic                               o_col_valid,
    output logic             [          Z-1:0] o_col_data,
    output cel_enc_col_tag_t                   o_col_tag
);

  localparam logic [CRC_W-1:0] POLY_REFLECTED = 32'h82F6_3B78;
  localparam logic [CRC_W-1:0] CRC_INIT = '1;

  typedef logic [CRC_W-1:0][VEC_W-1:0] update_matrix_t;
  typedef logic [CRC_W-1:0][CRC_W-1:0] square_matrix_t;

  // one column: state in vector bits [31:0], data bit b in vector bit 32 + b
  function automatic update_matrix_t update_masks();
    update_matrix_t masks;
    logic [VEC_W-1:0] feedback;
    for (int unsigned i = 0; i < CRC_W; i++) begin
      masks[i] = '0;
      masks[i][i] = 1'b1;
    end
    for (int unsigned b = 0; b < Z; b++) begin
      feedback = masks[0];
      feedback[CRC_W+b] = ~feedback[CRC_W+b];
      for (int unsigned i = 0; i < CRC_W - 1; i++) begin
        masks[i] = masks[i+1] ^ (POLY_REFLECTED[i] ? feedback : '0);
      end
      masks[CRC_W-1] = POLY_REFLECTED[CRC_W-1] ? feedback : '0;
    end
    return masks;
  endfunction

  // undo the given number of zero bits; the x^0 term makes the step invertible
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

  logic                               mid_valid_r;
  logic             [          Z-1:0] mid_data_r;
  cel_enc_col_tag_t                   mid_tag_r;
  logic                               late_valid_r;
  logic             [          Z-1:0] late_data_r;
  cel_enc_col_tag_t                   late_tag_r;
  logic                               out_valid_r;
  logic             [          Z-1:0] out_data_r;
  logic             [          Z-1:0] out_data_nxt;
  cel_enc_col_tag_t                   out_tag_r;

  logic                               crc_init;
  logic                               crc_valid;
  logic                               crc_short;
  logic             [COL_BYTES_W-1:0] crc_missing;
  logic             [          Z-1:0] crc_data;
  logic             [      CRC_W-1:0] sum_start;
  logic             [      CRC_W-1:0] sum_nxt;
  logic             [      CRC_W-1:0] sum_r;
  logic             [COL_BYTES_W-1:0] missing_r;
  logic                               short_r;
  logic             [      CRC_W-1:0] fixed        [COL_BYTES_W+1];
  logic             [      CRC_W-1:0] crc_r;
  logic             [      CRC_W-1:0] crc;

  cel_page_t                          load_page;
  logic             [          Z-1:0] scrambled;
  logic             [     LANE_W-1:0] tail_lanes;

  // crc over unscrambled data and metadata, restarted by each frame's first column
  assign crc_init = i_col_valid && i_col_tag.first;
  assign crc_valid = i_col_valid && (i_col_crc_bytes != '0);
  assign crc_short = (i_col_crc_bytes != COL_BYTES_W'(COL_BYTES));
  assign crc_missing = COL_BYTES_W'(COL_BYTES) - i_col_crc_bytes;

  for (genvar b = 0; b < COL_BYTES; b++) begin : g_mask
    localparam logic [COL_BYTES_W-1:0] INDEX = b;
    assign crc_data[8*b+:8] = (i_col_crc_bytes > INDEX) ? i_col_data[8*b+:8] : 8'h00;
  end

  // running sum, a short column padded with zero bytes
  assign sum_start = crc_init ? CRC_INIT : sum_r;

  for (genvar i = 0; i < CRC_W; i++) begin : g_update
    assign sum_nxt[i] = ^(UPDATE_MASKS[i] &{crc_data, sum_start});
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sum_r     <= CRC_INIT;
      missing_r <= '0;
      short_r   <= 1'b0;
    end else if (crc_valid) begin
      sum_r     <= sum_nxt;
      missing_r <= crc_missing;
      short_r   <= crc_short;
    end else if (crc_init) begin
      sum_r     <= CRC_INIT;
      missing_r <= '0;
      short_r   <= 1'b0;
    end
  end

  // Only the last crc column of a frame can be short, so its padding is taken back out in the
  // next stage, with one fixed matrix per bit of the missing byte count. This keeps the six
  // matrices off the column-to-column loop of the running sum.
  assign fixed[0] = sum_r;

  for (genvar k = 0; k < COL_BYTES_W; k++) begin : g_fix
    localparam square_matrix_t FIX_MASKS = unshift_masks(8 * (1 << k));
    logic [CRC_W-1:0] unshifted;

    for (genvar i = 0; i < CRC_W; i++) begin : g_bit
      assign unshifted[i] = ^(FIX_MASKS[i] & fixed[k]);
    end

    assign fixed[k+1] = missing_r[k] ? unshifted : fixed[k];
  end

  always_ff @(posedge i_clk) begin
    crc_r <= fixed[COL_BYTES_W];
  end

  assign crc = ~crc_r;

  // The scrambler is seeded while the first column waits one stage ahead, so the previous
  // frame's last column is still scrambled with the old state in the same cycle.
  always_comb begin
    load_page       = i_ctx[i_col_tag.ctx].job.page;
    load_page.frame = (i_col_tag.frame != '0);
  end

  cel_scrambler #(
      .STEP(Z)
  ) u_scrambler (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (i_col_valid && i_col_tag.first),
      .i_die  (i_ctx[i_col_tag.ctx].job.die),
      .i_page (load_page),
      .i_valid(mid_valid_r),
      .i_data (mid_data_r),
      .o_data (scrambled)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mid_valid_r  <= 1'b0;
      late_valid_r <= 1'b0;
      out_valid_r  <= 1'b0;
    end else begin
      mid_valid_r  <= i_col_valid;
      late_valid_r <= mid_valid_r;
      out_valid_r  <= late_valid_r;
    end
  end

  // the crc is ready two cycles after the frame's last crc column, so the tail waits a stage
  always_ff @(posedge i_clk) begin
    mid_data_r  <= i_col_data;
    mid_tag_r   <= i_col_tag;
    late_data_r <= scrambled;
    late_tag_r  <= mid_tag_r;
  end

  // The crc lane of the tail holds the bare key, so xoring the crc in gives the scrambled crc.
  // Lanes past the crc are shortened and stay zero.
  assign tail_lanes = i_ctx[late_tag_r.ctx].tail_lanes;

  always_comb begin
    out_data_nxt = late_data_r;
    if (late_tag_r.tail) begin
      for (int unsigned l = 0; l < LANES; l++) begin
        if (32'(tail_lanes) == l + 1) begin
          out_data_nxt[l*LANE_BITS+:LANE_BITS] = late_data_r[l*LANE_BITS+:LANE_BITS] ^ crc;
        end else if (32'(tail_lanes) < l + 1) begin
          out_data_nxt[l*LANE_BITS+:LANE_BITS] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    out_data_r <= out_data_nxt;
    out_tag_r  <= late_tag_r;
  end

  assign o_col_valid = out_valid_r;
  assign o_col_data  = out_data_r;
  assign o_col_tag   = out_tag_r;

  a_crc_bytes_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      crc_valid |-> i_col_crc_bytes <= COL_BYTES_W'(COL_BYTES));

  a_short_column_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) crc_valid && short_r |-> crc_init);

  a_tail_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      late_valid_r && late_tag_r.tail |-> tail_lanes != '0 && 32'(tail_lanes) <= LANES);

  a_first_not_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_col_valid && i_col_tag.first |-> !i_col_tag.tail);

endmodule
