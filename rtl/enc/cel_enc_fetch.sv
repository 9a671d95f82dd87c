module cel_enc_fetch
  import cel_pkg::*;
  import cel_enc_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_accept,
    input  logic           [  CTX_W-1:0] i_accept_ctx,
    input  cel_enc_ctx_t   [NUM_CTX-1:0] i_ctx,
    input  logic           [NUM_CTX-1:0] i_dropped,
    output logic                         o_start,
    output logic                         o_skip,
    output logic           [  CTX_W-1:0] o_event_ctx,
    output logic                         o_rd_req_valid,
    input  logic                         i_rd_req_ready,
    output cel_axi_req_t                 o_rd_req,
    output logic                         o_frame_valid,
    input  logic                         i_frame_pop,
    output cel_enc_frame_t               o_frame
);

  localparam int unsigned FRAME_FIFO_DEPTH = NUM_CTX * FRAMES_PER_SECTOR;
  localparam int unsigned ORDER_COUNT_W = $clog2(NUM_CTX + 1);
  localparam int unsigned FRAME_COUNT_W = $clog2(FRAME_FIFO_DEPTH + 1);

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_DATA = 2'd1,
    ST_META = 2'd2,
    ST_PAD  = 2'd3
  } state_e;

  state_e                             state_r;
  state_e                             state_nxt;
  logic           [        CTX_W-1:0] ctx_r;
  logic           [        CTX_W-1:0] ctx_nxt;
  logic           [      FRAME_W-1:0] frame_r;
  logic           [      FRAME_W-1:0] frame_nxt;
  logic                               req_valid_r;
  logic                               req_valid_nxt;
  cel_axi_req_t                       req_r;
  cel_axi_req_t                       req_nxt;

  logic                               order_valid;
  logic                               order_pop;
  logic           [        CTX_W-1:0] order_ctx;
  logic                               order_ready;
  logic           [ORDER_COUNT_W-1:0] order_count;
  logic           [FRAME_COUNT_W-1:0] frame_count;
  logic                               unused_counts;
  logic                               frame_push;
  logic                               frame_ready;
  cel_enc_frame_t                     frame_hdr;
  logic                               emit;
  logic                               last_frame;
  state_e                             after_data;
  state_e                             after_meta;
  state_e                             next_frame_state;

  logic           [       META_W-1:0] meta_bytes;
  logic           [META_OFFSET_W-1:0] meta_offset;
  logic           [       META_W-1:0] meta_start_beat;
  logic           [       META_W-1:0] meta_span;
  logic           [ META_SLOTS_W-1:0] meta_beats;
  logic           [ META_SLOTS_W-1:0] meta_slots;
  logic                               meta_skew;
  logic                               pad;
  logic           [   AXI_ADDR_W-1:0] data_addr;
  logic           [   AXI_ADDR_W-1:0] meta_addr;

  // jobs in acceptance order
  cel_fifo #(
      .WIDTH(CTX_W),
      .DEPTH(NUM_CTX)
  ) u_order (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_accept),
      .o_ready(order_ready),
      .i_data (i_accept_ctx),
      .o_valid(order_valid),
      .i_ready(order_pop),
      .o_data (order_ctx),
      .o_count(order_count)
  );

  assign unused_counts = ^{order_count, frame_count};

  // frame geometry
  assign meta_bytes = i_ctx[ctx_r].meta_bytes;
  assign last_frame = (32'(frame_r) == FRAMES_PER_SECTOR - 1);

  // The second frame of a split sector takes its metadata from byte M/2, which need not be
  // aligned to a bus word; the assembler realigns it by meta_offset bytes.
  always_comb begin
    meta_offset     = '0;
    meta_start_beat = '0;
    if (frame_r != '0) begin
      meta_offset     = META_OFFSET_W'(meta_bytes);
      meta_start_beat = meta_bytes >> COL_BYTES_LOG2;
    end
  end

  assign meta_span = meta_bytes + META_W'(meta_offset) + META_W'(COL_BYTES - 1);
  assign meta_beats = (meta_bytes == '0) ? '0 : META_SLOTS_W'(meta_span >> COL_BYTES_LOG2);
  assign meta_skew = (meta_offset != '0);
  assign meta_slots = META_SLOTS_W'(i_ctx[ctx_r].meta_cols) + META_SLOTS_W'(meta_skew);
  // When the crc starts a column of its own, a frame has one column more than it has bus words.
  // The pad request reads the frame's first data word again to give the assembler that cycle,
  // so the payload path never stalls and payload reads need no buffer.
  assign pad = (meta_slots != meta_beats);

  assign data_addr = (frame_r != '0) ? i_ctx[ctx_r].job.data_addr + AXI_ADDR_W'(FRAME_DATA_BYTES)
                                     : i_ctx[ctx_r].job.data_addr;
  assign meta_addr = i_ctx[ctx_r].job.meta_addr + (AXI_ADDR_W'(meta_start_beat) << COL_BYTES_LOG2);

  always_comb begin
    frame_hdr             = '0;
    frame_hdr.ctx         = ctx_r;
    frame_hdr.frame       = frame_r;
    frame_hdr.meta_bytes  = meta_bytes;
    frame_hdr.meta_offset = meta_offset;
    frame_hdr.meta_beats  = meta_beats;
    frame_hdr.meta_slots  = meta_slots;
    frame_hdr.meta_skew   = meta_skew;
    frame_hdr.meta_cols   = i_ctx[ctx_r].meta_cols;
  end

  // request sequence: data, metadata, pad
  assign emit = !req_valid_r || i_rd_req_ready;
  assign next_frame_state = last_frame ? ST_IDLE : ST_DATA;
  assign after_meta = pad ? ST_PAD : next_frame_state;
  assign after_data = (meta_beats != '0) ? ST_META : after_meta;

  always_comb begin
    state_nxt     = state_r;
    ctx_nxt       = ctx_r;
    frame_nxt     = frame_r;
    req_valid_nxt = req_valid_r && !i_rd_req_ready;
    req_nxt       = req_r;
    order_pop     = 1'b0;
    frame_push    = 1'b0;
    o_start       = 1'b0;
    o_skip        = 1'b0;

    case (state_r)
      ST_IDLE: begin
        if (order_valid) begin
          order_pop = 1'b1;
          ctx_nxt   = order_ctx;
          frame_nxt = '0;
          if (i_dropped[order_ctx]) begin
            o_skip = 1'b1;
          end else begin
            o_start   = 1'b1;
            state_nxt = ST_DATA;
          end
        end
      end
      ST_DATA: begin
        if (emit && frame_ready) begin
          frame_push    = 1'b1;
          req_valid_nxt = 1'b1;
          req_nxt.addr  = data_addr;
          req_nxt.beats = AXI_LEN_W'(DATA_COLS);
          state_nxt     = after_data;
          if (after_data == ST_DATA) begin
            frame_nxt = frame_r + 1'b1;
          end
        end
      end
      ST_META: begin
        if (emit) begin
          req_valid_nxt = 1'b1;
          req_nxt.addr  = meta_addr;
          req_nxt.beats = AXI_LEN_W'(meta_beats);
          state_nxt     = after_meta;
          if (after_meta == ST_DATA) begin
            frame_nxt = frame_r + 1'b1;
          end
        end
      end
      ST_PAD: begin
        if (emit) begin
          req_valid_nxt = 1'b1;
          req_nxt.addr  = data_addr;
          req_nxt.beats = AXI_LEN_W'(1);
          state_nxt     = next_frame_state;
          if (next_frame_state == ST_DATA) begin
            frame_nxt = frame_r + 1'b1;
          end
        end
      end
      default: state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r     <= ST_IDLE;
      req_valid_r <= 1'b0;
    end else begin
      state_r     <= state_nxt;
      req_valid_r <= req_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    ctx_r   <= ctx_nxt;
    frame_r <= frame_nxt;
    req_r   <= req_nxt;
  end

  assign o_rd_req_valid = req_valid_r;
  assign o_rd_req = req_r;
  assign o_event_ctx = (state_r == ST_IDLE) ? order_ctx : ctx_r;

  // frames issued, waiting for their data
  cel_fifo #(
      .WIDTH($bits(cel_enc_frame_t)),
      .DEPTH(FRAME_FIFO_DEPTH)
  ) u_frames (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(frame_push),
      .o_ready(frame_ready),
      .i_data (frame_hdr),
      .o_valid(o_frame_valid),
      .i_ready(i_frame_pop),
      .o_data (o_frame),
      .o_count(frame_count)
  );

  a_order_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_accept |-> order_ready);

  a_req_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_pad_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_META |-> meta_slots >= meta_beats && meta_slots <= meta_beats + 1'b1);

endmodule
