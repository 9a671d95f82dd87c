module cel_scrambler
  import cel_pkg::*;
#(
    parameter int unsigned STEP = 256
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_load,
    input  logic      [DIE_W-1:0] i_die,
    input  cel_page_t             i_page,
    input  logic                  i_valid,
    input  logic      [ STEP-1:0] i_data,
    output logic      [ STEP-1:0] o_data
);

  localparam int unsigned SEED_W = 32;
  localparam logic [SEED_W-1:0] DIE_KEY = 32'h9E37_79B9;

  function automatic logic [SEED_W-1:0] die_key(logic [DIE_W-1:0] die);
    logic [SEED_W-1:0] key;
    key = '0;
    for (int unsigned d = 0; d < DIES_PER_CHANNEL; d++) begin
      if (die == DIE_W'(d)) begin
        key = d * DIE_KEY;
      end
    end
    return key;
  endfunction

  logic [SEED_W-1:0] seed_raw;
  logic [SEED_W-1:0] seed;
  logic [  STEP-1:0] key_bits;
  logic [SEED_W-1:0] unused_state;

  // a zero seed would lock the lfsr
  assign seed_raw = SEED_W'(i_page) ^ die_key(i_die);
  assign seed = (seed_raw == '0) ? 32'd1 : seed_raw;

  cel_lfsr #(
      .WIDTH(SEED_W),
      .TAPS (SCRAMBLER_TAPS),
      .STEP (STEP)
  ) u_lfsr (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_load   (i_load),
      .i_seed   (seed),
      .i_advance(i_valid),
      .o_bits   (key_bits),
      .o_state  (unused_state)
  );

  assign o_data = i_data ^ key_bits;

endmodule
