module cel_seq_chan_req
  import cel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                        i_write,
    input logic           [CHAN_W-1:0] i_write_channel,
    input cel_chan_req_t               i_write_req,
    input cel_fb_target_t              i_write_target,
    input logic                        i_withdraw,
    input logic           [CHAN_W-1:0] i_withdraw_channel,

    output logic           [NUM_CHANNELS-1:0] o_held,
    output logic           [NUM_CHANNELS-1:0] o_taken,
    output logic           [NUM_CHANNELS-1:0] o_req_valid,
    input  logic           [NUM_CHANNELS-1:0] i_req_ready,
    output cel_chan_req_t  [NUM_CHANNELS-1:0] o_req,
    output cel_fb_target_t [NUM_CHANNELS-1:0] o_req_target
);

  logic           [NUM_CHANNELS-1:0] out_valid_r;
  logic           [NUM_CHANNELS-1:0] out_valid_nxt;
  cel_chan_req_t  [NUM_CHANNELS-1:0] out_req_r;
  cel_chan_req_t  [NUM_CHANNELS-1:0] out_req_nxt;
  cel_fb_target_t [NUM_CHANNELS-1:0] out_target_r;
  cel_fb_target_t [NUM_CHANNELS-1:0] out_target_nxt;
  logic           [NUM_CHANNELS-1:0] out_taken;

  always_comb begin
    out_valid_nxt = out_valid_r & ~out_taken;
    out_req_nxt = out_req_r;
    out_target_nxt = out_target_r;
    if (i_write) begin
      out_valid_nxt[i_write_channel] = 1'b1;
      out_req_nxt[i_write_channel] = i_write_req;
      out_target_nxt[i_write_channel] = i_write_target;
    end
    if (i_withdraw) begin
      out_valid_nxt[i_withdraw_channel] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= '0;
    end else begin
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    out_req_r <= out_req_nxt;
    out_target_r <= out_target_nxt;
  end

  assign o_held  = out_valid_r;
  assign o_taken = out_taken;

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_channel
    assign out_taken[c] = o_req_valid[c] && i_req_ready[c];
    assign o_req_valid[c] = out_valid_r[c];
    assign o_req[c] = out_req_r[c];
    assign o_req_target[c] = out_target_r[c];

    // a request leaves only on its handshake, or when its job is dropped
    a_request_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_req_valid[c] && !i_req_ready[c] && !(i_withdraw && (i_withdraw_channel == CHAN_W'(c)))
        |=> o_req_valid[c] && $stable(
        o_req[c]
    ) && $stable(
        o_req_target[c]
    ));
  end

  a_request_write_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> !out_valid_r[i_write_channel]);

  a_withdraw_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_withdraw |-> out_valid_r[i_withdraw_channel] && !out_taken[i_withdraw_channel]);

endmodule
