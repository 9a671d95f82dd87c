module cel_lfsr #(
    parameter int unsigned WIDTH = 32,
    parameter logic [WIDTH-1:0] TAPS = 32'h8020_0003,
    parameter int unsigned STEP = 1
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic             i_load,
    input  logic [WIDTH-1:0] i_seed,
    input  logic             i_advance,
    output logic [ STEP-1:0] o_bits,
    output logic [WIDTH-1:0] o_state
);

  localparam int unsigned MAT_W = WIDTH;

  typedef logic [WIDTH-1:0][MAT_W-1:0] state_matrix_t;
  typedef logic [STEP-1:0][MAT_W-1:0] bits_matrix_t;

  // Every output bit and next-state bit is a fixed XOR of state bits. The masks are built
  // here so that each becomes one balanced XOR tree.
  function automatic state_matrix_t step_masks(int unsigned steps);
    state_matrix_t state;
    logic [MAT_W-1:0] feedback;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      state[i] = '0;
      state[i][i] = 1'b1;
    end
    for (int unsigned n = 0; n < steps; n++) begin
      feedback = '0;
      for (int unsigned i = 0; i < WIDTH; i++) begin
        if (TAPS[i]) begin
          feedback ^= state[i];
        end
      end
      for (int unsigned i = WIDTH - 1; i > 0; i--) begin
        state[i] = state[i-1];
      end
      state[0] = feedback;
    end
    return state;
  endfunction

  function automatic bits_matrix_t output_masks();
    bits_matrix_t bits;
    state_matrix_t state;
    logic [MAT_W-1:0] feedback;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      state[i] = '0;
      state[i][i] = 1'b1;
    end
    for (int unsigned n = 0; n < STEP; n++) begin
      bits[n]  = state[WIDTH-1];
      feedback = '0;
      for (int unsigned i = 0; i < WIDTH; i++) begin
        if (TAPS[i]) begin
          feedback ^= state[i];
        end
      end
      for (int unsigned i = WIDTH - 1; i > 0; i--) begin
        state[i] = state[i-1];
      end
      state[0] = feedback;
    end
    return bits;
  endfunction

  localparam state_matrix_t NEXT_MASKS = step_masks(STEP);
  localparam bits_matrix_t BITS_MASKS = output_masks();

  logic [WIDTH-1:0] state_r;
  logic [WIDTH-1:0] state_nxt;
  logic [WIDTH-1:0] state_stepped;

  for (genvar i = 0; i < WIDTH; i++) begin : g_next
    assign state_stepped[i] = ^(NEXT_MASKS[i] & state_r);
  end

  for (genvar n = 0; n < STEP; n++) begin : g_bits
    assign o_bits[n] = ^(BITS_MASKS[n] & state_r);
  end

  always_comb begin
    state_nxt = state_r;
    if (i_load) begin
      state_nxt = i_seed;
    end else if (i_advance) begin
      state_nxt = state_stepped;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= {{(WIDTH - 1) {1'b0}}, 1'b1};
    end else begin
      state_r <= state_nxt;
    end
  end

  assign o_state = state_r;

  a_not_stuck :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load && i_seed != '0 |=> state_r != '0);

endmodule
