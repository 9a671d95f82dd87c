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

  logic         [         Z-1:0] plain;

  // stage 2: plain column
  logic                          plain_valid_r;
  logic         [         Z-1:0] plain_r;
  cel_oc_tag_t                   plain_tag_r;
  logic         [         Z-1:0] previous_r;
  logic         [       2*Z-1:0] pair;
  logic         [         Z-1:0] aligned;
  logic                          unused_tag;

  // running crc
  logic                          crc_init;
  logic         [     CRC_W-1:0] crc;

  // stage 3: write beat and crc check
  logic                          beat_valid_r;
  cel_oc_beat_t                  beat_r;
  cel_oc_beat_t                  beat_nxt;
  logic                          check_r;
  logic         [OC_FRAME_W-1:0] check_frame_r;
  logic         [          31:0] stored_crc_r;

  // stage 4: crc compare
  logic                          compare_r;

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

  cel_crc32c #(
      .W(Z)
  ) u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_init (crc_init),
      .i_valid(plain_valid_r),
      .i_data (plain_r),
      .i_bytes(plain_tag_r.crc_bytes),
      .o_crc  (crc)
  );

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
  assign o_crc_ok = (crc == stored_crc_r);

  a_first_is_payload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_col_valid && i_col_tag.first |-> i_col_tag.payload && !i_col_tag.payload_last);

endmodule
