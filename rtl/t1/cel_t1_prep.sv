module cel_t1_prep
  import cel_pkg::*;
#(
    localparam int unsigned SLOTS = 8,
    localparam int unsigned KMAX = 4,
    localparam int unsigned GENERATORS = SLOTS * KMAX,
    localparam int unsigned SEED_W = 31,
    localparam int unsigned CODE_WORDS = NB_MAX,
    localparam int unsigned WORD_ADDR_W = $clog2(NUM_CODES * CODE_WORDS),
    localparam int unsigned START_ADDR_W = $clog2(NUM_CODES * NB_MAX),
    localparam int unsigned WIDX_W = $clog2(CODE_WORDS + 1),
    localparam int unsigned PRIOR_W = 6
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                                       i_go,
    input  cel_t1_job_t                                i_job,
    input  cel_code_dims_t [NUM_CODES-1:0]             i_dims,
    input  logic           [NUM_CODES-1:0][WIDX_W-1:0] i_info_words,
    input  logic           [NUM_CODES-1:0][WIDX_W-1:0] i_parity_words,
    input  logic           [          2:0]             i_k,
    input  logic           [          1:0]             i_beta,
    input  logic           [          2:0]             i_alpha,
    input  logic           [          7:0]             i_iter_cap,
    input  logic           [         31:0]             i_seed,
    output logic                                       o_busy,

    output logic                    o_start_re,
    output logic [START_ADDR_W-1:0] o_start_addr,
    input  logic [      WIDX_W-1:0] i_start_data,
    input  logic                    i_start_error,

    output logic                               o_done,
    output logic                               o_fresh,
    output logic [WORD_ADDR_W-1:0]             o_base,
    output logic [     WIDX_W-1:0]             o_info_words,
    output logic [     WIDX_W-1:0]             o_parity_base,
    output logic [     WIDX_W-1:0]             o_length,
    output logic [      COL_W-1:0]             o_pc,
    output logic [      COL_W-1:0]             o_kb,
    output logic [      COL_W-1:0]             o_nfc,
    output logic [          Z_W:0]             o_tail,
    output logic [            2:0]             o_k,
    output logic [            1:0]             o_beta,
    output logic [    PRIOR_W-1:0]             o_prior,
    output logic [            7:0]             o_cap,
    output logic [ GENERATORS-1:0][SEED_W-1:0] o_seeds
);

  localparam logic [31:0] GOLDEN = 32'h9E37_79B9;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DIMS,
    ST_LOOKUP,
    ST_GAP,
    ST_SIZES,
    ST_SEEDS,
    ST_DONE
  } state_e;

  state_e                   state_r;
  state_e                   state_nxt;
  logic   [     CODE_W-1:0] code_r;
  logic   [      DIE_W-1:0] die_r;
  logic   [           31:0] page_r;
  logic   [            7:0] rung_r;
  logic   [            2:0] k_r;
  logic   [            1:0] beta_r;
  logic   [            2:0] alpha_r;
  logic   [            7:0] cap_r;
  logic   [           31:0] seed_r;
  logic   [       MB_W-1:0] mb_r;
  logic   [      COL_W-1:0] nb_r;
  logic   [     WIDX_W-1:0] code_info_r;
  logic   [     WIDX_W-1:0] code_parity_r;
  logic   [     WIDX_W-1:0] info_words_r;
  logic   [     WIDX_W-1:0] length_r;
  logic   [      COL_W-1:0] pc_r;
  logic   [      COL_W-1:0] kb_r;
  logic   [          Z_W:0] tail_r;
  logic   [WORD_ADDR_W-1:0] base_r;
  logic   [           31:0] mix_base_r;
  logic                     seed_start_r;

  logic   [           15:0] payload_bits;
  logic   [      COL_W-1:0] payload_cols;
  logic   [           31:0] die_mix;
  logic                     seeds_done;
  logic   [    PRIOR_W-1:0] prior;
  logic                     unused_slot;
  logic   [            2:0] k_clamped;

  assign payload_bits = i_job.payload_bits;
  assign unused_slot  = ^i_job.slot;
  assign payload_cols = COL_W'((payload_bits + 16'(Z - 1)) >> Z_W);

  // die times the golden ratio constant
  always_comb begin
    die_mix = '0;
    for (int unsigned b = 0; b < DIE_W; b++) begin
      if (die_r[b]) begin
        die_mix = die_mix + (GOLDEN << b);
      end
    end
  end

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:   if (i_go) state_nxt = ST_DIMS;
      ST_DIMS:   state_nxt = ST_LOOKUP;
      ST_LOOKUP: state_nxt = ST_GAP;
      ST_GAP:    state_nxt = ST_SIZES;
      ST_SIZES:  state_nxt = ST_SEEDS;
      ST_SEEDS:  if (seeds_done && !seed_start_r) state_nxt = ST_DONE;
      ST_DONE:   if (i_go) state_nxt = ST_DIMS;
      default:   state_nxt = ST_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_IDLE;
      seed_start_r <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      seed_start_r <= (state_r == ST_DIMS);
    end
  end

  // frame constants
  always_ff @(posedge i_clk) begin
    if (i_go) begin
      code_r <= i_job.code;
      die_r <= i_job.die;
      page_r <= i_job.page;
      rung_r <= i_job.attempt;
      k_r <= i_k;
      beta_r <= i_beta;
      alpha_r <= i_alpha;
      cap_r <= i_iter_cap;
      seed_r <= i_seed;
      mb_r <= i_dims[i_job.code].mb;
      nb_r <= i_dims[i_job.code].nb;
      code_info_r <= i_info_words[i_job.code];
      code_parity_r <= i_parity_words[i_job.code];
      pc_r <= payload_cols;
      tail_r <= (payload_bits[Z_W-1:0] == '0) ? (Z_W + 1)'(Z) : {1'b0, payload_bits[Z_W-1:0]};
    end
    if (state_r == ST_DIMS) begin
      kb_r       <= nb_r - COL_W'(mb_r);
      base_r     <= WORD_ADDR_W'(code_r) * WORD_ADDR_W'(CODE_WORDS);
      mix_base_r <= seed_r ^ page_r ^ die_mix;
    end
    // an uncorrectable start gives the whole information part, which the failed decode reads
    if (state_r == ST_GAP) begin
      info_words_r <= i_start_error ? code_info_r : i_start_data;
    end
    if (state_r == ST_SIZES) begin
      length_r <= info_words_r + code_parity_r;
    end
  end

  // information words up to the one that holds the last payload column
  assign o_start_re   = (state_r == ST_LOOKUP);
  assign o_start_addr = START_ADDR_W'(code_r) * START_ADDR_W'(NB_MAX) + START_ADDR_W'(pc_r - 1'b1);

  cel_t1_seed_gen #(
      .GENERATORS(GENERATORS),
      .SEED_W    (SEED_W)
  ) u_seed_gen (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_start(seed_start_r),
      .i_base (mix_base_r),
      .i_rung (rung_r),
      .o_done (seeds_done),
      .o_seeds(o_seeds)
  );

  cel_t1_prior_rom u_prior (
      .i_alpha(alpha_r),
      .o_prior(prior)
  );

  assign k_clamped = (k_r == '0) ? 3'd1 : (k_r > 3'(KMAX)) ? 3'(KMAX) : k_r;

  assign o_busy = (state_r != ST_IDLE) && (state_r != ST_DONE);
  assign o_done = (state_r == ST_DONE);

  // the frame takes the registers as they are when pass 0 starts, so a change since the setup
  // began sends the frame through setup again
  assign o_fresh = (k_r == i_k) && (beta_r == i_beta) && (alpha_r == i_alpha)
      && (cap_r == i_iter_cap) && (seed_r == i_seed);
  assign o_base = base_r;
  assign o_info_words = info_words_r;
  assign o_parity_base = code_info_r;
  assign o_length = length_r;
  assign o_pc = pc_r;
  assign o_kb = kb_r;
  assign o_nfc = pc_r + COL_W'(mb_r);
  assign o_tail = tail_r;
  assign o_k = k_clamped;
  assign o_beta = beta_r;
  assign o_prior = prior;
  assign o_cap = cap_r;

  a_go_when_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> !o_busy);

  a_payload_fits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_r == ST_GAP |-> pc_r <= kb_r);

  a_pass_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |-> o_length > WIDX_W'(SLOTS));

endmodule
