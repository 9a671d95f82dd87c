module cel_precheck
  import cel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic       i_bcast_valid,
    input  cel_bcast_t i_bcast,
    output logic       o_bcast_ack,

    input logic [15:0] i_erased_threshold,
    input logic [15:0] i_skip_threshold,

    input  logic        i_job_valid,
    output logic        o_job_ready,
    input  cel_pc_job_t i_job,

    output logic           o_fb_req_valid,
    input  logic           i_fb_req_ready,
    output cel_fb_rd_req_t o_fb_req,
    input  logic           i_fb_valid,
    output logic           o_fb_ready,
    input  cel_fb_word_t   i_fb,

    output logic           o_result_valid,
    input  logic           i_result_ready,
    output cel_pc_result_t o_result,

    output logic                 o_copy_corrected,
    output logic                 o_copy_failed,
    output cel_fb_slot_t         o_copy_buffer,
    output logic [NUM_CODES-1:0] o_copy_bad
);

  localparam int unsigned CTX_DEPTH = 4;
  localparam int unsigned CTX_W = $clog2(CTX_DEPTH);
  localparam int unsigned CTX_COUNT_W = $clog2(CTX_DEPTH + 1);
  localparam int unsigned LANE_COUNT_W = $clog2(Z + 1);
  localparam logic [Z-1:0] LANE_ONE = 1;

  // cel_pc_popcount has two stages, so the accumulator shifters get two as well
  localparam int unsigned SHIFT_STAGES = 2;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    cel_fb_slot_t      buffer;
    logic [CODE_W-1:0] code;
    logic [COL_W-1:0]  kb;
    logic [COL_W-1:0]  last_payload_col;
    logic [Z_W-1:0]    last_payload_lanes;
    logic [15:0]       erased_threshold;
    logic [15:0]       skip_threshold;
  } ctx_t;

  typedef struct packed {
    logic                   ecc_fail;
    logic [PC_ONES_W-1:0]   ones;
    logic [PC_WEIGHT_W-1:0] weight;
  } stats_t;

  typedef struct packed {
    logic first;
    logic last;
    logic ecc_fail;
  } tag_t;

  // job contexts: allocated on accept, streamed in order, retired with the result
  ctx_t                                     ctx_r            [CTX_DEPTH];
  ctx_t                                     ctx_nxt          [CTX_DEPTH];
  logic           [       CTX_W-1:0]        alloc_r;
  logic           [       CTX_W-1:0]        alloc_nxt;
  logic           [       CTX_W-1:0]        stream_r;
  logic           [       CTX_W-1:0]        stream_nxt;
  logic           [       CTX_W-1:0]        retire_r;
  logic           [       CTX_W-1:0]        retire_nxt;
  logic           [ CTX_COUNT_W-1:0]        count_r;
  logic           [ CTX_COUNT_W-1:0]        count_nxt;
  logic           [ CTX_COUNT_W-1:0]        closing_r;
  logic           [ CTX_COUNT_W-1:0]        closing_nxt;
  logic           [ CTX_COUNT_W-1:0]        unstreamed_r;
  logic           [ CTX_COUNT_W-1:0]        unstreamed_nxt;
  logic                                     first_r;
  logic                                     first_nxt;

  // word stages, in step with the code copy
  logic                                     word_valid_r;
  logic           [           Z-1:0]        word_data_r;
  tag_t                                     word_tag_r;
  logic                                     fold_valid_r;
  logic           [           Z-1:0]        fold_data_r;
  tag_t                                     fold_tag_r;
  tag_t                                     fold_tag;

  // ones and frame totals
  logic           [   PC_ONES_W-1:0]        ones_r;
  logic           [   PC_ONES_W-1:0]        ones_nxt;
  logic                                     ecc_r;
  logic                                     ecc_nxt;
  logic                                     frame_end_r;
  logic                                     frame_end_nxt;
  logic           [   PC_ONES_W-1:0]        frame_ones_r;
  logic           [   PC_ONES_W-1:0]        frame_ones_nxt;
  logic                                     frame_ecc_r;
  logic                                     frame_ecc_nxt;

  cel_code_dims_t [   NUM_CODES-1:0]        dims;
  logic           [       COL_W-1:0]        job_kb;
  logic           [            15:0]        job_payload_cols;
  logic                                     take;
  logic                                     word_take;
  logic                                     result_take;
  logic           [           Z-1:0]        lane_mask;
  cel_col_word_t                            col_word;
  logic                                     code_error;
  logic                                     code_failed;
  cel_fb_slot_t                             code_buffer_r  [2];
  logic                                     code_corrected;
  logic                                     ones_valid;
  logic           [LANE_COUNT_W-1:0]        ones_count;
  tag_t                                     ones_tag;
  logic           [      MB_MAX-1:0][Z-1:0] rows;
  logic                                     acc_busy;
  logic                                     weight_busy;
  logic                                     weight_valid;
  stats_t                                   weight_stats;
  logic                                     stats_ready;
  logic                                     stats_valid;
  stats_t                                   stats;
  logic           [ CTX_COUNT_W-1:0]        stats_count;
  logic                                     erased;
  logic                                     skip;

  // job accept and frame buffer request
  assign job_kb = dims[i_job.code].nb - COL_W'(dims[i_job.code].mb);
  assign job_payload_cols = (i_job.payload_bits + 16'(Z - 1)) >> Z_W;

  assign o_fb_req_valid = i_job_valid && (32'(count_r) < CTX_DEPTH);
  assign o_job_ready = (32'(count_r) < CTX_DEPTH) && i_fb_req_ready;
  assign take = i_job_valid && o_job_ready;

  always_comb begin
    o_fb_req              = '0;
    o_fb_req.buffer       = i_job.buffer;
    o_fb_req.plane        = i_job.plane;
    o_fb_req.payload_bits = i_job.payload_bits;
    o_fb_req.kb           = job_kb;
    o_fb_req.mb           = dims[i_job.code].mb;
    o_fb_req.free_at_end  = 1'b0;
  end

  // Only the last word of a frame waits, and only while the previous frame is still being
  // weighed, which a legal frame never meets.
  assign o_fb_ready = !(i_fb.last && (closing_r != '0));
  assign word_take  = i_fb_valid && o_fb_ready;

  always_comb begin
    ctx_nxt        = ctx_r;
    alloc_nxt      = alloc_r;
    stream_nxt     = stream_r;
    retire_nxt     = retire_r;
    count_nxt      = count_r;
    closing_nxt    = closing_r;
    first_nxt      = first_r;
    unstreamed_nxt = unstreamed_r;

    if (take) begin
      unstreamed_nxt                      = unstreamed_nxt + 1'b1;
      ctx_nxt[alloc_r].slot               = i_job.slot;
      ctx_nxt[alloc_r].buffer             = i_job.buffer;
      ctx_nxt[alloc_r].code               = i_job.code;
      ctx_nxt[alloc_r].kb                 = job_kb;
      ctx_nxt[alloc_r].last_payload_col   = COL_W'(job_payload_cols - 1'b1);
      ctx_nxt[alloc_r].last_payload_lanes = i_job.payload_bits[Z_W-1:0];
      ctx_nxt[alloc_r].erased_threshold   = i_erased_threshold;
      ctx_nxt[alloc_r].skip_threshold     = i_skip_threshold;
      alloc_nxt                           = alloc_r + 1'b1;
    end

    if (word_take) begin
      first_nxt = i_fb.last;
      if (i_fb.last) begin
        stream_nxt = stream_r + 1'b1;
        unstreamed_nxt = unstreamed_nxt - 1'b1;
        closing_nxt = closing_nxt + 1'b1;
      end
    end

    if (weight_valid) begin
      closing_nxt = closing_nxt - 1'b1;
    end

    if (result_take) begin
      retire_nxt = retire_r + 1'b1;
    end

    if (take && !result_take) begin
      count_nxt = count_r + 1'b1;
    end else if (!take && result_take) begin
      count_nxt = count_r - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r <= '0;
      stream_r <= '0;
      retire_r <= '0;
      count_r <= '0;
      closing_r <= '0;
      unstreamed_r <= '0;
      first_r <= 1'b1;
    end else begin
      alloc_r <= alloc_nxt;
      stream_r <= stream_nxt;
      retire_r <= retire_nxt;
      count_r <= count_nxt;
      closing_r <= closing_nxt;
      unstreamed_r <= unstreamed_nxt;
      first_r <= first_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_r <= ctx_nxt;
  end

  // shortened lanes of the last payload column are not transmitted
  always_comb begin
    lane_mask = '1;
    if (i_fb.col < ctx_r[stream_r].kb) begin
      if (i_fb.col > ctx_r[stream_r].last_payload_col) begin
        lane_mask = '0;
      end else if ((i_fb.col == ctx_r[stream_r].last_payload_col) &&
                   (ctx_r[stream_r].last_payload_lanes != '0)) begin
        lane_mask = (LANE_ONE << ctx_r[stream_r].last_payload_lanes) - LANE_ONE;
      end
    end
  end

  // code column, two cycles behind the word so that its check has a stage of its own
  cel_code_colmem_ecc #(
      .RD_LATENCY(2)
  ) u_code (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_bcast_valid (i_bcast_valid),
      .i_bcast       (i_bcast),
      .o_bcast_ack   (o_bcast_ack),
      .i_rd_valid    (word_take),
      .i_rd_code     (ctx_r[stream_r].code),
      .i_rd_col      (i_fb.col),
      .o_rd_word     (col_word),
      .o_rd_error    (code_error),
      .o_rd_failed   (code_failed),
      .o_rd_corrected(code_corrected),
      .o_bad         (o_copy_bad),
      .o_dims        (dims)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
      fold_valid_r <= 1'b0;
    end else begin
      word_valid_r <= word_take;
      fold_valid_r <= word_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    word_data_r         <= i_fb.data & lane_mask;
    word_tag_r.first    <= first_r;
    word_tag_r.last     <= i_fb.last;
    word_tag_r.ecc_fail <= i_fb.ecc_fail;
    fold_data_r         <= word_data_r;
    fold_tag_r          <= word_tag_r;
  end

  // an uncorrectable code word fails the frame as a frame-buffer one does
  always_comb begin
    fold_tag          = fold_tag_r;
    fold_tag.ecc_fail = fold_tag_r.ecc_fail || code_error;
  end

  // syndrome rows
  cel_qc_accum #(
      .Z           (Z),
      .MB_MAX      (MB_MAX),
      .WEIGHT      (COL_WEIGHT_MAX),
      .SHIFT_STAGES(SHIFT_STAGES)
  ) u_accum (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(frame_end_r),
      .i_valid(fold_valid_r),
      .i_data (fold_data_r),
      .i_col  (col_word),
      .o_rows (rows),
      .o_busy (acc_busy)
  );

  // ones count, in step with the shifters
  cel_pc_popcount #(
      .WIDTH(Z),
      .TAG_W($bits(tag_t))
  ) u_ones (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(fold_valid_r),
      .i_data (fold_data_r),
      .i_tag  (fold_tag),
      .o_valid(ones_valid),
      .o_count(ones_count),
      .o_tag  (ones_tag)
  );

  // The rows hold the whole frame one cycle after its last column is folded in, which is the
  // cycle after ones_tag.last. The next frame's first fold lands no earlier, so the capture
  // pulse also clears the accumulator.
  always_comb begin
    ones_nxt       = ones_r;
    ecc_nxt        = ecc_r;
    frame_end_nxt  = 1'b0;
    frame_ones_nxt = frame_ones_r;
    frame_ecc_nxt  = frame_ecc_r;
    if (ones_valid) begin
      ones_nxt = (ones_tag.first ? '0 : ones_r) + PC_ONES_W'(ones_count);
      ecc_nxt  = (ones_tag.first ? 1'b0 : ecc_r) || ones_tag.ecc_fail;
      if (ones_tag.last) begin
        frame_end_nxt  = 1'b1;
        frame_ones_nxt = ones_nxt;
        frame_ecc_nxt  = ecc_nxt;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_end_r <= 1'b0;
    end else begin
      frame_end_r <= frame_end_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ones_r       <= ones_nxt;
    ecc_r        <= ecc_nxt;
    frame_ones_r <= frame_ones_nxt;
    frame_ecc_r  <= frame_ecc_nxt;
  end

  cel_pc_weight u_weight (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_n),
      .i_capture (frame_end_r),
      .i_rows    (rows),
      .i_ones    (frame_ones_r),
      .i_ecc_fail(frame_ecc_r),
      .o_busy    (weight_busy),
      .o_valid   (weight_valid),
      .o_weight  (weight_stats.weight),
      .o_ones    (weight_stats.ones),
      .o_ecc_fail(weight_stats.ecc_fail)
  );

  cel_fifo #(
      .WIDTH($bits(stats_t)),
      .DEPTH(CTX_DEPTH)
  ) u_stats (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(weight_valid),
      .o_ready(stats_ready),
      .i_data (weight_stats),
      .o_valid(stats_valid),
      .i_ready(i_result_ready),
      .o_data (stats),
      .o_count(stats_count)
  );

  // verdict, erased first
  assign erased = (ctx_r[retire_r].erased_threshold != '0) &&
      (32'(stats.ones) >= 32'(ctx_r[retire_r].erased_threshold));
  assign skip = (ctx_r[retire_r].skip_threshold != '0) &&
      (32'(stats.weight) >= 32'(ctx_r[retire_r].skip_threshold));

  always_comb begin
    o_result          = '0;
    o_result.slot     = ctx_r[retire_r].slot;
    o_result.buffer   = ctx_r[retire_r].buffer;
    o_result.ecc_fail = stats.ecc_fail;
    o_result.ones     = stats.ones;
    o_result.weight   = stats.weight;
    if (erased) begin
      o_result.verdict = PC_ERASED;
    end else if (stats.weight == '0) begin
      o_result.verdict = PC_BYPASS;
    end else if (skip) begin
      o_result.verdict = PC_SKIP;
    end else begin
      o_result.verdict = PC_DECODE;
    end
  end

  assign o_result_valid = stats_valid;
  assign result_take = o_result_valid && i_result_ready;

  // code-copy events, with the frame-buffer slot of the frame whose column was read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_copy_corrected <= 1'b0;
      o_copy_failed    <= 1'b0;
    end else begin
      o_copy_corrected <= code_corrected;
      o_copy_failed    <= code_failed;
    end
  end

  always_ff @(posedge i_clk) begin
    code_buffer_r[0] <= ctx_r[stream_r].buffer;
    code_buffer_r[1] <= code_buffer_r[0];
    o_copy_buffer    <= code_buffer_r[1];
  end

  a_word_has_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fb_valid |-> unstreamed_r != '0);

  a_stats_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) weight_valid |-> stats_ready);

  a_stats_per_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) stats_count <= count_r);

  a_idle_without_jobs :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      count_r == '0 |-> !acc_busy && !weight_busy && !word_valid_r && !fold_valid_r);

  a_job_code_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> 32'(dims[i_job.code].mb) >= MB_MIN && 32'(job_payload_cols) <= 32'(job_kb));

  a_result_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && !i_result_ready |=> o_result_valid && $stable(
      o_result
  ));

endmodule
