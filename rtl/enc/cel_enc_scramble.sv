module cel_enc_scramble
  import cel_pkg::*;
  import cel_enc_pkg::*;
(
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

  localparam int unsigned CRC_W = 32;

  logic                          mid_valid_r;
  logic             [     Z-1:0] mid_data_r;
  cel_enc_col_tag_t              mid_tag_r;
  logic                          late_valid_r;
  logic             [     Z-1:0] late_data_r;
  cel_enc_col_tag_t              late_tag_r;
  logic                          out_valid_r;
  logic             [     Z-1:0] out_data_r;
  logic             [     Z-1:0] out_data_nxt;
  cel_enc_col_tag_t              out_tag_r;

  logic                          crc_init;
  logic             [ CRC_W-1:0] crc;

  cel_page_t                     load_page;
  logic             [     Z-1:0] scrambled;
  logic             [LANE_W-1:0] tail_lanes;

  // crc over unscrambled data and metadata, restarted by each frame's first column
  assign crc_init = i_col_valid && i_col_tag.first;

  cel_crc32c #(
      .W(Z)
  ) u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_init (crc_init),
      .i_valid(i_col_valid),
      .i_data (i_col_data),
      .i_bytes(i_col_crc_bytes),
      .o_crc  (crc)
  );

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

  a_tail_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      late_valid_r && late_tag_r.tail |-> tail_lanes != '0 && 32'(tail_lanes) <= LANES);

  a_first_not_tail :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_col_valid && i_col_tag.first |-> !i_col_tag.tail);

endmodule
