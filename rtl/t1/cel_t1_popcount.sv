module cel_t1_popcount #(
    parameter  int unsigned WIDTH   = 256,
    localparam int unsigned LEVELS  = $clog2(WIDTH),
    localparam int unsigned COUNT_W = LEVELS + 1
) (
    input  logic [  WIDTH-1:0] i_bits,
    output logic [COUNT_W-1:0] o_count
);

  // balanced adder tree; the upper bits of the early levels are constant zero
  logic [LEVELS:0][WIDTH-1:0][COUNT_W-1:0] sum;

  always_comb begin
    for (int unsigned v = 0; v <= LEVELS; v++) begin
      sum[v] = '0;
    end
    for (int unsigned n = 0; n < WIDTH; n++) begin
      sum[0][n] = COUNT_W'(i_bits[n]);
    end
    for (int unsigned v = 1; v <= LEVELS; v++) begin
      for (int unsigned n = 0; n < (WIDTH >> v); n++) begin
        sum[v][n] = sum[v-1][2*n] + sum[v-1][2*n+1];
      end
    end
  end

  assign o_count = sum[LEVELS][0];

  if ((1 << LEVELS) != WIDTH) begin : g_bad_width
    $error("cel_t1_popcount: WIDTH must be a power of two");
  end

endmodule
