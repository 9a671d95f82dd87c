module cel_chan_wr
  import cel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic         i_cw_valid,
    output logic         o_cw_ready,
    input  cel_cw_beat_t i_cw,
    output logic         o_cw_sent,

    output logic                   o_wr_tvalid,
    input  logic                   i_wr_tready,
    output logic [CHAN_DATA_W-1:0] o_wr_tdata,
    output logic [CHAN_KEEP_W-1:0] o_wr_tkeep,
    output logic                   o_wr_tlast,
    output logic [  WR_USER_W-1:0] o_wr_tuser
);

  cel_cw_beat_t       cw_out;
  logic         [1:0] cw_count;
  logic               cw_fifo_ready;
  logic               cw_open;
  logic               cw_in_packet_r;
  logic               cw_in_packet_nxt;

  // A packet starts only into an empty buffer, so its first beat is on o_wr_tvalid in the next
  // cycle. The encoder relies on this to decide exactly when a job has been presented.
  assign cw_open = cw_in_packet_r || (cw_count == '0);
  assign o_cw_ready = cw_fifo_ready && cw_open;

  always_comb begin
    cw_in_packet_nxt = cw_in_packet_r;
    if (i_cw_valid && o_cw_ready) begin
      cw_in_packet_nxt = !i_cw.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cw_in_packet_r <= 1'b0;
    end else begin
      cw_in_packet_r <= cw_in_packet_nxt;
    end
  end

  cel_fifo #(
      .WIDTH($bits(cel_cw_beat_t)),
      .DEPTH(2)
  ) u_cw (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_cw_valid && cw_open),
      .o_ready(cw_fifo_ready),
      .i_data (i_cw),
      .o_valid(o_wr_tvalid),
      .i_ready(i_wr_tready),
      .o_data (cw_out),
      .o_count(cw_count)
  );

  assign o_wr_tdata = cw_out.data;
  assign o_wr_tkeep = cw_out.keep;
  // The buffer has no reset, so the last flag is qualified with valid to keep it known from
  // reset on.
  assign o_wr_tlast = o_wr_tvalid && cw_out.last;
  assign o_wr_tuser = cw_out.user;
  assign o_cw_sent  = o_wr_tvalid && i_wr_tready && o_wr_tlast;

  a_wr_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_wr_tvalid && !i_wr_tready |=> o_wr_tvalid && $stable(
      o_wr_tdata
  ) && $stable(
      o_wr_tkeep
  ) && $stable(
      o_wr_tlast
  ) && $stable(
      o_wr_tuser
  ));

  a_wr_start_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cw_valid && o_cw_ready && !cw_in_packet_r |-> cw_count == '0);

endmodule
