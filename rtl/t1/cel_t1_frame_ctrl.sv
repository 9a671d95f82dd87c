module cel_t1_frame_ctrl
  import cel_pkg::*;
#(
    localparam int unsigned BUFFERS = 2,
    localparam int unsigned COUNT_W = 16,
    localparam int unsigned PASS_W  = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [NUM_CODES-1:0][ MB_W-1:0] i_mb,
    input logic [NUM_CODES-1:0][COL_W-1:0] i_nb,

    // load
    input  logic                    i_load_valid,
    output logic                    o_load_ready,
    input  cel_t1_job_t             i_load_job,
    input  logic        [COL_W-1:0] i_load_col,
    input  logic        [    Z-1:0] i_load_data,
    input  logic                    i_load_last,
    output logic                    o_mem_load_we,
    output logic                    o_mem_load_buf,
    output logic        [COL_W-1:0] o_mem_load_fc,
    output logic        [    Z-1:0] o_mem_load_data,

    input logic              i_stop,
    input logic [SLOT_W-1:0] i_stop_slot,

    // frame setup
    output logic                    o_prep_go,
    output cel_t1_job_t             o_prep_job,
    input  logic                    i_prep_done,
    input  logic                    i_prep_fresh,
    input  logic        [COL_W-1:0] i_prep_pc,
    input  logic        [COL_W-1:0] i_prep_kb,
    input  logic        [COL_W-1:0] i_prep_nfc,

    // decode
    output logic              o_go,
    output logic              o_cur_buf,
    output logic              o_cur_stop,
    input  logic              i_run_busy,
    input  logic              i_run_done,
    input  logic              i_run_converged,
    input  logic              i_run_stopped,
    input  logic [PASS_W-1:0] i_run_passes,

    // corrected-bit count
    output logic               o_count_go,
    output logic               o_count_buf,
    output logic [  COL_W-1:0] o_count_nfc,
    input  logic               i_count_busy,
    input  logic               i_count_done,
    input  logic [COUNT_W-1:0] i_count_0to1,
    input  logic [COUNT_W-1:0] i_count_1to0,

    // unload
    output logic              o_unl_go,
    output logic              o_unl_buf,
    output logic [SLOT_W-1:0] o_unl_slot,
    output logic [ COL_W-1:0] o_unl_pc,
    output logic [ COL_W-1:0] o_unl_kb,
    output logic [ COL_W-1:0] o_unl_nfc,
    input  logic              i_unl_busy,
    input  logic              i_unl_done,

    output logic           o_result_valid,
    input  logic           i_result_ready,
    output cel_t1_result_t o_result,

    output logic o_busy
);

  typedef enum logic [1:0] {
    HARD_FREE,
    HARD_LOADING,
    HARD_LOADED,
    HARD_BUSY
  } hard_e;

  typedef enum logic [2:0] {
    DEC_FREE,
    DEC_DECODE,
    DEC_COUNT,
    DEC_RESULT,
    DEC_UNLOAD
  } dec_e;

  typedef enum logic [1:0] {
    PREP_IDLE,
    PREP_RUN,
    PREP_READY
  } prep_e;

  hard_e          [BUFFERS-1:0]             hard_r;
  hard_e          [BUFFERS-1:0]             hard_nxt;
  dec_e           [BUFFERS-1:0]             dec_r;
  dec_e           [BUFFERS-1:0]             dec_nxt;
  cel_t1_job_t    [BUFFERS-1:0]             job_r;
  logic           [BUFFERS-1:0]             hard_stop_r;
  logic           [BUFFERS-1:0]             hard_stop_nxt;
  logic           [BUFFERS-1:0]             dec_stop_r;
  logic           [BUFFERS-1:0]             dec_stop_nxt;
  logic           [BUFFERS-1:0][SLOT_W-1:0] dec_slot_r;
  logic           [BUFFERS-1:0][ COL_W-1:0] pc_r;
  logic           [BUFFERS-1:0][ COL_W-1:0] kb_r;
  logic           [BUFFERS-1:0][ COL_W-1:0] nfc_r;
  cel_t1_result_t [BUFFERS-1:0]             result_r;

  prep_e                                    prep_r;
  prep_e                                    prep_nxt;
  logic                                     load_ptr_r;
  logic                                     prep_ptr_r;
  logic                                     cur_r;
  logic                                     count_buf_r;
  logic                                     res_ptr_r;
  logic                                     unl_ptr_r;
  logic                                     count_started_r;
  logic                                     unl_started_r;

  logic                                     load_beat;
  logic                                     load_first;
  logic           [  COL_W-1:0]             load_pc;
  logic           [  COL_W-1:0]             load_kb;
  logic           [      Z_W:0]             load_tail;
  logic           [  COL_W-1:0]             load_fc;
  logic           [      Z-1:0]             tail_mask;
  logic                                     mem_we_r;
  logic                                     mem_buf_r;
  logic           [  COL_W-1:0]             mem_fc_r;
  logic           [      Z-1:0]             mem_data_r;
  logic                                     go;
  logic                                     count_sel;
  logic                                     count_go;
  logic                                     unl_go;
  logic                                     result_take;

  // The hard read lands in the buffer named by the load pointer. A load shares each word with the
  // decisions of that buffer, so it waits until the previous frame there has been unloaded.
  assign o_load_ready = (hard_r[load_ptr_r] == HARD_FREE && dec_r[load_ptr_r] == DEC_FREE)
      || (hard_r[load_ptr_r] == HARD_LOADING);
  assign load_beat = i_load_valid && o_load_ready;
  assign load_first = (hard_r[load_ptr_r] == HARD_FREE);

  // frame column of a block column, and the lanes past the payload
  assign load_pc = COL_W'((i_load_job.payload_bits + 16'(Z - 1)) >> Z_W);
  assign load_kb = i_nb[i_load_job.code] - COL_W'(i_mb[i_load_job.code]);
  assign load_fc = (i_load_col >= load_kb) ? i_load_col - load_kb + load_pc : i_load_col;
  assign load_tail = (i_load_job.payload_bits[Z_W-1:0] == '0) ?
      (Z_W + 1)'(Z) : {1'b0, i_load_job.payload_bits[Z_W-1:0]};

  always_comb begin
    for (int unsigned l = 0; l < Z; l++) begin
      tail_mask[l] = (load_fc != load_pc - 1'b1) || ((Z_W + 1)'(l) < load_tail);
    end
  end

  // The frame-memory write is registered. The column and the tail mask come from the job's length
  // and code in the beat's cycle, and the memory's write parity follows them.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_we_r <= 1'b0;
    end else begin
      mem_we_r <= load_beat;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_beat) begin
      mem_buf_r  <= load_ptr_r;
      mem_fc_r   <= load_fc;
      mem_data_r <= i_load_data & tail_mask;
    end
  end

  assign o_mem_load_we = mem_we_r;
  assign o_mem_load_buf = mem_buf_r;
  assign o_mem_load_fc = mem_fc_r;
  assign o_mem_load_data = mem_data_r;

  // setup of the next frame in order, while the current one decodes
  assign o_prep_go = (prep_r == PREP_IDLE) && (hard_r[prep_ptr_r] == HARD_LOADED);
  assign o_prep_job = job_r[prep_ptr_r];

  always_comb begin
    prep_nxt = prep_r;
    case (prep_r)
      PREP_IDLE:  if (o_prep_go) prep_nxt = PREP_RUN;
      PREP_RUN:   if (i_prep_done) prep_nxt = PREP_READY;
      PREP_READY: if (go || !i_prep_fresh) prep_nxt = PREP_IDLE;
      default:    prep_nxt = PREP_IDLE;
    endcase
  end

  // a frame starts when it is set up, the engine is free and its decision buffer is unloaded
  assign go = (prep_r == PREP_READY) && i_prep_fresh && !i_run_busy
      && (dec_r[prep_ptr_r] == DEC_FREE);
  assign o_go = go;
  assign o_cur_buf = cur_r;
  assign o_cur_stop = dec_stop_r[cur_r];

  // counts in frame order: the oldest frame not yet reported sits at the result pointer
  assign count_sel = (dec_r[res_ptr_r] == DEC_COUNT) ? res_ptr_r : !res_ptr_r;
  assign count_go = (dec_r[count_sel] == DEC_COUNT) && !i_count_busy && !count_started_r;
  assign o_count_go = count_go;
  assign o_count_buf = count_sel;
  assign o_count_nfc = nfc_r[count_sel];

  assign o_result_valid = (dec_r[res_ptr_r] == DEC_RESULT);
  assign o_result = result_r[res_ptr_r];
  assign result_take = o_result_valid && i_result_ready;

  assign unl_go = (dec_r[unl_ptr_r] == DEC_UNLOAD) && !i_unl_busy && !unl_started_r;
  assign o_unl_go = unl_go;
  assign o_unl_buf = unl_ptr_r;
  assign o_unl_slot = dec_slot_r[unl_ptr_r];
  assign o_unl_pc = pc_r[unl_ptr_r];
  assign o_unl_kb = kb_r[unl_ptr_r];
  assign o_unl_nfc = nfc_r[unl_ptr_r];

  always_comb begin
    hard_nxt      = hard_r;
    dec_nxt       = dec_r;
    hard_stop_nxt = hard_stop_r;
    dec_stop_nxt  = dec_stop_r;

    if (load_beat) begin
      if (load_first) begin
        hard_nxt[load_ptr_r]      = HARD_LOADING;
        hard_stop_nxt[load_ptr_r] = 1'b0;
      end
      if (i_load_last) begin
        hard_nxt[load_ptr_r] = HARD_LOADED;
      end
    end

    if (go) begin
      hard_nxt[prep_ptr_r]     = HARD_BUSY;
      dec_nxt[prep_ptr_r]      = DEC_DECODE;
      dec_stop_nxt[prep_ptr_r] = hard_stop_r[prep_ptr_r];
    end

    // a stopped frame skips the count and frees its channel buffer at once
    if (i_run_done) begin
      dec_nxt[cur_r] = i_run_stopped ? DEC_RESULT : DEC_COUNT;
      if (i_run_stopped) begin
        hard_nxt[cur_r] = HARD_FREE;
      end
    end

    if (i_count_done) begin
      dec_nxt[count_buf_r]  = DEC_RESULT;
      hard_nxt[count_buf_r] = HARD_FREE;
    end

    if (result_take) begin
      dec_nxt[res_ptr_r] = DEC_UNLOAD;
    end

    if (i_unl_done) begin
      dec_nxt[unl_ptr_r] = DEC_FREE;
    end

    // stop of a frame that has not finished decoding
    if (i_stop) begin
      for (int unsigned b = 0; b < BUFFERS; b++) begin
        if ((hard_r[b] == HARD_LOADING || hard_r[b] == HARD_LOADED)
            && job_r[b].slot == i_stop_slot) begin
          hard_stop_nxt[b] = 1'b1;
        end
        if (dec_r[b] == DEC_DECODE && dec_slot_r[b] == i_stop_slot) begin
          dec_stop_nxt[b] = 1'b1;
        end
      end
      if (load_beat && load_first && i_load_job.slot == i_stop_slot) begin
        hard_stop_nxt[load_ptr_r] = 1'b1;
      end
      if (go && job_r[prep_ptr_r].slot == i_stop_slot) begin
        dec_stop_nxt[prep_ptr_r] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int unsigned b = 0; b < BUFFERS; b++) begin
        hard_r[b] <= HARD_FREE;
        dec_r[b]  <= DEC_FREE;
      end
      hard_stop_r     <= '0;
      dec_stop_r      <= '0;
      prep_r          <= PREP_IDLE;
      load_ptr_r      <= 1'b0;
      prep_ptr_r      <= 1'b0;
      cur_r           <= 1'b0;
      count_buf_r     <= 1'b0;
      res_ptr_r       <= 1'b0;
      unl_ptr_r       <= 1'b0;
      count_started_r <= 1'b0;
      unl_started_r   <= 1'b0;
    end else begin
      hard_r          <= hard_nxt;
      dec_r           <= dec_nxt;
      hard_stop_r     <= hard_stop_nxt;
      dec_stop_r      <= dec_stop_nxt;
      prep_r          <= prep_nxt;
      load_ptr_r      <= load_ptr_r ^ (load_beat && i_load_last);
      prep_ptr_r      <= prep_ptr_r ^ go;
      cur_r           <= go ? prep_ptr_r : cur_r;
      count_buf_r     <= count_go ? count_sel : count_buf_r;
      res_ptr_r       <= res_ptr_r ^ result_take;
      unl_ptr_r       <= unl_ptr_r ^ i_unl_done;
      count_started_r <= (count_started_r || count_go) && !i_count_done;
      unl_started_r   <= (unl_started_r || unl_go) && !i_unl_done;
    end
  end

  // frame data and results
  always_ff @(posedge i_clk) begin
    if (load_beat && load_first) begin
      job_r[load_ptr_r] <= i_load_job;
    end
    if (go) begin
      dec_slot_r[prep_ptr_r] <= job_r[prep_ptr_r].slot;
      pc_r[prep_ptr_r]       <= i_prep_pc;
      kb_r[prep_ptr_r]       <= i_prep_kb;
      nfc_r[prep_ptr_r]      <= i_prep_nfc;
    end
    if (i_run_done) begin
      result_r[cur_r].slot           <= dec_slot_r[cur_r];
      result_r[cur_r].converged      <= i_run_converged;
      result_r[cur_r].stopped        <= i_run_stopped;
      result_r[cur_r].passes         <= i_run_passes;
      result_r[cur_r].corrected_0to1 <= '0;
      result_r[cur_r].corrected_1to0 <= '0;
    end
    if (i_count_done) begin
      result_r[count_buf_r].corrected_0to1 <= i_count_0to1;
      result_r[count_buf_r].corrected_1to0 <= i_count_1to0;
    end
  end

  always_comb begin
    o_busy = i_run_busy || i_count_busy || i_unl_busy || (prep_r != PREP_IDLE);
    for (int unsigned b = 0; b < BUFFERS; b++) begin
      if (hard_r[b] != HARD_FREE || dec_r[b] != DEC_FREE) begin
        o_busy = 1'b1;
      end
    end
  end

  a_job_constant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_beat && !load_first |-> i_load_job == job_r[load_ptr_r]);

  a_load_after_unload :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) load_beat |-> dec_r[load_ptr_r] == DEC_FREE);

  a_prep_ready_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      prep_r == PREP_READY |-> hard_r[prep_ptr_r] == HARD_LOADED);

  a_load_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      load_beat |-> i_load_col < load_pc || (i_load_col >= load_kb && i_load_col < i_nb[i_load_job.code]));

  a_result_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_result_valid && !i_result_ready |=> o_result_valid && $stable(
      o_result
  ));

  a_done_while_decoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_run_done |-> dec_r[cur_r] == DEC_DECODE);

  a_count_done_counting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_count_done |-> dec_r[count_buf_r] == DEC_COUNT && count_started_r);

  a_unload_in_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_unl_done |-> dec_r[unl_ptr_r] == DEC_UNLOAD);

  a_hard_busy_decoding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      hard_r[cur_r] == HARD_BUSY && i_run_busy |-> dec_r[cur_r] == DEC_DECODE);

endmodule
