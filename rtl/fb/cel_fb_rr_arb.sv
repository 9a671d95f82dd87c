module cel_fb_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic [N-1:0] i_req,
    input  logic         i_advance,
    output logic [N-1:0] o_grant
);

  // requesters above the last grant go first
  logic [N-1:0] above_r;
  logic [N-1:0] above_nxt;
  logic [N-1:0] masked;
  logic [N-1:0] pick_masked;
  logic [N-1:0] pick_any;

  assign masked = i_req & above_r;
  assign pick_masked = masked & (~masked + 1'b1);
  assign pick_any = i_req & (~i_req + 1'b1);
  assign o_grant = (masked != '0) ? pick_masked : pick_any;

  always_comb begin
    above_nxt = above_r;
    if (i_advance && (o_grant != '0)) begin
      above_nxt = ~((o_grant << 1) - 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      above_r <= '1;
    end else begin
      above_r <= above_nxt;
    end
  end

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant));

  a_grant_requested :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_req) == '0);

  a_grant_some :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_req != '0) |-> (o_grant != '0));

endmodule
