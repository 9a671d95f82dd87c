module cel_t1_lfsr_bank #(
    localparam int unsigned SLOTS = 8,
    localparam int unsigned KMAX = 4,
    localparam int unsigned GENERATORS = SLOTS * KMAX,
    localparam int unsigned SEED_W = 31,
    localparam int unsigned U_W = 16,
    localparam int unsigned THR_W = 7
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic                              i_load,
    input logic [GENERATORS-1:0][SEED_W-1:0] i_seeds,
    input logic                              i_advance,

    // thresholds of the word issued five cycles earlier, for the variable-node stage
    output logic [SLOTS-1:0][KMAX-1:0][THR_W-1:0] o_thr5
);

  // s <= {s[29:0], s[30] ^ s[27]}, sixteen steps a cycle; the sixteen new bits form U
  localparam logic [SEED_W-1:0] TAPS = 31'h4800_0000;
  localparam int unsigned LEAD_W = U_W - 1;
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned MAG_W = 6;

  logic [GENERATORS-1:0][SEED_W-1:0] state;
  logic [SLOTS-1:0][KMAX-1:0][THR_W-1:0] thr;
  logic [SLOTS-1:0][KMAX-1:0][THR_W-1:0] thr2_r;
  logic [SLOTS-1:0][KMAX-1:0][THR_W-1:0] thr3_r;
  logic [SLOTS-1:0][KMAX-1:0][THR_W-1:0] thr4_r;
  logic [SLOTS-1:0][KMAX-1:0][THR_W-1:0] thr5_r;

  for (genvar g = 0; g < GENERATORS; g++) begin : g_gen
    logic [    U_W-1:0] uniform;
    logic [ LEAD_W-1:0] folded;
    logic [        3:0] lead;
    logic [        1:0] mantissa;
    logic [INDEX_W-1:0] index;
    logic [  MAG_W-1:0] mag;
    logic [    U_W-1:0] unused_bits;

    cel_lfsr #(
        .WIDTH(SEED_W),
        .TAPS (TAPS),
        .STEP (U_W)
    ) u_lfsr (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_load   (i_load),
        .i_seed   (i_seeds[g]),
        .i_advance(i_advance),
        .o_bits   (unused_bits),
        .o_state  (state[g])
    );

    // mirror the upper half so that the table sees U below one half
    assign uniform = state[g][U_W-1:0];
    assign folded  = uniform[U_W-1] ? ~uniform[LEAD_W-1:0] : uniform[LEAD_W-1:0];

    // leading one and the two bits below it
    always_comb begin
      lead     = '0;
      mantissa = '0;
      for (int unsigned b = 0; b < LEAD_W; b++) begin
        if (folded[b]) begin
          lead = 4'(b);
        end
      end
      if (lead >= 4'd2) begin
        mantissa = {folded[lead-4'd1], folded[lead-4'd2]};
      end else if (lead == 4'd1) begin
        mantissa = {folded[0], 1'b0};
      end
      index = (folded == '0) ? '0 : {lead + 4'd1, mantissa};
    end

    cel_t1_thr_rom u_rom (
        .i_index(index),
        .o_mag  (mag)
    );

    assign thr[g/KMAX][g%KMAX] = uniform[U_W-1] ? ~{1'b0, mag} : {1'b0, mag};
  end

  // the generators leap in stage 0, so their thresholds are ready in stage 1
  always_ff @(posedge i_clk) begin
    thr2_r <= thr;
    thr3_r <= thr2_r;
    thr4_r <= thr3_r;
    thr5_r <= thr4_r;
  end

  assign o_thr5 = thr5_r;

  a_load_not_advance :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_load |-> !i_advance);

endmodule
