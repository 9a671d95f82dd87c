module cel_oc_syndrome
  import cel_pkg::*;
  import cel_oc_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_bcast_valid,
    input  cel_bcast_t                      i_bcast,
    output logic                            o_bcast_ack,
    output cel_code_dims_t [ NUM_CODES-1:0] o_dims,
    input  logic                            i_col_rd_valid,
    input  logic           [    CODE_W-1:0] i_col_rd_code,
    input  logic           [     COL_W-1:0] i_col_rd_col,
    input  logic                            i_col_valid,
    input  logic           [         Z-1:0] i_col_data,
    input  cel_oc_tag_t                     i_col_tag,
    output logic                            o_syndrome_valid,
    output logic           [OC_FRAME_W-1:0] o_syndrome_frame,
    output logic                            o_syndrome_zero,
    output logic                            o_syndrome_ecc,
    output logic                            o_copy_corrected,
    output logic                            o_copy_failed,
    output logic           [OC_FRAME_W-1:0] o_copy_frame,
    output logic           [ NUM_CODES-1:0] o_copy_bad
);

  localparam int unsigned QUAD_BITS = 32;
  localparam int unsigned TAKE_DELAY = OC_ACCUM_STAGES + 1;

  cel_col_word_t                              col_word;
  logic          [              Z-1:0]        masked;
  logic          [         MB_MAX-1:0][Z-1:0] rows;
  logic                                       unused_busy;
  logic                                       unused_tag;
  logic                                       col_error;
  logic                                       col_failed;
  logic                                       col_corrected;
  logic                                       frame_error;
  logic                                       frame_error_r;

  // stage 2: column with its shortened lanes cleared
  logic                                       masked_valid_r;
  logic          [              Z-1:0]        masked_r;
  logic                                       masked_first_r;
  logic                                       masked_last_r;
  logic          [     OC_FRAME_W-1:0]        masked_frame_r;

  // markers travelling with the column through the accumulator
  logic          [OC_ACCUM_STAGES-1:0]        first_delay_r;
  logic          [     TAKE_DELAY-1:0]        last_delay_r;
  logic          [     OC_FRAME_W-1:0]        frame_delay_r  [TAKE_DELAY];
  logic          [     TAKE_DELAY-1:0]        error_delay_r;

  // rows taken after the last fold of a frame
  logic          [         MB_MAX-1:0]        row_set_r;
  logic                                       done_r;
  logic          [     OC_FRAME_W-1:0]        done_frame_r;
  logic                                       done_error_r;

  cel_code_colmem_ecc #(
      .RD_LATENCY(OC_COLMEM_LATENCY)
  ) u_colmem (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bcast_valid (i_bcast_valid),
      .i_bcast       (i_bcast),
      .o_bcast_ack   (o_bcast_ack),
      .i_rd_valid    (i_col_rd_valid),
      .i_rd_code     (i_col_rd_code),
      .i_rd_col      (i_col_rd_col),
      .o_rd_word     (col_word),
      .o_rd_error    (col_error),
      .o_rd_failed   (col_failed),
      .o_rd_corrected(col_corrected),
      .o_bad         (o_copy_bad),
      .o_dims        (o_dims)
  );

  assign unused_tag = ^i_col_tag;

  // lanes past the crc of the last payload column are shortened and taken as zero
  always_comb begin
    masked = i_col_data;
    if (i_col_tag.payload_last) begin
      for (int unsigned q = 0; q < OC_QUADS; q++) begin
        if (OC_QUAD_W'(q) > i_col_tag.crc_quad) begin
          masked[q*QUAD_BITS+:QUAD_BITS] = '0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      masked_valid_r <= 1'b0;
    end else begin
      masked_valid_r <= i_col_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    masked_r <= masked;
    masked_first_r <= i_col_tag.first;
    masked_last_r <= i_col_tag.last;
    masked_frame_r <= i_col_tag.frame;
  end

  // The accumulator folds a column OC_ACCUM_STAGES cycles after it enters. The clear meets the
  // first column of a frame there, and the rows are taken one cycle after the last fold, which
  // is the cycle of the next frame's first fold when frames follow without a gap.
  cel_qc_accum #(
      .Z           (Z),
      .MB_MAX      (MB_MAX),
      .WEIGHT      (COL_WEIGHT_MAX),
      .SHIFT_STAGES(OC_ACCUM_STAGES)
  ) u_accum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(first_delay_r[OC_ACCUM_STAGES-1]),
      .i_valid(masked_valid_r),
      .i_data (masked_r),
      .i_col  (col_word),
      .o_rows (rows),
      .o_busy (unused_busy)
  );

  // uncorrectable code words of the frame, in step with its last column
  assign frame_error = (!masked_first_r && frame_error_r) || col_error;

  always_ff @(posedge i_clk) begin
    if (masked_valid_r) begin
      frame_error_r <= frame_error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_delay_r <= '0;
      last_delay_r  <= '0;
      done_r        <= 1'b0;
    end else begin
      first_delay_r <= {first_delay_r[OC_ACCUM_STAGES-2:0], masked_valid_r && masked_first_r};
      last_delay_r  <= {last_delay_r[TAKE_DELAY-2:0], masked_valid_r && masked_last_r};
      error_delay_r <= {error_delay_r[TAKE_DELAY-2:0], frame_error};
      done_r        <= last_delay_r[TAKE_DELAY-1];
    end
  end

  always_ff @(posedge i_clk) begin
    frame_delay_r[0] <= masked_frame_r;
    for (int unsigned s = 1; s < TAKE_DELAY; s++) begin
      frame_delay_r[s] <= frame_delay_r[s-1];
    end
    if (last_delay_r[TAKE_DELAY-1]) begin
      for (int unsigned r = 0; r < MB_MAX; r++) begin
        row_set_r[r] <= |rows[r];
      end
      done_frame_r <= frame_delay_r[TAKE_DELAY-1];
      done_error_r <= error_delay_r[TAKE_DELAY-1];
    end
  end

  assign o_syndrome_valid = done_r;
  assign o_syndrome_frame = done_frame_r;
  assign o_syndrome_zero  = (row_set_r == '0);
  assign o_syndrome_ecc   = done_error_r;


  // code-copy events, with the frame of the column that read the word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_copy_corrected <= 1'b0;
      o_copy_failed    <= 1'b0;
    end else begin
      o_copy_corrected <= col_corrected;
      o_copy_failed    <= col_failed;
    end
  end

  always_ff @(posedge i_clk) begin
    o_copy_frame <= masked_frame_r;
  end

  a_col_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) masked_valid_r |-> col_word[0].valid);

  a_first_not_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      masked_valid_r && masked_first_r |-> !masked_last_r);

endmodule
