module cel_frame_buf
  import cel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [FB_HARD_COUNT_W-1:0] i_hard_share,

    input  logic            [NUM_CHANNELS-1:0] i_wr_valid,
    output logic            [NUM_CHANNELS-1:0] o_wr_ready,
    input  cel_plane_word_t [NUM_CHANNELS-1:0] i_wr,
    input  cel_fb_target_t  [NUM_CHANNELS-1:0] i_wr_target,
    input  logic            [NUM_CHANNELS-1:0] i_done_valid,
    output logic            [NUM_CHANNELS-1:0] o_done_ready,
    input  cel_plane_done_t [NUM_CHANNELS-1:0] i_done,
    input  cel_fb_target_t  [NUM_CHANNELS-1:0] i_done_target,

    output logic         o_bind_valid,
    input  logic         i_bind_ready,
    output cel_fb_bind_t o_bind,
    output logic         o_plane_valid,
    input  logic         i_plane_ready,
    output cel_fb_done_t o_plane,

    input  logic                      i_free_valid,
    output logic                      o_free_ready,
    input  logic [FB_HARD_SLOT_W-1:0] i_free_slot,

    input  logic           i_pc_req_valid,
    output logic           o_pc_req_ready,
    input  cel_fb_rd_req_t i_pc_req,
    output logic           o_pc_valid,
    input  logic           i_pc_ready,
    output cel_fb_word_t   o_pc,

    input  logic           [NUM_T1-1:0] i_t1_req_valid,
    output logic           [NUM_T1-1:0] o_t1_req_ready,
    input  cel_fb_rd_req_t [NUM_T1-1:0] i_t1_req,
    output logic           [NUM_T1-1:0] o_t1_valid,
    input  logic           [NUM_T1-1:0] i_t1_ready,
    output cel_fb_word_t   [NUM_T1-1:0] o_t1,

    input  logic           i_check_req_valid,
    output logic           o_check_req_ready,
    input  cel_fb_rd_req_t i_check_req,
    output logic           o_check_valid,
    input  logic           i_check_ready,
    output cel_fb_word_t   o_check,

    input  logic                    i_soft_req_valid,
    output logic                    o_soft_req_ready,
    input  cel_fb_soft_req_t        i_soft_req,
    input  logic             [31:0] i_llr_table     [NUM_CHANNELS][8],
    output logic                    o_soft_valid,
    input  logic                    i_soft_ready,
    output cel_fb_llr_word_t        o_soft,

    output logic         [FB_STREAMS-1:0] o_ecc_corrected,
    output logic         [FB_STREAMS-1:0] o_ecc_uncorrectable,
    output cel_fb_slot_t [FB_STREAMS-1:0] o_ecc_buffer
);

  localparam int unsigned SOFT_PLANES = 3;
  localparam int unsigned BANK_W = $clog2(FB_BANKS);
  localparam int unsigned ROWS_PER_PLANE = (FB_PLANE_WORDS + FB_BANKS - 2) / FB_BANKS + 1;
  localparam int unsigned BANK_ROW_W = $clog2(FB_PLANES * ROWS_PER_PLANE);
  localparam int unsigned ECC_GROUPS = Z / 64;
  localparam int unsigned SRAM_W = Z + 8 * ECC_GROUPS;

  // read lanes
  localparam int unsigned LANE_PC = 0;
  localparam int unsigned LANE_CHECK = 1;
  localparam int unsigned LANE_SOFT = 2;
  localparam int unsigned LANE_T1 = LANE_SOFT + SOFT_PLANES;
  localparam int unsigned NUM_LANES = LANE_T1 + NUM_T1;

  // bank requesters: channel writers first, then the read lanes
  localparam int unsigned NUM_REQ = NUM_CHANNELS + NUM_LANES;

  logic           [       NUM_REQ-1:0]                     req_valid;
  logic           [       NUM_REQ-1:0][        BANK_W-1:0] req_bank;
  logic           [       NUM_REQ-1:0][    BANK_ROW_W-1:0] req_row;
  logic           [       NUM_REQ-1:0]                     req_grant;
  logic           [  NUM_CHANNELS-1:0][        SRAM_W-1:0] wr_data;
  logic           [      FB_BANKS-1:0][       NUM_REQ-1:0] bank_req;
  logic           [      FB_BANKS-1:0][       NUM_REQ-1:0] bank_grant;
  logic           [      FB_BANKS-1:0]                     bank_rd_valid;
  logic           [      FB_BANKS-1:0][             Z-1:0] bank_data;
  logic           [      FB_BANKS-1:0]                     bank_single;
  logic           [      FB_BANKS-1:0]                     bank_double;

  logic           [  NUM_CHANNELS-1:0]                     bind_req;
  logic           [  NUM_CHANNELS-1:0][        SLOT_W-1:0] bind_job;
  logic           [  NUM_CHANNELS-1:0]                     bind_grant;
  logic           [FB_HARD_SLOT_W-1:0]                     bind_slot;
  logic           [  NUM_CHANNELS-1:0]                     chan_free_valid;
  logic           [  NUM_CHANNELS-1:0][FB_HARD_SLOT_W-1:0] chan_free_slot;
  logic           [     NUM_LANES-1:0]                     lane_release_valid;
  logic           [     NUM_LANES-1:0][FB_HARD_SLOT_W-1:0] lane_release_slot;
  logic           [    HARD_SLOTS-1:0]                     free_mask;
  logic           [    HARD_SLOTS-1:0]                     free_overlap;
  logic           [    HARD_SLOTS-1:0]                     free_map;

  logic           [  NUM_CHANNELS-1:0]                     plane_valid;
  logic           [  NUM_CHANNELS-1:0]                     plane_ready;
  cel_fb_done_t   [  NUM_CHANNELS-1:0]                     plane_record;
  logic           [  NUM_CHANNELS-1:0]                     plane_pick;
  logic                                                    plane_load;
  logic                                                    report_valid_r;
  logic                                                    report_valid_nxt;
  cel_fb_done_t                                            report_r;
  cel_fb_done_t                                            report_nxt;

  logic           [     NUM_LANES-1:0]                     lane_req_valid;
  logic           [     NUM_LANES-1:0]                     lane_req_ready;
  cel_fb_rd_req_t [     NUM_LANES-1:0]                     lane_req;
  logic           [     NUM_LANES-1:0]                     lane_valid;
  logic           [     NUM_LANES-1:0]                     lane_ready;
  cel_fb_word_t   [     NUM_LANES-1:0]                     lane_word;
  logic           [     NUM_LANES-1:0]                     lane_corrected;
  logic           [     NUM_LANES-1:0]                     lane_uncorrectable;
  cel_fb_slot_t   [     NUM_LANES-1:0]                     lane_ecc_buffer;

  // channel writers
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    cel_fb_wr_port u_port (
        .i_clk        (i_clk),
        .i_rst_n      (i_rst_n),
        .i_wr_valid   (i_wr_valid[c]),
        .o_wr_ready   (o_wr_ready[c]),
        .i_wr         (i_wr[c]),
        .i_wr_target  (i_wr_target[c]),
        .i_done_valid (i_done_valid[c]),
        .o_done_ready (o_done_ready[c]),
        .i_done       (i_done[c]),
        .i_done_target(i_done_target[c]),
        .o_bind_req   (bind_req[c]),
        .o_bind_job   (bind_job[c]),
        .i_bind_grant (bind_grant[c]),
        .i_bind_slot  (bind_slot),
        .o_bank_valid (req_valid[c]),
        .o_bank       (req_bank[c]),
        .o_row        (req_row[c]),
        .o_wdata      (wr_data[c]),
        .i_bank_grant (req_grant[c]),
        .o_free_valid (chan_free_valid[c]),
        .o_free_slot  (chan_free_slot[c]),
        .o_plane_valid(plane_valid[c]),
        .i_plane_ready(plane_ready[c]),
        .o_plane      (plane_record[c])
    );
  end

  // hard-read slots
  always_comb begin
    free_mask    = '0;
    free_overlap = '0;
    for (int unsigned s = 0; s < HARD_SLOTS; s++) begin
      if (i_free_valid && (32'(i_free_slot) == s)) begin
        free_mask[s] = 1'b1;
      end
    end
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      for (int unsigned s = 0; s < HARD_SLOTS; s++) begin
        if (chan_free_valid[c] && (32'(chan_free_slot[c]) == s)) begin
          free_overlap[s] = free_overlap[s] || free_mask[s];
          free_mask[s]    = 1'b1;
        end
      end
    end
    for (int unsigned l = 0; l < NUM_LANES; l++) begin
      for (int unsigned s = 0; s < HARD_SLOTS; s++) begin
        if (lane_release_valid[l] && (32'(lane_release_slot[l]) == s)) begin
          free_overlap[s] = free_overlap[s] || free_mask[s];
          free_mask[s]    = 1'b1;
        end
      end
    end
  end

  assign o_free_ready = 1'b1;

  cel_fb_slots u_slots (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_share     (i_hard_share),
      .i_bind_req  (bind_req),
      .i_bind_job  (bind_job),
      .o_bind_grant(bind_grant),
      .o_bind_slot (bind_slot),
      .i_free      (free_mask),
      .o_bind_valid(o_bind_valid),
      .i_bind_ready(i_bind_ready),
      .o_bind      (o_bind),
      .o_free_map  (free_map)
  );

  // plane reports, channels in turn, into a held output register
  assign plane_load = !report_valid_r || i_plane_ready;

  cel_fb_rr_arb #(
      .N(NUM_CHANNELS)
  ) u_plane_arb (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_req    (plane_valid),
      .i_advance(plane_load),
      .o_grant  (plane_pick)
  );

  assign plane_ready = plane_load ? plane_pick : '0;

  always_comb begin
    report_valid_nxt = report_valid_r && !i_plane_ready;
    report_nxt       = report_r;
    if (plane_load && (plane_valid != '0)) begin
      report_valid_nxt = 1'b1;
      for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
        if (plane_pick[c]) begin
          report_nxt = plane_record[c];
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      report_valid_r <= 1'b0;
    end else begin
      report_valid_r <= report_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    report_r <= report_nxt;
  end

  assign o_plane_valid = report_valid_r;
  assign o_plane = report_r;

  // stream ports onto lanes
  assign lane_req_valid[LANE_PC] = i_pc_req_valid;
  assign lane_req[LANE_PC] = i_pc_req;
  assign o_pc_req_ready = lane_req_ready[LANE_PC];
  assign o_pc_valid = lane_valid[LANE_PC];
  assign lane_ready[LANE_PC] = i_pc_ready;
  assign o_pc = lane_word[LANE_PC];

  assign lane_req_valid[LANE_CHECK] = i_check_req_valid;
  assign lane_req[LANE_CHECK] = i_check_req;
  assign o_check_req_ready = lane_req_ready[LANE_CHECK];
  assign o_check_valid = lane_valid[LANE_CHECK];
  assign lane_ready[LANE_CHECK] = i_check_ready;
  assign o_check = lane_word[LANE_CHECK];

  for (genvar e = 0; e < NUM_T1; e++) begin : g_t1
    assign lane_req_valid[LANE_T1+e] = i_t1_req_valid[e];
    assign lane_req[LANE_T1+e] = i_t1_req[e];
    assign o_t1_req_ready[e] = lane_req_ready[LANE_T1+e];
    assign o_t1_valid[e] = lane_valid[LANE_T1+e];
    assign lane_ready[LANE_T1+e] = i_t1_ready[e];
    assign o_t1[e] = lane_word[LANE_T1+e];
  end

  cel_fb_soft u_soft (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_req_valid     (i_soft_req_valid),
      .o_req_ready     (o_soft_req_ready),
      .i_req           (i_soft_req),
      .i_llr_table     (i_llr_table),
      .o_lane_req_valid(lane_req_valid[LANE_SOFT+:SOFT_PLANES]),
      .i_lane_req_ready(lane_req_ready[LANE_SOFT+:SOFT_PLANES]),
      .o_lane_req      (lane_req[LANE_SOFT+:SOFT_PLANES]),
      .i_lane_valid    (lane_valid[LANE_SOFT+:SOFT_PLANES]),
      .o_lane_ready    (lane_ready[LANE_SOFT+:SOFT_PLANES]),
      .i_lane_word     (lane_word[LANE_SOFT+:SOFT_PLANES]),
      .o_valid         (o_soft_valid),
      .i_ready         (i_soft_ready),
      .o_word          (o_soft)
  );

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    cel_fb_rd_lane u_lane (
        .i_clk              (i_clk),
        .i_rst_n            (i_rst_n),
        .i_req_valid        (lane_req_valid[l]),
        .o_req_ready        (lane_req_ready[l]),
        .i_req              (lane_req[l]),
        .o_bank_valid       (req_valid[NUM_CHANNELS+l]),
        .o_bank             (req_bank[NUM_CHANNELS+l]),
        .o_row              (req_row[NUM_CHANNELS+l]),
        .i_bank_grant       (req_grant[NUM_CHANNELS+l]),
        .i_bank_valid       (bank_rd_valid),
        .i_bank_data        (bank_data),
        .i_bank_single      (bank_single),
        .i_bank_double      (bank_double),
        .o_valid            (lane_valid[l]),
        .i_ready            (lane_ready[l]),
        .o_word             (lane_word[l]),
        .o_release_valid    (lane_release_valid[l]),
        .o_release_slot     (lane_release_slot[l]),
        .o_ecc_corrected    (lane_corrected[l]),
        .o_ecc_uncorrectable(lane_uncorrectable[l]),
        .o_ecc_buffer       (lane_ecc_buffer[l])
    );
  end

  // banks
  always_comb begin
    for (int unsigned b = 0; b < FB_BANKS; b++) begin
      for (int unsigned r = 0; r < NUM_REQ; r++) begin
        bank_req[b][r] = req_valid[r] && (32'(req_bank[r]) == b);
      end
    end
    req_grant = '0;
    for (int unsigned b = 0; b < FB_BANKS; b++) begin
      req_grant = req_grant | bank_grant[b];
    end
  end

  for (genvar b = 0; b < FB_BANKS; b++) begin : g_bank
    cel_fb_bank #(
        .NUM_REQ    (NUM_REQ),
        .NUM_WRITERS(NUM_CHANNELS)
    ) u_bank (
        .i_clk      (i_clk),
        .i_rst_n    (i_rst_n),
        .i_req      (bank_req[b]),
        .i_row      (req_row),
        .i_wdata    (wr_data),
        .o_grant    (bank_grant[b]),
        .o_rd_valid (bank_rd_valid[b]),
        .o_rd_data  (bank_data[b]),
        .o_rd_single(bank_single[b]),
        .o_rd_double(bank_double[b])
    );
  end

  // ecc events by stream, with the slot of the word
  logic         [FB_STREAMS-1:0] ecc_corrected_nxt;
  logic         [FB_STREAMS-1:0] ecc_uncorrectable_nxt;
  cel_fb_slot_t [FB_STREAMS-1:0] ecc_buffer_nxt;
  logic         [FB_STREAMS-1:0] ecc_corrected_r;
  logic         [FB_STREAMS-1:0] ecc_uncorrectable_r;
  cel_fb_slot_t [FB_STREAMS-1:0] ecc_buffer_r;

  always_comb begin
    ecc_corrected_nxt                      = '0;
    ecc_uncorrectable_nxt                  = '0;
    ecc_corrected_nxt[FB_STREAM_PC]        = lane_corrected[LANE_PC];
    ecc_uncorrectable_nxt[FB_STREAM_PC]    = lane_uncorrectable[LANE_PC];
    ecc_buffer_nxt[FB_STREAM_PC]           = lane_ecc_buffer[LANE_PC];
    ecc_corrected_nxt[FB_STREAM_CHECK]     = lane_corrected[LANE_CHECK];
    ecc_uncorrectable_nxt[FB_STREAM_CHECK] = lane_uncorrectable[LANE_CHECK];
    ecc_buffer_nxt[FB_STREAM_CHECK]        = lane_ecc_buffer[LANE_CHECK];
    ecc_corrected_nxt[FB_STREAM_SOFT]      = |lane_corrected[LANE_SOFT+:SOFT_PLANES];
    ecc_uncorrectable_nxt[FB_STREAM_SOFT]  = |lane_uncorrectable[LANE_SOFT+:SOFT_PLANES];
    ecc_buffer_nxt[FB_STREAM_SOFT]         = lane_ecc_buffer[LANE_SOFT];
    for (int p = SOFT_PLANES - 1; p >= 0; p--) begin
      if (lane_corrected[LANE_SOFT+p] || lane_uncorrectable[LANE_SOFT+p]) begin
        ecc_buffer_nxt[FB_STREAM_SOFT] = lane_ecc_buffer[LANE_SOFT+p];
      end
    end
    for (int unsigned e = 0; e < NUM_T1; e++) begin
      ecc_corrected_nxt[FB_STREAM_T1+e]     = lane_corrected[LANE_T1+e];
      ecc_uncorrectable_nxt[FB_STREAM_T1+e] = lane_uncorrectable[LANE_T1+e];
      ecc_buffer_nxt[FB_STREAM_T1+e]        = lane_ecc_buffer[LANE_T1+e];
    end
  end

  // The events leave from flops, because the decoder, the lane select and the error log's
  // event wiring do not fit in one cycle. The slot named is that of the word read the cycle
  // before. A slot freed by that word can be bound again, but its frame in the log changes
  // only with the report of a new plane, several cycles later.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ecc_corrected_r     <= '0;
      ecc_uncorrectable_r <= '0;
    end else begin
      ecc_corrected_r     <= ecc_corrected_nxt;
      ecc_uncorrectable_r <= ecc_uncorrectable_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ecc_buffer_r <= ecc_buffer_nxt;
  end

  assign o_ecc_corrected = ecc_corrected_r;
  assign o_ecc_uncorrectable = ecc_uncorrectable_r;
  assign o_ecc_buffer = ecc_buffer_r;

  a_one_free_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_overlap == '0);

  a_free_bound_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_free_valid |-> !free_map[i_free_slot]);

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (req_grant & ~req_valid) == '0);

  a_plane_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_plane_valid && !i_plane_ready |=> o_plane_valid && $stable(
      o_plane
  ));

endmodule
