module cel_oc_dump
  import cel_pkg::*;
  import cel_oc_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    output logic                          o_load_ready,
    input  logic                          i_load,
    input  logic         [Z*FB_LLR_W-1:0] i_load_llr,
    input  logic         [ OC_HALF_W-1:0] i_load_halves,
    input  logic                          i_load_end,
    input  logic         [OC_FRAME_W-1:0] i_load_frame,
    input  logic                          i_room,
    output logic                          o_beat_valid,
    output cel_oc_beat_t                  o_beat,
    output logic                          o_idle
);

  localparam int unsigned HALF_BITS = Z / 2;
  localparam int unsigned HALF_BYTES = OC_COL_BYTES / 2;

  // column being sent, in half beats
  logic                          column_valid_r;
  logic                          column_valid_nxt;
  logic         [Z*FB_LLR_W-1:0] column_r;
  logic         [ OC_HALF_W-1:0] halves_r;
  logic         [ OC_HALF_W-1:0] index_r;
  logic         [ OC_HALF_W-1:0] index_nxt;
  logic                          end_r;
  logic         [OC_FRAME_W-1:0] frame_r;

  // half beat left over from the previous pair
  logic                          carry_valid_r;
  logic                          carry_valid_nxt;
  logic         [ HALF_BITS-1:0] carry_r;
  logic         [ HALF_BITS-1:0] carry_nxt;

  logic         [ OC_HALF_W-1:0] remaining;
  logic         [ HALF_BITS-1:0] half_first;
  logic         [ HALF_BITS-1:0] half_second;
  logic                          flush;
  logic                          emit;
  logic                          step;
  logic                          finish;
  cel_oc_beat_t                  beat;

  assign remaining = halves_r - index_r;

  always_comb begin
    half_first  = '0;
    half_second = '0;
    for (int unsigned h = 0; h < OC_HALF_BEATS; h++) begin
      if (index_r == OC_HALF_W'(h)) begin
        half_first = column_r[h*HALF_BITS+:HALF_BITS];
      end
      if (index_r + 1'b1 == OC_HALF_W'(h)) begin
        half_second = column_r[h*HALF_BITS+:HALF_BITS];
      end
    end
  end

  // The last half beat of a frame with an odd count goes out alone, after its column has gone.
  assign flush = !column_valid_r && carry_valid_r && end_r;

  always_comb begin
    emit             = 1'b0;
    step             = 1'b0;
    column_valid_nxt = column_valid_r;
    index_nxt        = index_r;
    carry_valid_nxt  = carry_valid_r;
    carry_nxt        = carry_r;
    beat             = '0;
    beat.frame       = frame_r;

    if (flush) begin
      emit            = 1'b1;
      step            = i_room;
      beat.data       = Z'(carry_r);
      beat.strb       = OC_COL_BYTES'({HALF_BYTES{1'b1}});
      beat.req_last   = 1'b1;
      carry_valid_nxt = !step;
    end else if (column_valid_r && carry_valid_r) begin
      emit      = 1'b1;
      step      = i_room;
      beat.data = {half_first, carry_r};
      beat.strb = '1;
      if (remaining >= OC_HALF_W'(2)) begin
        carry_nxt = half_second;
        index_nxt = index_r + OC_HALF_W'(2);
      end else begin
        carry_valid_nxt = !step;
        index_nxt       = index_r + 1'b1;
      end
      beat.req_last = end_r && (remaining == OC_HALF_W'(1));
    end else if (column_valid_r && (remaining >= OC_HALF_W'(2))) begin
      emit          = 1'b1;
      step          = i_room;
      beat.data     = {half_second, half_first};
      beat.strb     = '1;
      index_nxt     = index_r + OC_HALF_W'(2);
      beat.req_last = end_r && (remaining == OC_HALF_W'(2));
    end else if (column_valid_r) begin
      if (end_r) begin
        emit          = 1'b1;
        step          = i_room;
        beat.data     = Z'(half_first);
        beat.strb     = OC_COL_BYTES'({HALF_BYTES{1'b1}});
        beat.req_last = 1'b1;
      end else begin
        step            = 1'b1;
        carry_valid_nxt = 1'b1;
        carry_nxt       = half_first;
      end
      index_nxt = index_r + 1'b1;
    end

    if (!step) begin
      index_nxt = index_r;
      carry_nxt = carry_r;
    end

    finish = column_valid_r && step && (index_nxt == halves_r);
    if (finish) begin
      column_valid_nxt = 1'b0;
    end
    if (i_load) begin
      column_valid_nxt = 1'b1;
      index_nxt        = '0;
    end
  end

  assign o_load_ready = !flush && (!column_valid_r || finish);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      column_valid_r <= 1'b0;
      carry_valid_r  <= 1'b0;
      index_r        <= '0;
    end else begin
      column_valid_r <= column_valid_nxt;
      carry_valid_r  <= carry_valid_nxt;
      index_r        <= index_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    carry_r <= carry_nxt;
    if (i_load) begin
      column_r <= i_load_llr;
      halves_r <= i_load_halves;
      end_r    <= i_load_end;
      frame_r  <= i_load_frame;
    end
  end

  assign o_beat_valid = emit && step;
  assign o_beat = beat;
  assign o_idle = !column_valid_r && !carry_valid_r;

  a_load_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> o_load_ready);

  a_load_halves :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_load |-> i_load_halves != '0 && 32'(i_load_halves) <= OC_HALF_BEATS);

  a_index_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) column_valid_r |-> index_r < halves_r);

endmodule
