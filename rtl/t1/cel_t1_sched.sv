module cel_t1_sched
  import cel_pkg::*;
#(
    localparam int unsigned SLOTS = 8,
    localparam int unsigned ENTRY_W = 1 + ROW_W + COL_W + SHIFT_W,
    localparam int unsigned CODE_WORD_W = SLOTS * ENTRY_W,
    localparam int unsigned CODE_WORDS = NB_MAX,
    localparam int unsigned WORD_ADDR_W = $clog2(NUM_CODES * CODE_WORDS),
    localparam int unsigned WIDX_W = $clog2(CODE_WORDS + 1),
    localparam int unsigned WORD_W = $clog2(CODE_WORDS),
    localparam int unsigned PRIOR_W = 6,
    localparam int unsigned PASS_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    // frame constants, taken at i_go
    input logic                   i_go,
    input logic [WORD_ADDR_W-1:0] i_base,
    input logic [     WIDX_W-1:0] i_info_words,
    input logic [     WIDX_W-1:0] i_parity_base,
    input logic [     WIDX_W-1:0] i_length,
    input logic [      COL_W-1:0] i_pc,
    input logic [      COL_W-1:0] i_kb,
    input logic [          Z_W:0] i_tail,
    input logic [            2:0] i_k,
    input logic [            1:0] i_beta,
    input logic [    PRIOR_W-1:0] i_prior,
    input logic [     PASS_W-1:0] i_cap,

    input logic i_stop,
    input logic i_zero,

    // commit stage
    input logic              i_valid7,
    input logic              i_last_in_pass7,
    input logic              i_last_issue7,
    input logic [PASS_W-1:0] i_pass7,

    output logic                   o_word_re,
    output logic [WORD_ADDR_W-1:0] o_word_addr,
    input  logic [CODE_WORD_W-1:0] i_word,
    input  logic                   i_word_error,

    // issued word, stage 0
    output logic                         o_valid0,
    output logic [PASS_W-1:0]            o_pass0,
    output logic                         o_last_in_pass0,
    output logic                         o_last_issue0,
    output logic [WORD_W-1:0]            o_word0,
    output logic [ SLOTS-1:0]            o_live0,
    output logic [ SLOTS-1:0][ROW_W-1:0] o_row0,
    output logic [ SLOTS-1:0][COL_W-1:0] o_fc0,
    output logic [ SLOTS-1:0][  Z_W-1:0] o_shift0,

    // current frame
    output logic [        2:0] o_k,
    output logic [        1:0] o_beta,
    output logic [PRIOR_W-1:0] o_prior,
    output logic [  COL_W-1:0] o_pc,
    output logic [      Z_W:0] o_tail,

    output logic o_clear,
    output logic o_kill,
    output logic o_busy,

    output logic              o_done,
    output logic              o_converged,
    output logic              o_stopped,
    output logic [PASS_W-1:0] o_passes
);

  typedef logic [SLOTS-1:0][ENTRY_W-1:0] word_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_LEAD,
    ST_ALIGN,
    ST_RUN,
    ST_DRAIN
  } state_e;

  state_e                              state_r;
  state_e                              state_nxt;
  logic   [WORD_ADDR_W-1:0]            base_r;
  logic   [     WIDX_W-1:0]            info_words_r;
  logic   [     WIDX_W-1:0]            parity_base_r;
  logic   [     WIDX_W-1:0]            length_r;
  logic   [      COL_W-1:0]            pc_r;
  logic   [      COL_W-1:0]            kb_r;
  logic   [          Z_W:0]            tail_r;
  logic   [            2:0]            k_r;
  logic   [            1:0]            beta_r;
  logic   [    PRIOR_W-1:0]            prior_r;
  logic   [     PASS_W-1:0]            cap_r;
  logic   [      COL_W-1:0]            shortened_r;

  logic                                fetch;
  logic   [     WIDX_W-1:0]            fetch_index_r;
  logic   [     WIDX_W-1:0]            fetch_index_nxt;
  logic   [     PASS_W-1:0]            fetch_pass_r;
  logic   [     PASS_W-1:0]            fetch_pass_nxt;
  logic   [     WIDX_W-1:0]            fetch_word;
  logic                                arrive_r;
  logic   [     WIDX_W-1:0]            arrive_word_r;
  logic   [     PASS_W-1:0]            arrive_pass_r;
  logic                                last_in_pass_r;

  word_t                               fetched;
  logic                                valid0_r;
  logic                                valid0_nxt;
  logic   [     PASS_W-1:0]            pass0_r;
  logic                                last_in_pass0_r;
  logic                                last_issue0_r;
  logic   [     WORD_W-1:0]            word0_r;
  logic   [      SLOTS-1:0]            live0_r;
  logic   [      SLOTS-1:0][ROW_W-1:0] row0_r;
  logic   [      SLOTS-1:0][COL_W-1:0] fc0_r;
  logic   [      SLOTS-1:0][  Z_W-1:0] shift0_r;
  logic   [      SLOTS-1:0]            live_nxt;
  logic   [      SLOTS-1:0][ROW_W-1:0] row_nxt;
  logic   [      SLOTS-1:0][COL_W-1:0] fc_nxt;
  logic   [      SLOTS-1:0][  Z_W-1:0] shift_nxt;

  logic                                armed_r;
  logic                                final_r;
  logic   [     PASS_W-1:0]            commit_pass_r;
  logic                                running;
  logic                                stop_zero;
  logic                                stop_now;
  logic                                last_fetch;
  logic                                done_r;
  logic                                converged_r;
  logic                                stopped_r;
  logic   [     PASS_W-1:0]            passes_r;

  assign running = (state_r != ST_IDLE);
  assign stop_zero = armed_r && i_zero;
  assign stop_now = running && (stop_zero || final_r || i_stop);
  assign last_fetch = (fetch_pass_r == cap_r) && (fetch_index_r == length_r - 1'b1);

  // frame constants
  always_ff @(posedge i_clk) begin
    if (i_go) begin
      base_r        <= i_base;
      info_words_r  <= i_info_words;
      parity_base_r <= i_parity_base;
      length_r      <= i_length;
      pc_r          <= i_pc;
      kb_r          <= i_kb;
      tail_r        <= i_tail;
      k_r           <= i_k;
      beta_r        <= i_beta;
      prior_r       <= i_prior;
      cap_r         <= i_cap;
      shortened_r   <= i_kb - i_pc;
    end
  end

  // two lead cycles keep the frame gap G at six
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:  if (i_go) state_nxt = ST_LEAD;
      ST_LEAD:  state_nxt = ST_ALIGN;
      ST_ALIGN: state_nxt = ST_RUN;
      ST_RUN:   if (last_fetch) state_nxt = ST_DRAIN;
      ST_DRAIN: state_nxt = ST_DRAIN;
      default:  state_nxt = ST_IDLE;
    endcase
    if (stop_now) begin
      state_nxt = ST_IDLE;
    end
  end

  // code words: the information words up to the last payload column, then the parity words
  assign fetch = (state_r == ST_RUN) && !stop_now;
  assign fetch_word = (fetch_index_r < info_words_r) ? fetch_index_r :
      fetch_index_r - info_words_r + parity_base_r;
  assign o_word_re = fetch;
  assign o_word_addr = base_r + WORD_ADDR_W'(fetch_word);

  always_comb begin
    fetch_index_nxt = fetch_index_r;
    fetch_pass_nxt  = fetch_pass_r;
    if (state_r == ST_IDLE) begin
      fetch_index_nxt = '0;
      fetch_pass_nxt  = '0;
    end else if (fetch) begin
      if (fetch_index_r == length_r - 1'b1) begin
        fetch_index_nxt = '0;
        fetch_pass_nxt  = fetch_pass_r + 1'b1;
      end else begin
        fetch_index_nxt = fetch_index_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ST_IDLE;
      arrive_r <= 1'b0;
    end else begin
      state_r  <= state_nxt;
      arrive_r <= fetch;
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_index_r  <= fetch_index_nxt;
    fetch_pass_r   <= fetch_pass_nxt;
    arrive_word_r  <= fetch_word;
    arrive_pass_r  <= fetch_pass_r;
    last_in_pass_r <= (fetch_index_r == length_r - 1'b1);
  end

  // Slots of shortened columns and empty slots stay idle. An uncorrectable word is issued with
  // every slot idle, because its columns may repeat a bank, and the engine fails the decode.
  assign fetched = word_t'(i_word);

  always_comb begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      logic             filled;
      logic [COL_W-1:0] col;
      filled       = fetched[j][ENTRY_W-1] && !i_word_error;
      col          = fetched[j][SHIFT_W+:COL_W];
      live_nxt[j]  = filled && (col < pc_r || col >= kb_r);
      row_nxt[j]   = fetched[j][SHIFT_W+COL_W+:ROW_W];
      shift_nxt[j] = fetched[j][Z_W-1:0];
      fc_nxt[j]    = (col >= kb_r) ? col - shortened_r : col;
    end
  end

  // issue register
  assign valid0_nxt = arrive_r && !stop_now;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid0_r <= 1'b0;
    end else begin
      valid0_r <= valid0_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    pass0_r         <= arrive_pass_r;
    last_in_pass0_r <= last_in_pass_r;
    last_issue0_r   <= last_in_pass_r && (arrive_pass_r == cap_r);
    word0_r         <= WORD_W'(arrive_word_r);
    live0_r         <= live_nxt;
    row0_r          <= row_nxt;
    fc0_r           <= fc_nxt;
    shift0_r        <= shift_nxt;
  end

  // commits seen by the stop check: the first check follows the last commit of pass 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= 1'b0;
      final_r <= 1'b0;
    end else if (i_go || stop_now) begin
      armed_r <= 1'b0;
      final_r <= 1'b0;
    end else if (i_valid7) begin
      armed_r <= armed_r || (i_pass7 == '0 && i_last_in_pass7);
      final_r <= i_last_issue7;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_go) begin
      commit_pass_r <= '0;
    end else if (i_valid7) begin
      commit_pass_r <= i_pass7;
    end
  end

  // frame result
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_r <= 1'b0;
    end else begin
      done_r <= stop_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stop_now) begin
      converged_r <= stop_zero;
      stopped_r   <= !stop_zero && i_stop;
      passes_r    <= commit_pass_r;
    end
  end

  assign o_valid0        = valid0_r;
  assign o_pass0         = pass0_r;
  assign o_last_in_pass0 = last_in_pass0_r;
  assign o_last_issue0   = last_issue0_r;
  assign o_word0         = word0_r;
  assign o_live0         = live0_r;
  assign o_row0          = row0_r;
  assign o_fc0           = fc0_r;
  assign o_shift0        = shift0_r;
  assign o_k             = k_r;
  assign o_beta          = beta_r;
  assign o_prior         = prior_r;
  assign o_pc            = pc_r;
  assign o_tail          = tail_r;
  assign o_clear         = i_go;
  assign o_kill          = stop_now;
  assign o_busy          = running || done_r;
  assign o_done          = done_r;
  assign o_converged     = converged_r;
  assign o_stopped       = stopped_r;
  assign o_passes        = passes_r;

  a_go_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> state_r == ST_IDLE && !done_r);

  a_issue_continuous :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      valid0_r && !last_issue0_r && !stop_now |=> valid0_r);

  a_pass_length :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      state_r == ST_RUN |-> length_r > WIDX_W'(SLOTS));

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

endmodule
