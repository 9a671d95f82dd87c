module cel_fb_rd_lane
  import cel_pkg::*;
#(
    localparam int unsigned PLANE_IDX_W = $clog2(FB_PLANES),
    localparam int unsigned BANK_W = $clog2(FB_BANKS),
    localparam int unsigned ROWS_PER_PLANE = (FB_PLANE_WORDS + FB_BANKS - 2) / FB_BANKS + 1,
    localparam int unsigned BANK_ROW_W = $clog2(FB_PLANES * ROWS_PER_PLANE)
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic           i_req_valid,
    output logic           o_req_ready,
    input  cel_fb_rd_req_t i_req,

    output logic                  o_bank_valid,
    output logic [    BANK_W-1:0] o_bank,
    output logic [BANK_ROW_W-1:0] o_row,
    input  logic                  i_bank_grant,

    input logic [FB_BANKS-1:0]        i_bank_valid,
    input logic [FB_BANKS-1:0][Z-1:0] i_bank_data,
    input logic [FB_BANKS-1:0]        i_bank_single,
    input logic [FB_BANKS-1:0]        i_bank_double,

    output logic         o_valid,
    input  logic         i_ready,
    output cel_fb_word_t o_word,

    output logic                      o_release_valid,
    output logic [FB_HARD_SLOT_W-1:0] o_release_slot,
    output logic                      o_ecc_corrected,
    output logic                      o_ecc_uncorrectable,
    output cel_fb_slot_t              o_ecc_buffer
);

  // Words are read three cycles ahead of the queue, and a queue of five keeps one word a cycle
  // going with registered credits.
  localparam int unsigned QUEUE_DEPTH = 5;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned RECOVERY_PLANES = 3;

  typedef struct packed {
    logic [BANK_W-1:0]         bank;
    logic [COL_W-1:0]          col;
    logic                      last;
    logic                      free_at_end;
    logic [FB_HARD_SLOT_W-1:0] hard_slot;
    cel_fb_slot_t              buffer;
  } flight_t;

  typedef struct packed {
    logic [PLANE_IDX_W-1:0]    plane;
    logic [FB_WORD_W-1:0]      words;
    logic [FB_WORD_W-1:0]      payload_words;
    logic [COL_W-1:0]          kb;
    logic                      free_at_end;
    logic [FB_HARD_SLOT_W-1:0] hard_slot;
    cel_fb_slot_t              buffer;
  } stream_t;

  // stream being issued, and the next one waiting behind it
  logic                             active_r;
  logic                             active_nxt;
  stream_t                          stream_r;
  stream_t                          stream_nxt;
  logic         [    FB_WORD_W-1:0] word_r;
  logic         [    FB_WORD_W-1:0] word_nxt;
  logic         [        COL_W-1:0] col_r;
  logic         [        COL_W-1:0] col_nxt;
  logic                             waiting_r;
  logic                             waiting_nxt;
  stream_t                          waiting_stream_r;
  stream_t                          waiting_stream_nxt;
  logic                             flight1_valid_r;
  logic                             flight2_valid_r;
  logic                             flight3_valid_r;
  flight_t                          flight1_r;
  flight_t                          flight2_r;
  flight_t                          flight3_r;
  flight_t                          flight_now;

  logic                             take;
  logic                             issue;
  logic                             last_issue;
  logic                             free_to_load;
  logic         [             15:0] payload_cols;
  stream_t                          requested;
  logic         [QUEUE_COUNT_W-1:0] queue_count;
  logic                             queue_ready;
  cel_fb_word_t                     arriving;

  assign o_req_ready = !waiting_r;
  assign take = i_req_valid && o_req_ready;
  assign payload_cols = (i_req.payload_bits + 16'(Z - 1)) >> Z_W;

  always_comb begin
    requested               = '0;
    requested.words         = FB_WORD_W'(payload_cols) + FB_WORD_W'(i_req.mb);
    requested.payload_words = FB_WORD_W'(payload_cols);
    requested.kb            = i_req.kb;
    requested.free_at_end   = i_req.free_at_end && !i_req.buffer.recovery;
    requested.hard_slot     = i_req.buffer.index[FB_HARD_SLOT_W-1:0];
    requested.buffer        = i_req.buffer;
    if (i_req.buffer.recovery) begin
      requested.plane = PLANE_IDX_W'(HARD_SLOTS) +
          PLANE_IDX_W'(i_req.buffer.index) * PLANE_IDX_W'(RECOVERY_PLANES) +
          PLANE_IDX_W'(i_req.plane);
    end else begin
      requested.plane = PLANE_IDX_W'(i_req.buffer.index);
    end
  end

  // registered credits: queued plus in flight
  assign o_bank_valid = active_r && ((32'(queue_count) + 32'(flight1_valid_r) +
      32'(flight2_valid_r) + 32'(flight3_valid_r)) < QUEUE_DEPTH);
  assign issue = o_bank_valid && i_bank_grant;
  assign last_issue = (word_r == stream_r.words - 1'b1);
  assign free_to_load = !active_r || (issue && last_issue);

  cel_fb_addr u_addr (
      .i_plane(stream_r.plane),
      .i_word (word_r),
      .o_bank (o_bank),
      .o_row  (o_row)
  );

  // The next stream starts in the cycle after the last word of the current one is issued.
  always_comb begin
    active_nxt         = active_r;
    stream_nxt         = stream_r;
    word_nxt           = word_r;
    col_nxt            = col_r;
    waiting_nxt        = waiting_r;
    waiting_stream_nxt = waiting_stream_r;

    // payload columns, then the parity columns from kb
    if (issue) begin
      word_nxt = word_r + 1'b1;
      col_nxt  = (word_r + 1'b1 == stream_r.payload_words) ? stream_r.kb : col_r + 1'b1;
      if (last_issue) begin
        active_nxt = 1'b0;
      end
    end

    if (free_to_load && waiting_r) begin
      active_nxt  = 1'b1;
      stream_nxt  = waiting_stream_r;
      word_nxt    = '0;
      col_nxt     = '0;
      waiting_nxt = 1'b0;
    end else if (free_to_load && take) begin
      active_nxt = 1'b1;
      stream_nxt = requested;
      word_nxt   = '0;
      col_nxt    = '0;
    end

    if (take && !(free_to_load && !waiting_r)) begin
      waiting_nxt        = 1'b1;
      waiting_stream_nxt = requested;
    end
  end

  always_comb begin
    flight_now             = '0;
    flight_now.bank        = o_bank;
    flight_now.col         = col_r;
    flight_now.last        = last_issue;
    flight_now.free_at_end = stream_r.free_at_end && last_issue;
    flight_now.hard_slot   = stream_r.hard_slot;
    flight_now.buffer      = stream_r.buffer;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r        <= 1'b0;
      waiting_r       <= 1'b0;
      flight1_valid_r <= 1'b0;
      flight2_valid_r <= 1'b0;
      flight3_valid_r <= 1'b0;
    end else begin
      active_r        <= active_nxt;
      waiting_r       <= waiting_nxt;
      flight1_valid_r <= issue;
      flight2_valid_r <= flight1_valid_r;
      flight3_valid_r <= flight2_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    stream_r         <= stream_nxt;
    word_r           <= word_nxt;
    col_r            <= col_nxt;
    waiting_stream_r <= waiting_stream_nxt;
    flight1_r        <= flight_now;
    flight2_r        <= flight1_r;
    flight3_r        <= flight2_r;
  end

  // corrected word from the bank that served it
  always_comb begin
    arriving          = '0;
    arriving.col      = flight3_r.col;
    arriving.last     = flight3_r.last;
    arriving.data     = i_bank_data[flight3_r.bank];
    arriving.ecc_fail = i_bank_double[flight3_r.bank];
  end

  cel_fifo #(
      .WIDTH($bits(cel_fb_word_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(flight3_valid_r),
      .o_ready(queue_ready),
      .i_data (arriving),
      .o_valid(o_valid),
      .i_ready(i_ready),
      .o_data (o_word),
      .o_count(queue_count)
  );

  assign o_release_valid = flight3_valid_r && flight3_r.free_at_end;
  assign o_release_slot = flight3_r.hard_slot;
  assign o_ecc_corrected = flight3_valid_r && i_bank_single[flight3_r.bank];
  assign o_ecc_uncorrectable = flight3_valid_r && i_bank_double[flight3_r.bank];
  assign o_ecc_buffer = flight3_r.buffer;

  a_queue_space :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) flight3_valid_r |-> queue_ready);

  a_bank_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      flight3_valid_r |-> i_bank_valid[flight3_r.bank]);

  a_request_size :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (32'(payload_cols) + 32'(i_req.mb) <= FB_PLANE_WORDS) && (i_req.mb != '0)
      && (32'(payload_cols) <= 32'(i_req.kb)));

  a_request_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (i_req.buffer.recovery ? (32'(i_req.buffer.index) < RECOVERY_SLOTS) &&
                (32'(i_req.plane) < RECOVERY_PLANES) : (32'(i_req.buffer.index) < HARD_SLOTS)));

  a_word_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_word
  ));

endmodule
