module cel_formal_start (
    input logic i_clk,
    input logic i_rst_n
);

  logic first_r = 1'b1;

  always_ff @(posedge i_clk) begin
    first_r <= 1'b0;
  end

  // every proof starts in reset
  always_comb begin
    assume (!first_r || !i_rst_n);
  end

endmodule
