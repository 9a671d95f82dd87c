module cel_t2_frame
  import cel_pkg::*;
  import cel_t2_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic           [   ITER_W-1:0] i_iter_limit,
    input logic           [  RELAX_W-1:0] i_relax_m,
    input logic           [   NORM_W-1:0] i_norm,
    input cel_code_dims_t [NUM_CODES-1:0] i_dims,

    input  logic             i_load_valid,
    output logic             o_load_ready,
    input  cel_t2_job_t      i_load_job,
    input  cel_fb_llr_word_t i_load_word,

    input logic              i_stop,
    input logic [SLOT_W-1:0] i_stop_slot,

    output logic           o_result_valid,
    input  logic           i_result_ready,
    output cel_t2_result_t o_result,

    output logic              o_unload_valid,
    input  logic              i_unload_ready,
    output logic [ COL_W-1:0] o_unload_col,
    output logic [     Z-1:0] o_unload_data,
    output logic              o_unload_last,
    output logic [SLOT_W-1:0] o_unload_slot,
    output logic              o_unload_ecc_fail,

    output logic o_busy,
    output logic o_decoding,

    output logic              o_start,
    output logic [  MB_W-1:0] o_mb,
    output logic [ COL_W-1:0] o_kb,
    output logic [ COL_W-1:0] o_pc,
    output logic              o_tail,
    output logic [ITER_W-1:0] o_limit,
    output logic              o_stop_decode,
    input  logic              i_done,
    input  logic              i_converged,
    input  logic              i_stopped,
    input  logic              i_ecc_fail,
    input  logic [ITER_W-1:0] i_iterations,

    output logic [ CODE_W-1:0] o_code,
    output logic               o_relaxed,
    output logic [RELAX_W-1:0] o_relax_m,
    output logic [ NORM_W-1:0] o_norm,
    output logic [      Z-1:0] o_tail_mask,

    output logic                   o_load_we,
    output logic [BANK_ADDR_W-1:0] o_load_addr,
    output logic                   o_load_bank,
    output logic [    Z*APP_W-1:0] o_load_app,
    output logic [          Z-1:0] o_load_hard,

    output logic [      SLOTS-1:0]              o_app_re,
    output logic [BANK_ADDR_W-1:0]              o_app_raddr,
    input  logic [      SLOTS-1:0][Z*APP_W-1:0] i_app_rdata,
    input  logic [      SLOTS-1:0]              i_app_double,
    output logic                                o_hard_re,
    input  logic [      SLOTS-1:0][      Z-1:0] i_hard_rdata,
    input  logic [      SLOTS-1:0]              i_hard_double
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = Z / CHUNK_W;
  localparam int unsigned CHUNK_COUNT_W = $clog2(CHUNK_W + 1);
  localparam int unsigned SCAN_TAIL = 5;
  localparam int unsigned UNLOAD_DEPTH = 5;
  localparam int unsigned UNLOAD_LATENCY = 3;
  localparam int unsigned UNLOAD_W = COL_W + Z + 2;
  localparam int unsigned UNLOAD_COUNT_W = $clog2(UNLOAD_DEPTH + 1);

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LOAD,
    ST_START,
    ST_DECODE,
    ST_SCAN,
    ST_RESULT,
    ST_UNLOAD
  } state_e;

  state_e                                                             state_r;
  state_e                                                             state_nxt;
  cel_t2_job_t                                                        job_r;
  logic                                                               load_ecc_r;
  logic                                                               load_ecc_nxt;
  logic                                                               stop_r;
  logic                                                               stop_nxt;
  logic                                                               decoded_r;
  logic                                                               decoded_nxt;
  logic           [       RELAX_W-1:0]                                relax_m_r;
  logic           [        NORM_W-1:0]                                norm_r;

  // frame geometry
  logic           [         COL_W-1:0]                                pc;
  logic           [           Z_W-1:0]                                tail_lanes;
  logic           [             Z-1:0]                                tail_mask;
  logic           [          MB_W-1:0]                                mb;
  logic           [         COL_W-1:0]                                nb;
  logic           [         COL_W-1:0]                                kb;

  // load
  logic                                                               take;
  logic                                                               word_valid_r;
  logic           [         COL_W-1:0]                                word_col_r;
  logic           [             Z-1:0][ LLR_W-1:0]                    word_llr_r;

  // scan
  logic           [   BANK_ADDR_W-1:0]                                scan_addr_r;
  logic           [   BANK_ADDR_W-1:0]                                scan_addr_nxt;
  logic                                                               scan_issue;
  logic           [     SCAN_TAIL-1:0]                                scan_valid_r;
  logic           [   BANK_ADDR_W-1:0]                                scan_addr_d1_r;
  logic           [   BANK_ADDR_W-1:0]                                scan_addr_d2_r;
  logic           [   BANK_ADDR_W-1:0]                                scan_addr_d3_r;
  logic           [         SLOTS-1:0]                                scan_active;
  logic           [         SLOTS-1:0][CHUNKS-1:0][CHUNK_COUNT_W-1:0] up_chunk_r;
  logic           [         SLOTS-1:0][CHUNKS-1:0][CHUNK_COUNT_W-1:0] down_chunk_r;
  logic           [       COUNT_W-1:0]                                up_sum;
  logic           [       COUNT_W-1:0]                                down_sum;
  logic           [       COUNT_W-1:0]                                count_up_r;
  logic           [       COUNT_W-1:0]                                count_down_r;
  logic                                                               scan_ecc_r;
  logic                                                               scan_ecc_nxt;
  logic                                                               scan_issued_r;
  logic                                                               scan_issued_nxt;

  // unload
  logic           [         COL_W-1:0]                                unload_col_r;
  logic           [         COL_W-1:0]                                unload_col_nxt;
  logic                                                               unload_issued_r;
  logic                                                               unload_issued_nxt;
  logic                                                               unload_issue;
  logic                                                               unload_last;
  logic           [UNLOAD_LATENCY-1:0]                                unload_valid_r;
  logic           [UNLOAD_LATENCY-1:0][ COL_W-1:0]                    unload_col_d_r;
  logic           [UNLOAD_LATENCY-1:0]                                unload_last_d_r;
  logic                                                               fifo_ready;
  logic           [      UNLOAD_W-1:0]                                fifo_in;
  logic           [      UNLOAD_W-1:0]                                fifo_out;
  logic           [UNLOAD_COUNT_W-1:0]                                fifo_count;
  logic                                                               unload_take;

  cel_t2_result_t                                                     result_r;
  cel_t2_result_t                                                     result_nxt;

  // frame geometry from the context and the code
  assign pc           = COL_W'((32'(job_r.payload_bits) + Z - 1) >> Z_W);
  assign tail_lanes   = job_r.payload_bits[Z_W-1:0];
  assign mb           = i_dims[job_r.code].mb;
  assign nb           = i_dims[job_r.code].nb;
  assign kb           = nb - COL_W'(mb);

  // lanes at and above the payload end of the last payload column
  assign tail_mask    = (tail_lanes == '0) ? '0 : ~((Z'(1) << tail_lanes) - Z'(1));

  // load, one column a cycle, written the cycle after it is taken
  assign o_load_ready = (state_r == ST_IDLE || state_r == ST_LOAD);
  assign take         = i_load_valid && o_load_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_valid_r <= 1'b0;
    end else begin
      word_valid_r <= take;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take) begin
      word_col_r <= i_load_word.col;
      word_llr_r <= i_load_word.llr;
    end
    if (take && state_r == ST_IDLE) begin
      job_r <= i_load_job;
    end
  end

  assign o_load_we   = word_valid_r;
  assign o_load_addr = BANK_ADDR_W'(word_col_r >> 1);
  assign o_load_bank = word_col_r[0];

  for (genvar l = 0; l < Z; l++) begin : g_load
    logic [LLR_W-1:0] llr;
    logic             shortened;

    assign llr = word_llr_r[l];
    assign shortened = (word_col_r + 1'b1 == pc) && tail_mask[l];

    assign o_load_app[l*APP_W+:APP_W] = shortened ? APP_MAX
                                       : (llr == LLR_W'(8)) ? -APP_W'(7)
                                       : APP_W'(signed'(llr));

    assign o_load_hard[l] = !shortened && llr[LLR_W-1];
  end

  // frame control
  always_comb begin
    state_nxt    = state_r;
    load_ecc_nxt = load_ecc_r;
    stop_nxt     = stop_r;
    decoded_nxt  = decoded_r;
    result_nxt   = result_r;

    case (state_r)
      ST_IDLE: begin
        if (take) begin
          state_nxt    = i_load_word.last ? ST_START : ST_LOAD;
          load_ecc_nxt = i_load_word.ecc_fail;
          stop_nxt     = i_stop && (i_stop_slot == i_load_job.slot);
          decoded_nxt  = 1'b0;
        end
      end

      ST_LOAD: begin
        if (take) begin
          load_ecc_nxt = load_ecc_r || i_load_word.ecc_fail;
          if (i_load_word.last) begin
            state_nxt = ST_START;
          end
        end
        if (i_stop && i_stop_slot == job_r.slot) begin
          stop_nxt = 1'b1;
        end
      end

      ST_START: begin
        if (i_stop && i_stop_slot == job_r.slot) begin
          stop_nxt = 1'b1;
        end
        if (load_ecc_r || stop_nxt) begin
          state_nxt = ST_RESULT;
        end else begin
          state_nxt   = ST_DECODE;
          decoded_nxt = 1'b1;
        end
      end

      ST_DECODE: begin
        if (i_done) begin
          state_nxt = (i_stopped || i_ecc_fail) ? ST_RESULT : ST_SCAN;
        end
      end

      ST_SCAN: begin
        if (scan_issued_r && scan_valid_r == '0) begin
          state_nxt = ST_RESULT;
        end
      end

      ST_RESULT: begin
        if (i_result_ready) begin
          state_nxt = ST_UNLOAD;
        end
      end

      ST_UNLOAD: begin
        if (unload_take && o_unload_last) begin
          state_nxt = ST_IDLE;
        end
      end

      default: state_nxt = ST_IDLE;
    endcase

    // result fields
    result_nxt.slot = job_r.slot;
    result_nxt.load_ecc_fail = load_ecc_r;
    result_nxt.stopped = stop_nxt || (decoded_r && i_stopped);
    result_nxt.ecc_fail = decoded_r && (i_ecc_fail || scan_ecc_r);
    result_nxt.converged      = !result_nxt.stopped && !result_nxt.ecc_fail && !load_ecc_r &&
                                decoded_r && i_converged;
    result_nxt.iterations = decoded_r ? i_iterations : '0;
    result_nxt.corrected_0to1 = '0;
    result_nxt.corrected_1to0 = '0;
    if (!result_nxt.stopped && !result_nxt.ecc_fail && !load_ecc_r) begin
      result_nxt.corrected_0to1 = count_up_r;
      result_nxt.corrected_1to0 = count_down_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= ST_IDLE;
      load_ecc_r <= 1'b0;
      stop_r     <= 1'b0;
      decoded_r  <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      load_ecc_r <= load_ecc_nxt;
      stop_r     <= stop_nxt;
      decoded_r  <= decoded_nxt;
    end
  end

  // the result is formed on the way into ST_RESULT and held there
  always_ff @(posedge i_clk) begin
    if (state_r != ST_RESULT) begin
      result_r <= result_nxt;
    end
  end

  // registers are sampled when the decode starts
  always_ff @(posedge i_clk) begin
    if (state_r == ST_START) begin
      relax_m_r <= i_relax_m;
      norm_r    <= i_norm;
    end
  end

  assign o_start       = (state_r == ST_START) && !load_ecc_r && !stop_nxt;
  assign o_mb          = mb;
  assign o_kb          = kb;
  assign o_pc          = pc;
  assign o_tail        = (tail_lanes != '0);
  assign o_limit       = i_iter_limit;
  assign o_stop_decode = (state_r == ST_DECODE) && i_stop && (i_stop_slot == job_r.slot);
  assign o_code        = job_r.code;
  assign o_relaxed     = job_r.relaxed;
  assign o_relax_m     = relax_m_r;
  assign o_norm        = norm_r;
  assign o_tail_mask   = tail_mask;
  assign o_decoding    = (state_r == ST_DECODE);
  assign o_busy        = (state_r != ST_IDLE);

  // count scan, two columns a cycle
  assign scan_issue    = (state_r == ST_SCAN) && !scan_issued_r;

  always_comb begin
    scan_addr_nxt   = scan_addr_r;
    scan_issued_nxt = scan_issued_r;
    if (state_r == ST_DECODE) begin
      scan_addr_nxt   = '0;
      scan_issued_nxt = 1'b0;
    end else if (scan_issue) begin
      scan_addr_nxt = scan_addr_r + 1'b1;
      if ((COL_W'(scan_addr_r) << 1) + COL_W'(2) >= nb) begin
        scan_issued_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      scan_valid_r  <= '0;
      scan_issued_r <= 1'b0;
      scan_ecc_r    <= 1'b0;
      scan_addr_r   <= '0;
    end else begin
      scan_valid_r  <= {scan_valid_r[SCAN_TAIL-2:0], scan_issue};
      scan_issued_r <= scan_issued_nxt;
      scan_ecc_r    <= scan_ecc_nxt;
      scan_addr_r   <= scan_addr_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    scan_addr_d1_r <= scan_addr_r;
    scan_addr_d2_r <= scan_addr_d1_r;
    scan_addr_d3_r <= scan_addr_d2_r;
  end

  // stage 3: active columns, ones counted per chunk
  for (genvar s = 0; s < SLOTS; s++) begin : g_scan
    logic [COL_W-1:0] col;
    logic [    Z-1:0] decision;

    assign col            = {scan_addr_d3_r, 1'(s)};
    assign scan_active[s] = scan_valid_r[2] && ((col < pc) || ((col >= kb) && (col < nb)));

    for (genvar l = 0; l < Z; l++) begin : g_bit
      assign decision[l] = i_app_rdata[s][l*APP_W+APP_W-1];
    end

    for (genvar c = 0; c < CHUNKS; c++) begin : g_chunk
      always_ff @(posedge i_clk) begin
        up_chunk_r[s][c] <= scan_active[s] ? CHUNK_COUNT_W'($countones(
            decision[c*CHUNK_W+:CHUNK_W] & ~i_hard_rdata[s][c*CHUNK_W+:CHUNK_W]
        )) : '0;
        down_chunk_r[s][c] <= scan_active[s] ? CHUNK_COUNT_W'($countones(
            ~decision[c*CHUNK_W+:CHUNK_W] & i_hard_rdata[s][c*CHUNK_W+:CHUNK_W]
        )) : '0;
      end
    end
  end

  // stage 4: sums into the counts
  always_comb begin
    up_sum   = '0;
    down_sum = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      for (int unsigned c = 0; c < CHUNKS; c++) begin
        up_sum   = up_sum + COUNT_W'(up_chunk_r[s][c]);
        down_sum = down_sum + COUNT_W'(down_chunk_r[s][c]);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ST_DECODE) begin
      count_up_r   <= '0;
      count_down_r <= '0;
    end else if (scan_valid_r[3]) begin
      count_up_r   <= count_up_r + up_sum;
      count_down_r <= count_down_r + down_sum;
    end
  end

  always_comb begin
    scan_ecc_nxt = scan_ecc_r;
    if (state_r == ST_DECODE) begin
      scan_ecc_nxt = 1'b0;
    end
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (scan_active[s] && (i_app_double[s] || i_hard_double[s])) begin
        scan_ecc_nxt = 1'b1;
      end
    end
  end

  // unload, payload columns and then parity columns
  assign unload_issue = (state_r == ST_UNLOAD) && !unload_issued_r &&
      (32'(fifo_count) + 32'($countones(
      unload_valid_r
  )) < UNLOAD_DEPTH);
  assign unload_last = (unload_col_r + 1'b1 == nb);

  always_comb begin
    unload_col_nxt    = unload_col_r;
    unload_issued_nxt = unload_issued_r;
    if (state_r == ST_RESULT) begin
      unload_col_nxt    = (pc == '0) ? kb : '0;
      unload_issued_nxt = 1'b0;
    end else if (unload_issue) begin
      unload_col_nxt = (unload_col_r + 1'b1 == pc) ? kb : unload_col_r + 1'b1;
      if (unload_last) begin
        unload_issued_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      unload_valid_r  <= '0;
      unload_issued_r <= 1'b1;
      unload_col_r    <= '0;
    end else begin
      unload_valid_r  <= {unload_valid_r[UNLOAD_LATENCY-2:0], unload_issue};
      unload_issued_r <= unload_issued_nxt;
      unload_col_r    <= unload_col_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    unload_col_d_r  <= {unload_col_d_r[UNLOAD_LATENCY-2:0], unload_col_r};
    unload_last_d_r <= {unload_last_d_r[UNLOAD_LATENCY-2:0], unload_last};
  end

  // the app read port is shared by the scan and the unload
  always_comb begin
    o_app_re    = '0;
    o_app_raddr = scan_addr_r;
    if (scan_issue) begin
      // only loaded columns are read, because an unwritten word would report a false double error
      for (int unsigned s = 0; s < SLOTS; s++) begin
        o_app_re[s] = (COL_W'({scan_addr_r, 1'(s)}) < pc) ||
            ((COL_W'({scan_addr_r, 1'(s)}) >= kb) && (COL_W'({scan_addr_r, 1'(s)}) < nb));
      end
    end else if (unload_issue) begin
      o_app_re[unload_col_r[0]] = 1'b1;
      o_app_raddr               = BANK_ADDR_W'(unload_col_r >> 1);
    end
  end

  assign o_hard_re = scan_issue;

  always_comb begin
    logic [COL_W-1:0] col;
    logic [    Z-1:0] decision;
    col = unload_col_d_r[UNLOAD_LATENCY-1];
    for (int unsigned l = 0; l < Z; l++) begin
      decision[l] = i_app_rdata[col[0]][l*APP_W+APP_W-1];
    end
    fifo_in = {col, decision, unload_last_d_r[UNLOAD_LATENCY-1], i_app_double[col[0]]};
  end

  cel_fifo #(
      .WIDTH(UNLOAD_W),
      .DEPTH(UNLOAD_DEPTH)
  ) u_unload (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(unload_valid_r[UNLOAD_LATENCY-1]),
      .o_ready(fifo_ready),
      .i_data (fifo_in),
      .o_valid(o_unload_valid),
      .i_ready(i_unload_ready),
      .o_data (fifo_out),
      .o_count(fifo_count)
  );

  assign unload_take = o_unload_valid && i_unload_ready;
  assign {o_unload_col, o_unload_data, o_unload_last, o_unload_ecc_fail} = fifo_out;
  assign o_unload_slot = job_r.slot;

  assign o_result_valid = (state_r == ST_RESULT);
  assign o_result = result_r;

  // assertions
  a_unload_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unload_valid_r[UNLOAD_LATENCY-1] |-> fifo_ready);

  a_load_column :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (i_load_word.col < nb || state_r == ST_IDLE));

  a_code_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_start |-> (mb >= MB_W'(MB_MIN) && kb >= pc));

  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_result_valid && !i_result_ready) |=> $stable(
      o_result
  ));

  a_unload_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_unload_valid && !i_unload_ready) |=> o_unload_valid && $stable(
      o_unload_data
  ));

endmodule
