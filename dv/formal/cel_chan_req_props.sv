module cel_chan_req_props
  import cel_pkg::*;
  import cel_chan_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [5:0] i_credits,
    input logic       rreq_issue,
    input logic       i_pop,

    input logic                        rreq_valid_r,
    input logic [CHAN_OUT_COUNT_W-1:0] count_r
);

  // the formal flow reads the design with this module empty, then reads it again with its
  // assertions, which the design's own SVA would keep Yosys from reading
`ifndef CEL_PROPS_BLACKBOX
  localparam int unsigned OUTSTANDING_W = CHAN_OUT_COUNT_W + 1;

  // requests issued minus requests retired
  logic [OUTSTANDING_W-1:0] outstanding_r;
  logic [OUTSTANDING_W-1:0] outstanding_nxt;

  // credits changed since the port was last idle
  logic [              5:0] credits_r;
  logic                     changed_r;
  logic                     unsettled;
  logic                     idle;

  always_comb begin
    outstanding_nxt = outstanding_r;
    if (rreq_issue) begin
      outstanding_nxt = outstanding_nxt + 1'b1;
    end
    if (i_pop) begin
      outstanding_nxt = outstanding_nxt - 1'b1;
    end
  end

  // A lower credit count applies once the requests taken before it have retired, so the limit
  // is checked only while the credits have not changed since the port was last idle.
  assign idle = (count_r == '0) && !rreq_valid_r;
  assign unsettled = changed_r || (i_credits != credits_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
      changed_r <= 1'b0;
    end else begin
      outstanding_r <= outstanding_nxt;
      changed_r <= unsettled && !idle;
    end
  end

  always_ff @(posedge i_clk) begin
    credits_r <= i_credits;
  end

  // The reader retires only an outstanding request. This bounds the inputs of a proof, and
  // simulation checks it against the reader.
`ifdef FORMAL
  cel_formal_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  m_pop_outstanding :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || (outstanding_r != '0));
`else
  m_pop_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_pop || (outstanding_r != '0));
`endif
  // credit count
  p_count_outstanding :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) == 32'(outstanding_r));

  p_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) < CHAN_OUT_DEPTH);

  p_credit_ceiling :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(count_r) + 32'(rreq_valid_r) < (1 << $bits(
      i_credits
  )));

  p_credit_limit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unsettled || (32'(count_r) + 32'(rreq_valid_r) <= 32'(i_credits)));
`endif

endmodule
