module cel_t1_front
  import cel_pkg::*;
#(
    localparam int unsigned SLOTS = 8,
    localparam int unsigned KMAX = 4,
    localparam int unsigned S_W = 6,
    localparam int unsigned PARAM_W = S_W + 1,
    localparam int unsigned ROWS = KMAX / 2 + 1,
    localparam int unsigned EDGE_W = S_W + KMAX,
    localparam int unsigned TOTAL_W = Z * KMAX,
    localparam int unsigned CODE_WORDS = NB_MAX,
    localparam int unsigned WORD_W = $clog2(CODE_WORDS)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [2:0] i_k,
    input logic [1:0] i_beta,

    // stage 0: totals of the rows of the issued word, and its edge words
    input logic [ SLOTS-1:0][TOTAL_W-1:0] i_total0,
    input logic                           i_valid0,
    input logic [ SLOTS-1:0]              i_live0,
    input logic [WORD_W-1:0]              i_word0,

    // stage 1: gather shift and edge read
    input  logic                         i_valid1,
    input  logic                         i_pass0_1,
    input  logic [SLOTS-1:0][   Z_W-1:0] i_shift1,
    input  logic [SLOTS-1:0]             i_live1,
    output logic [SLOTS-1:0]             o_edge_re,
    output logic [SLOTS-1:0][WORD_W-1:0] o_edge_raddr,

    // stage 2: message value and relaxation
    input logic                           i_pass0_2,
    input logic [SLOTS-1:0][Z*EDGE_W-1:0] i_edge_rdata,

    // stage 3: transfer function
    input logic i_pass0_3,

    // stage 3 output, valid in stage 4
    output logic [SLOTS-1:0][  Z*S_W-1:0] o_state4,
    output logic [SLOTS-1:0][TOTAL_W-1:0] o_msg4
);

  logic [SLOTS-1:0][TOTAL_W-1:0] total_r;

  logic [ ROWS-1:0]              relax_rom;
  logic [ ROWS-1:0][PARAM_W-1:0] add_rom;
  logic [ ROWS-1:0][PARAM_W-1:0] upper_rom;
  logic [ ROWS-1:0][PARAM_W-1:0] lower_rom;
  logic [ ROWS-1:0]              relax_r;
  logic [ ROWS-1:0][PARAM_W-1:0] add_r;
  logic [ ROWS-1:0][PARAM_W-1:0] upper_r;
  logic [ ROWS-1:0][PARAM_W-1:0] lower_r;
  logic [ KMAX-1:0]              kmask;
  logic [SLOTS-1:0][ WORD_W-1:0] raddr_r;

  cel_t1_xfer_rom u_xfer (
      .i_beta (i_beta),
      .i_k    (i_k),
      .o_relax(relax_rom),
      .o_add  (add_rom),
      .o_upper(upper_rom),
      .o_lower(lower_rom)
  );

  // the parameters are static during a frame; the register keeps the rom off the lane paths
  always_ff @(posedge i_clk) begin
    relax_r <= relax_rom;
    add_r   <= add_rom;
    upper_r <= upper_rom;
    lower_r <= lower_rom;
  end

  always_comb begin
    for (int unsigned i = 0; i < KMAX; i++) begin
      kmask[i] = (3'(i) < i_k);
    end
  end

  // stage 0
  always_ff @(posedge i_clk) begin
    total_r <= i_total0;
  end

  // One read address register per bank limits each fanout to the tiles of its own bank. Each copy
  // loads only for its own live slot, which also keeps synthesis from merging the copies.
  always_ff @(posedge i_clk) begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      if (i_valid0 && i_live0[j]) begin
        raddr_r[j] <= i_word0;
      end
    end
  end

  // Pass 0 reads no edge word, because the frame has not written its words yet. Every edge word
  // that is read is therefore checked.
  assign o_edge_re    = (i_valid1 && !i_pass0_1) ? i_live1 : '0;
  assign o_edge_raddr = raddr_r;

  // stages 1 to 3, one module per slot so that synthesis maps the slots one at a time
  for (genvar j = 0; j < SLOTS; j++) begin : g_slot
    cel_t1_front_slot u_slot (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_k         (i_k),
        .i_beta      (i_beta),
        .i_kmask     (kmask),
        .i_relax     (relax_r),
        .i_add       (add_r),
        .i_upper     (upper_r),
        .i_lower     (lower_r),
        .i_valid1    (i_valid1),
        .i_shift1    (i_shift1[j]),
        .i_total1    (total_r[j]),
        .i_pass0_2   (i_pass0_2),
        .i_edge_rdata(i_edge_rdata[j]),
        .i_pass0_3   (i_pass0_3),
        .o_state4    (o_state4[j]),
        .o_msg4      (o_msg4[j])
    );
  end

  a_k_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid1 |-> i_k >= 3'd1 && i_k <= 3'(KMAX));

endmodule
