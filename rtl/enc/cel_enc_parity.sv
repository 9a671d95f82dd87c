module cel_enc_parity
  import cel_pkg::*;
  import cel_enc_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  cel_enc_ctx_t     [NUM_CTX-1:0] i_ctx,
    input  logic                           i_col_valid,
    input  logic             [      Z-1:0] i_col_data,
    input  cel_enc_col_tag_t               i_col_tag,
    input  cel_col_word_t                  i_col_word,
    output logic                           o_pay_wr_valid,
    output cel_enc_buf_wr_t                o_pay_wr,
    output logic                           o_par_wr_valid,
    output cel_enc_buf_wr_t                o_par_wr,
    output logic                           o_commit_valid,
    output cel_enc_commit_t                o_commit
);

  localparam int unsigned STEP_W = MB_W;

  logic            [      MB_MAX-1:0][Z-1:0] rows;
  logic            [ACCUM_STAGES-1:0]        first_dly_r;
  logic            [  ACCUM_STAGES:0]        tail_dly_r;
  logic                                      snap;
  logic                                      accum_busy;

  // frame being finished
  cel_enc_commit_t                           fin_r;
  logic            [        MB_W-1:0]        fin_mb_r;
  logic            [         Z_W-1:0]        fin_shift_a_r;
  logic            [       ROW_W-1:0]        fin_row_mid_r;
  logic            [      LANE_W-1:0]        fin_lanes_r;
  logic            [  BUF_ADDR_W-1:0]        fin_base_r;

  // back-substitution
  logic                                      run_r;
  logic                                      run_nxt;
  logic            [      STEP_W-1:0]        step_r;
  logic            [      STEP_W-1:0]        step_nxt;
  logic            [      MB_MAX-1:0][Z-1:0] lambda_r;
  logic            [      MB_MAX-1:0][Z-1:0] lambda_nxt;
  logic            [           Z-1:0]        parity_r;
  logic            [           Z-1:0]        parity_nxt;
  logic            [           Z-1:0]        p0_r;
  logic            [           Z-1:0]        p0_nxt;
  logic            [           Z-1:0]        residue_r;
  logic            [           Z-1:0]        residue_nxt;
  logic            [           Z-1:0]        p0_sum;
  logic            [           Z-1:0]        p0_rotated;
  logic                                      p0_rotated_valid;
  logic            [           Z-1:0]        word_low;
  logic            [           Z-1:0]        word_high;
  logic                                      last_step;

  // lambda accumulation, one payload column a cycle
  cel_qc_accum #(
      .Z           (Z),
      .MB_MAX      (MB_MAX),
      .WEIGHT      (COL_WEIGHT_MAX),
      .SHIFT_STAGES(ACCUM_STAGES)
  ) u_accum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(first_dly_r[ACCUM_STAGES-1]),
      .i_valid(i_col_valid),
      .i_data (i_col_data),
      .i_col  (i_col_word),
      .o_rows (rows),
      .o_busy (accum_busy)
  );

  // The accumulator folds a column ACCUM_STAGES cycles after it enters. The clear is timed to
  // meet the first column of a frame there, and the rows are taken one cycle after the tail
  // has folded, so frames follow each other without a gap.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      first_dly_r <= '0;
      tail_dly_r  <= '0;
    end else begin
      first_dly_r <= ACCUM_STAGES'({first_dly_r, i_col_valid && i_col_tag.first});
      tail_dly_r  <= (ACCUM_STAGES + 1)'({tail_dly_r, i_col_valid && i_col_tag.tail});
    end
  end

  assign snap = tail_dly_r[ACCUM_STAGES];

  // payload columns go straight to the buffer, the tail waits for parity block 0
  assign o_pay_wr_valid = i_col_valid && !i_col_tag.tail;

  always_comb begin
    o_pay_wr       = '0;
    o_pay_wr.ctx   = i_col_tag.ctx;
    o_pay_wr.frame = i_col_tag.frame;
    o_pay_wr.addr  = i_col_tag.col;
    o_pay_wr.data  = i_col_data;
  end

  // frame parameters, taken with the tail
  always_ff @(posedge i_clk) begin
    if (i_col_valid && i_col_tag.tail) begin
      fin_r.ctx     <= i_col_tag.ctx;
      fin_r.frame   <= i_col_tag.frame;
      fin_r.err     <= i_col_tag.err;
      fin_mb_r      <= i_ctx[i_col_tag.ctx].mb;
      fin_shift_a_r <= i_ctx[i_col_tag.ctx].shift_a[Z_W-1:0];
      fin_row_mid_r <= i_ctx[i_col_tag.ctx].row_mid;
      fin_lanes_r   <= i_ctx[i_col_tag.ctx].tail_lanes;
      fin_base_r    <= i_col_tag.col;
    end
  end

  // p0 is the sum of all rows, and P^a p0 is ready one cycle later for p1
  always_comb begin
    p0_sum = '0;
    for (int unsigned r = 0; r < MB_MAX; r++) begin
      p0_sum = p0_sum ^ rows[r];
    end
  end

  cel_circ_shift #(
      .LANES  (Z),
      .LANE_W (1),
      .STAGES (1),
      .INVERSE(1'b0)
  ) u_rotate (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(snap),
      .i_shift(fin_shift_a_r),
      .i_data (p0_sum),
      .o_valid(p0_rotated_valid),
      .o_data (p0_rotated)
  );

  // Transmitted parity follows the payload without a gap, so each block is split at the
  // payload's end: its low part fills the current word and its high part starts the next.
  always_comb begin
    word_low  = '0;
    word_high = parity_r;
    for (int unsigned l = 1; l < LANES; l++) begin
      if (32'(fin_lanes_r) == l) begin
        word_low  = parity_r << (l * LANE_BITS);
        word_high = parity_r >> (Z - l * LANE_BITS);
      end
    end
  end

  assign last_step = (step_r == fin_mb_r);

  always_comb begin
    run_nxt     = run_r;
    step_nxt    = step_r;
    lambda_nxt  = lambda_r;
    parity_nxt  = parity_r;
    p0_nxt      = p0_r;
    residue_nxt = residue_r;

    if (snap) begin
      run_nxt    = 1'b1;
      step_nxt   = '0;
      lambda_nxt = rows;
      parity_nxt = p0_sum;
      p0_nxt     = p0_sum;
    end else if (run_r) begin
      step_nxt    = step_r + 1'b1;
      residue_nxt = word_high;
      lambda_nxt  = lambda_r >> Z;
      if (step_r == '0) begin
        parity_nxt = lambda_r[0] ^ p0_rotated;
      end else begin
        parity_nxt = parity_r ^ lambda_r[0];
        if (step_r == STEP_W'(fin_row_mid_r)) begin
          parity_nxt = parity_nxt ^ p0_r;
        end
      end
      if (last_step) begin
        run_nxt = 1'b0;
      end
    end

    if (i_col_valid && i_col_tag.tail) begin
      residue_nxt = i_col_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= 1'b0;
    end else begin
      run_r <= run_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    step_r    <= step_nxt;
    lambda_r  <= lambda_nxt;
    parity_r  <= parity_nxt;
    p0_r      <= p0_nxt;
    residue_r <= residue_nxt;
  end

  // words pc-1 .. pc-1+mb of the transmitted frame
  assign o_par_wr_valid = run_r;

  always_comb begin
    o_par_wr       = '0;
    o_par_wr.ctx   = fin_r.ctx;
    o_par_wr.frame = fin_r.frame;
    o_par_wr.addr  = fin_base_r + BUF_ADDR_W'(step_r);
    o_par_wr.data  = last_step ? residue_r : (residue_r | word_low);
  end

  assign o_commit_valid = run_r && last_step;
  assign o_commit = fin_r;

  // a tail still inside the accumulator keeps it busy
  a_tail_in_accum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tail_dly_r[ACCUM_STAGES-1:0] != '0 |-> accum_busy);

  a_rotate_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      run_r && step_r == '0 |-> p0_rotated_valid);

  a_frames_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) snap |-> !run_r);

  a_tail_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_col_valid && i_col_tag.tail |-> !run_r && tail_dly_r == '0);

endmodule
