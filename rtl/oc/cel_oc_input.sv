module cel_oc_input
  import cel_pkg::*;
  import cel_oc_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_word_valid,
    output logic                                   o_word_ready,
    input  cel_oc_word_t                           i_word,
    input  cel_oc_job_t                            i_job,
    input  cel_oc_dump_job_t                       i_dump_job,
    input  cel_fb_llr_word_t                       i_dump,
    input  cel_code_dims_t   [      NUM_CODES-1:0] i_dims,
    input  logic                                   i_alloc_ready,
    input  logic             [     OC_FRAME_W-1:0] i_alloc_frame,
    output logic                                   o_alloc,
    output logic             [OC_SOFT_BYTES_W-1:0] o_alloc_soft_bytes,
    output logic                                   o_seed_load,
    output logic                                   o_col_rd_valid,
    output logic             [         CODE_W-1:0] o_col_rd_code,
    output logic             [          COL_W-1:0] o_col_rd_col,
    output logic                                   o_col_valid,
    output logic                                   o_col_check,
    output logic             [              Z-1:0] o_col_data,
    output cel_oc_tag_t                            o_col_tag,
    input  logic                                   i_beat_pop,
    input  logic                                   i_dump_ready,
    input  logic                                   i_dump_idle,
    input  logic                                   i_dump_beat,
    output logic                                   o_dump_load,
    output logic             [      OC_HALF_W-1:0] o_dump_halves,
    output logic                                   o_dump_end,
    output logic             [     OC_FRAME_W-1:0] o_dump_frame,
    output logic                                   o_dump_room
);

  localparam logic [OC_CREDIT_W-1:0] CREDITS = OC_CREDIT_W'(OC_BEAT_DEPTH);
  localparam logic [OC_COL_BYTES_W-1:0] FULL_BYTES = OC_COL_BYTES_W'(OC_COL_BYTES);
  localparam int unsigned REQ_BEAT_W = $clog2(OC_REQ_BEATS);

  // frame in progress
  logic                                     in_frame_r;
  logic                                     in_frame_nxt;
  logic             [         OC_POS_W-1:0] position_r;
  logic             [         OC_POS_W-1:0] position_nxt;
  logic             [            COL_W-1:0] col_r;
  logic             [            COL_W-1:0] col_nxt;
  logic             [       OC_FRAME_W-1:0] frame_r;
  logic             [           CODE_W-1:0] code_r;
  logic             [                  6:0] meta_len_r;
  logic                                     page_frame_r;
  logic             [OC_COL_BYTES_LOG2-1:0] meta_low_r;
  cel_oc_geometry_t                         geometry_r;
  logic             [      OC_CREDIT_W-1:0] credit_r;
  logic             [      OC_CREDIT_W-1:0] credit_nxt;
  logic                                     dump_r;

  // word at the port
  logic                                     accept;
  logic                                     first;
  logic                                     dump;
  logic                                     start_ok;
  logic                                     word_last;
  logic                                     payload_beat;
  logic                                     data_col;
  logic             [         OC_POS_W-1:0] meta_index;
  logic             [    OC_META_END_W-1:0] meta_byte;
  cel_oc_tag_t                              tag;

  logic                                     unused_fields;

  // stage 1
  logic                                     out_valid_r;
  logic                                     out_check_r;
  logic             [                Z-1:0] out_data_r;
  cel_oc_tag_t                              out_tag_r;

  assign first = !in_frame_r;
  assign accept = i_word_valid && o_word_ready;

  // A soft-data dump takes its columns from i_dump and writes them through its own packer.
  assign dump = first ? i_dump_job.dump : dump_r;
  assign word_last = dump ? i_dump.last : i_word.last;

  // Words up to the last data column need no geometry, and the geometry of a frame is ready
  // two cycles after its first word, long before a word past the data columns can arrive.
  assign data_col = position_r < OC_POS_W'(OC_DATA_COLS);
  assign meta_index = position_r - OC_POS_W'(OC_DATA_COLS);
  assign meta_byte = OC_META_END_W'({meta_index[OC_META_BEATS_W-1:0], {OC_COL_BYTES_LOG2{1'b0}}});

  always_comb begin
    tag           = '0;
    tag.frame     = first ? i_alloc_frame : frame_r;
    tag.first     = first;
    tag.ecc_fail  = dump ? i_dump.ecc_fail : i_word.ecc_fail;
    tag.crc_quad  = geometry_r.crc_quad;
    tag.meta_quad = geometry_r.meta_quad;
    tag.beat_meta = !data_col;
    if (data_col) begin
      tag.payload   = 1'b1;
      tag.crc_bytes = FULL_BYTES;
      tag.beat      = 1'b1;
      tag.beat_last = (position_r[REQ_BEAT_W-1:0] == '1);
      tag.strb      = '1;
    end else begin
      tag.last         = (position_r == geometry_r.last_word);
      tag.payload      = (position_r <= geometry_r.last_payload);
      tag.payload_last = (position_r == geometry_r.last_payload);
      if (tag.payload_last) begin
        tag.crc_bytes = OC_COL_BYTES_W'({geometry_r.crc_quad, 2'b00});
      end else if (tag.payload) begin
        tag.crc_bytes = FULL_BYTES;
      end
      tag.beat      = meta_index < OC_POS_W'(geometry_r.meta_beats);
      tag.beat_last = (meta_index == OC_POS_W'(geometry_r.meta_beats) - 1'b1);
      for (int unsigned p = 0; p < OC_COL_BYTES; p++) begin
        tag.strb[p] = tag.beat &&
            (meta_byte + OC_META_END_W'(p) >= OC_META_END_W'({geometry_r.meta_quad, 2'b00})) &&
            (meta_byte + OC_META_END_W'(p) < geometry_r.meta_end);
      end
    end
    tag.bad_last = (word_last != tag.last);
  end

  // Beats of a dump and of a decoded frame never meet in the beat fifo, because a dump starts
  // only once every earlier beat has left it, and a frame after a dump once the packer is empty.
  assign start_ok = !first || (i_alloc_ready && i_dump_idle && (!dump || (credit_r == '0)));
  assign payload_beat = tag.beat && !dump;

  assign o_word_ready = start_ok &&
      (dump ? i_dump_ready : (!payload_beat || (credit_r < CREDITS)));

  // position and code column of the next word
  always_comb begin
    in_frame_nxt = in_frame_r;
    position_nxt = position_r;
    col_nxt      = col_r;
    if (accept) begin
      in_frame_nxt = !tag.last;
      if (tag.last) begin
        position_nxt = '0;
        col_nxt = '0;
      end else begin
        position_nxt = position_r + 1'b1;
        col_nxt = tag.payload_last ? geometry_r.kb : col_r + 1'b1;
      end
    end
  end

  // words that become write beats hold a place in the beat fifo from acceptance
  always_comb begin
    credit_nxt = credit_r;
    if (accept && payload_beat) begin
      credit_nxt = credit_nxt + 1'b1;
    end
    if (i_dump_beat) begin
      credit_nxt = credit_nxt + 1'b1;
    end
    if (i_beat_pop) begin
      credit_nxt = credit_nxt - 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_frame_r  <= 1'b0;
      position_r  <= '0;
      col_r       <= '0;
      credit_r    <= '0;
      dump_r      <= 1'b0;
      out_valid_r <= 1'b0;
      out_check_r <= 1'b0;
    end else begin
      in_frame_r  <= in_frame_nxt;
      position_r  <= position_nxt;
      col_r       <= col_nxt;
      credit_r    <= credit_nxt;
      out_valid_r <= accept;
      out_check_r <= accept && !dump;
      if (accept && first) begin
        dump_r <= i_dump_job.dump;
      end
    end
  end

  // frame context and geometry
  always_ff @(posedge i_clk) begin
    if (accept && first) begin
      frame_r      <= i_alloc_frame;
      code_r       <= i_job.code;
      meta_len_r   <= i_job.meta_len;
      page_frame_r <= i_job.page.frame;
      meta_low_r   <= i_job.meta_addr[OC_COL_BYTES_LOG2-1:0];
    end
    geometry_r <= oc_geometry(
        meta_len_r, page_frame_r, meta_low_r, i_dims[code_r].mb, i_dims[code_r].nb
    );
  end

  always_ff @(posedge i_clk) begin
    out_data_r <= i_word.data;
    out_tag_r  <= tag;
  end

  assign unused_fields = ^{i_job.slot, i_job.attempt, i_job.converged, i_job.die,
                           i_dump_job.soft_addr, i_dump.col};

  assign o_alloc = accept && first;
  assign o_alloc_soft_bytes = oc_soft_bytes(i_job.meta_len, i_dims[i_job.code].mb);
  assign o_seed_load = accept && first && !dump;
  assign o_col_rd_valid = accept && !dump;
  assign o_col_rd_code = first ? i_job.code : code_r;
  assign o_col_rd_col = col_r;
  assign o_col_valid = out_valid_r;
  assign o_col_check = out_check_r;
  assign o_col_data = out_data_r;
  assign o_col_tag = out_tag_r;

  // soft-data columns of a dump
  always_comb begin
    o_dump_halves = OC_HALF_W'(OC_HALF_BEATS);
    if (!data_col && tag.payload_last) begin
      o_dump_halves = oc_soft_halves(geometry_r.crc_quad);
    end
  end

  assign o_dump_load  = accept && dump;
  assign o_dump_end   = tag.last;
  assign o_dump_frame = tag.frame;
  assign o_dump_room  = credit_r < CREDITS;

  a_word_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_word_valid && !o_word_ready && !dump |=> i_word_valid && $stable(
      i_word
  ));

  a_dump_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_word_valid && !o_word_ready && dump |=> i_word_valid && $stable(
      i_dump
  ));

  a_dump_format :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && first && i_dump_job.dump |-> i_dump_job.soft_addr[4:0] == '0);

  a_beats_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(accept && payload_beat && i_dump_beat));

  a_code_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && first |-> 32'(i_dims[i_job.code].mb) >= MB_MIN);

  a_job_format :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      accept && first |-> i_job.data_addr[4:0] == '0
      && (i_job.meta_len == '0 || i_job.meta_addr[4:0] == '0)
      && i_job.meta_len[2:0] == '0 && 32'(i_job.meta_len) <= META_MAX_BYTES
      && (FRAMES_PER_SECTOR > 1 || !i_job.page.frame));

  a_credit_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_r <= CREDITS);

  a_credit_return :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_pop |-> credit_r != '0);

endmodule
