module cel_enc_assemble
  import cel_pkg::*;
  import cel_enc_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_rd_valid,
    input  logic             [          Z-1:0] i_rd_data,
    input  logic                               i_rd_err,
    input  logic                               i_rd_last,
    input  logic                               i_frame_valid,
    input  cel_enc_frame_t                     i_frame,
    output logic                               o_frame_pop,
    output logic                               o_col_valid,
    output logic             [          Z-1:0] o_col_data,
    output cel_enc_col_tag_t                   o_col_tag,
    output logic             [COL_BYTES_W-1:0] o_col_crc_bytes
);

  localparam int unsigned SHIFT_LANES_W = (LANES > 1) ? $clog2(LANES) : 1;
  localparam bit REALIGN = (FRAMES_PER_SECTOR > 1);

  logic             [        COL_W-1:0] beat_r;
  logic             [        COL_W-1:0] beat_nxt;
  logic                                 err_r;
  logic                                 err_nxt;
  logic             [            Z-1:0] prev_r;
  logic             [            Z-1:0] prev_nxt;
  logic                                 col_valid_r;
  logic                                 col_valid_nxt;
  logic             [            Z-1:0] col_data_r;
  logic             [            Z-1:0] col_data_nxt;
  cel_enc_col_tag_t                     col_tag_r;
  cel_enc_col_tag_t                     col_tag_nxt;
  logic             [  COL_BYTES_W-1:0] crc_bytes_r;
  logic             [  COL_BYTES_W-1:0] crc_bytes_nxt;

  logic                                 in_meta;
  logic             [ META_SLOTS_W-1:0] slot;
  logic             [ META_SLOTS_W-1:0] meta_col;
  logic                                 last_slot;
  logic             [            Z-1:0] meta_word;
  logic             [          2*Z-1:0] meta_window;
  logic             [            Z-1:0] meta_aligned;
  logic             [       META_W-1:0] meta_done_bytes;
  logic             [  COL_BYTES_W-1:0] meta_keep;
  logic             [SHIFT_LANES_W-1:0] shift_lanes;

  assign in_meta = (32'(beat_r) >= DATA_COLS);
  assign slot = META_SLOTS_W'(beat_r - COL_W'(DATA_COLS));
  assign last_slot = in_meta && (slot == i_frame.meta_slots - 1'b1);
  assign meta_col = slot - META_SLOTS_W'(i_frame.meta_skew);

  // pad beats carry no metadata
  assign meta_word = (slot < i_frame.meta_beats) ? i_rd_data : '0;

  // realign the metadata window by whole 32-bit lanes
  assign meta_window = {meta_word, prev_r};
  assign shift_lanes = SHIFT_LANES_W'(i_frame.meta_offset >> 2);

  always_comb begin
    meta_aligned = meta_word;
    if (REALIGN && i_frame.meta_skew) begin
      meta_aligned = meta_window[Z-1:0];
      for (int unsigned l = 1; l < LANES; l++) begin
        if (32'(shift_lanes) == l) begin
          meta_aligned = meta_window[l*LANE_BITS+:Z];
        end
      end
    end
  end

  // metadata bytes that fall in this column
  assign meta_done_bytes = META_W'(meta_col) << COL_BYTES_LOG2;

  always_comb begin
    meta_keep = '0;
    if (i_frame.meta_bytes > meta_done_bytes) begin
      if ((i_frame.meta_bytes - meta_done_bytes) >= META_W'(COL_BYTES)) begin
        meta_keep = COL_BYTES_W'(COL_BYTES);
      end else begin
        meta_keep = COL_BYTES_W'(i_frame.meta_bytes - meta_done_bytes);
      end
    end
  end

  always_comb begin
    beat_nxt      = beat_r;
    err_nxt       = err_r;
    prev_nxt      = prev_r;
    col_valid_nxt = 1'b0;
    col_data_nxt  = col_data_r;
    col_tag_nxt   = col_tag_r;
    crc_bytes_nxt = crc_bytes_r;
    o_frame_pop   = 1'b0;

    if (i_rd_valid) begin
      err_nxt           = err_r || i_rd_err;
      col_tag_nxt.ctx   = i_frame.ctx;
      col_tag_nxt.frame = i_frame.frame;
      col_tag_nxt.err   = err_r || i_rd_err;
      beat_nxt          = beat_r + 1'b1;

      if (!in_meta) begin
        col_valid_nxt     = 1'b1;
        col_data_nxt      = i_rd_data;
        col_tag_nxt.col   = beat_r;
        col_tag_nxt.first = (beat_r == '0);
        col_tag_nxt.tail  = 1'b0;
        crc_bytes_nxt     = COL_BYTES_W'(COL_BYTES);
      end else begin
        prev_nxt = meta_word;
        if (slot >= META_SLOTS_W'(i_frame.meta_skew)) begin
          col_valid_nxt     = 1'b1;
          col_tag_nxt.col   = COL_W'(DATA_COLS) + COL_W'(meta_col);
          col_tag_nxt.first = 1'b0;
          col_tag_nxt.tail  = (meta_col == META_SLOTS_W'(i_frame.meta_cols) - 1'b1);
          crc_bytes_nxt     = meta_keep;
          for (int unsigned b = 0; b < COL_BYTES; b++) begin
            col_data_nxt[8*b+:8] = (COL_BYTES_W'(b) < meta_keep) ? meta_aligned[8*b+:8] : 8'h00;
          end
        end
        if (last_slot) begin
          o_frame_pop = 1'b1;
          beat_nxt    = '0;
          err_nxt     = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_r      <= '0;
      err_r       <= 1'b0;
      col_valid_r <= 1'b0;
    end else begin
      beat_r      <= beat_nxt;
      err_r       <= err_nxt;
      col_valid_r <= col_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    prev_r      <= prev_nxt;
    col_data_r  <= col_data_nxt;
    col_tag_r   <= col_tag_nxt;
    crc_bytes_r <= crc_bytes_nxt;
  end

  assign o_col_valid = col_valid_r;
  assign o_col_data = col_data_r;
  assign o_col_tag = col_tag_r;
  assign o_col_crc_bytes = crc_bytes_r;

  a_frame_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> i_frame_valid);

  // each frame reads 128 data beats, its metadata beats and at most one pad beat
  a_request_ends :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> i_rd_last == (in_meta ? (slot + 1'b1 >= i_frame.meta_beats)
                                           : (32'(beat_r) == DATA_COLS - 1)));

  a_offset_lanes :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_rd_valid |-> i_frame.meta_offset[1:0] == 2'b00);

  a_tail_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_col_valid && o_col_tag.tail |-> $past(
      o_frame_pop
  ));

endmodule
