module cel_oc_payload
  import cel_pkg::*;
  import cel_oc_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_seed_load,
    input  logic         [     DIE_W-1:0] i_seed_die,
    input  cel_page_t                     i_seed_page,
    input  logic                          i_col_valid,
    input  logic         [         Z-1:0] i_col_data,
    input  cel_oc_tag_t                   i_col_tag,
    output logic                          o_beat_valid,
    output cel_oc_beat_t                  o_beat,
    output logic                          o_crc_valid,
    output logic         [OC_FRAME_W-1:0] o_crc_frame,
    output logic                          o_crc_ok
);

  localparam int unsigned QUAD_BITS = 32;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned VEC_W = CRC_W + Z;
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

  logic         [             Z-1:0] plain;

  // stage 2: plain column
  logic                              plain_valid_r;
  logic         [             Z-1:0] plain_r;
  cel_oc_tag_t                       plain_tag_r;
  logic         [             Z-1:0] previous_r;
  logic         [           2*Z-1:0] pair;
  logic         [             Z-1:0] aligned;
  logic                              unused_tag;

  // running crc and its fix-up
  logic                              crc_init;
  logic                              crc_valid;
  logic         [OC_COL_BYTES_W-1:0] crc_missing;
  logic         [             Z-1:0] crc_data;
  logic         [         CRC_W-1:0] sum_start;
  logic         [         CRC_W-1:0] sum_nxt;
  logic         [         CRC_W-1:0] sum_r;
  logic         [OC_COL_BYTES_W-1:0] missing_r;
  logic                              short_r;
  logic         [         CRC_W-1:0] fixed         [OC_COL_BYTES_W+1];
  logic         [         CRC_W-1:0] crc_r;

  // stage 3: write beat and crc check
  logic                              beat_valid_r;
  cel_oc_beat_t                      beat_r;
  cel_oc_beat_t                      beat_nxt;
  logic                              check_r;
  logic         [    OC_FRAME_W-1:0] check_frame_r;
  logic         [              31:0] stored_crc_r;

  // stage 4: crc compare
  logic                              compare_r;

  // descramble, seeded while the first word waits at the port
  cel_scrambler #(
      .STEP(Z)
  ) u_scrambler (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_load (i_seed_load),
      .i_die  (i_seed_die),
      .i_page (i_seed_page),
      .i_valid(i_col_valid && i_col_tag.payload),
      .i_data (i_col_data),
      .o_data (plain)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plain_valid_r <= 1'b0;
    end else begin
      plain_valid_r <= i_col_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    plain_r <= plain;
    plain_tag_r <= i_col_tag;
    if (plain_valid_r) begin
      previous_r <= plain_r;
    end
  end

  // crc over data and metadata, restarted by the first word of each frame
  assign crc_init = plain_valid_r && plain_tag_r.first;
  assign crc_valid = plain_valid_r && (plain_tag_r.crc_bytes != '0);
  assign crc_missing = OC_COL_BYTES_W'(OC_COL_BYTES) - plain_tag_r.crc_bytes;

  for (genvar b = 0; b < OC_COL_BYTES; b++) begin : g_mask
    localparam logic [OC_COL_BYTES_W-1:0] INDEX = b;
    assign crc_data[8*b+:8] = (plain_tag_r.crc_bytes > INDEX) ? plain_r[8*b+:8] : 8'h00;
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
      short_r   <= (plain_tag_r.crc_bytes != OC_COL_BYTES_W'(OC_COL_BYTES));
    end else if (crc_init) begin
      sum_r     <= CRC_INIT;
      missing_r <= '0;
      short_r   <= 1'b0;
    end
  end

  // Only the last crc column of a frame can be short, so its padding is taken out one stage
  // later, with one fixed matrix per bit of the missing byte count. This keeps those matrices off
  // the column-to-column loop of the running sum, and the compare waits a cycle for it.
  assign fixed[0] = sum_r;

  for (genvar k = 0; k < OC_COL_BYTES_W; k++) begin : g_fix
    localparam square_matrix_t FIX_MASKS = unshift_masks(8 * (1 << k));
    logic [CRC_W-1:0] unshifted;

    for (genvar i = 0; i < CRC_W; i++) begin : g_bit
      assign unshifted[i] = ^(FIX_MASKS[i] & fixed[k]);
    end

    assign fixed[k+1] = missing_r[k] ? unshifted : fixed[k];
  end

  always_ff @(posedge i_clk) begin
    crc_r <= fixed[OC_COL_BYTES_W];
  end

  // Metadata moves up by meta_quad quads to its place in the bus word, so a metadata beat takes
  // its low quads from the end of the previous column.
  assign pair = {plain_r, previous_r};

  always_comb begin
    for (int unsigned q = 0; q < OC_QUADS; q++) begin
      aligned[q*QUAD_BITS+:QUAD_BITS] = plain_r[q*QUAD_BITS+:QUAD_BITS];
      for (int unsigned m = 1; m < OC_QUADS; m++) begin
        if (plain_tag_r.meta_quad == OC_QUAD_W'(m)) begin
          aligned[q*QUAD_BITS+:QUAD_BITS] = pair[(OC_QUADS+q-m)*QUAD_BITS+:QUAD_BITS];
        end
      end
    end
  end

  always_comb begin
    beat_nxt.frame    = plain_tag_r.frame;
    beat_nxt.req_last = plain_tag_r.beat_last;
    beat_nxt.strb     = plain_tag_r.strb;
    beat_nxt.data     = plain_tag_r.beat_meta ? aligned : plain_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_valid_r <= 1'b0;
      check_r <= 1'b0;
      compare_r <= 1'b0;
    end else begin
      beat_valid_r <= plain_valid_r && plain_tag_r.beat;
      check_r <= plain_valid_r && plain_tag_r.payload_last;
      compare_r <= check_r;
    end
  end

  always_ff @(posedge i_clk) begin
    beat_r <= beat_nxt;
    if (plain_valid_r && plain_tag_r.payload_last) begin
      check_frame_r <= plain_tag_r.frame;
      stored_crc_r  <= plain_r[32'(plain_tag_r.crc_quad)*QUAD_BITS+:QUAD_BITS];
    end
  end

  assign unused_tag = ^{plain_tag_r.last, plain_tag_r.payload, plain_tag_r.ecc_fail,
                        plain_tag_r.bad_last};

  assign o_beat_valid = beat_valid_r;
  assign o_beat = beat_r;
  assign o_crc_valid = compare_r;
  assign o_crc_frame = check_frame_r;
  assign o_crc_ok = (~crc_r == stored_crc_r);

  a_first_is_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_col_valid && i_col_tag.first |-> i_col_tag.payload && !i_col_tag.payload_last);

  a_crc_bytes_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      crc_valid |-> plain_tag_r.crc_bytes <= OC_COL_BYTES_W'(OC_COL_BYTES));

  a_short_column_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) crc_valid && short_r |-> crc_init);

endmodule
