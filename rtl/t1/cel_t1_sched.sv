module cel_t1_sched
  import cel_pkg::*;
#(
    localparam int unsigned SLOTS = 8,
    localparam int unsigned ENTRY_W = ROW_W + COL_W + SHIFT_W,
    localparam int unsigned CODE_WORD_W = SLOTS * ENTRY_W,
    localparam int unsigned CODE_WORDS = MAX_CIRC / SLOTS,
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
    input logic [     CIRC_W-1:0] i_count,
    input logic [     CIRC_W-1:0] i_live,
    input logic [     WIDX_W-1:0] i_length,
    input logic [     CIRC_W-1:0] i_gap_start,
    input logic [     WIDX_W-1:0] i_pre_words,
    input logic [     WIDX_W-1:0] i_skip_words,
    input logic [            2:0] i_rotate,
    input logic                   i_gap,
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

  localparam int unsigned ROT_W = 3;
  localparam int unsigned PAIR = 2 * SLOTS;

  typedef logic [SLOTS-1:0][ENTRY_W-1:0] word_t;
  typedef logic [PAIR-1:0][ENTRY_W-1:0] pair_t;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_PRE,
    ST_POST,
    ST_RUN,
    ST_DRAIN
  } state_e;

  typedef enum logic [1:0] {
    FETCH_NONE,
    FETCH_PRE,
    FETCH_POST,
    FETCH_WORD
  } fetch_e;

  state_e                                state_r;
  state_e                                state_nxt;
  logic   [WORD_ADDR_W-1:0]              base_r;
  logic   [     CIRC_W-1:0]              count_r;
  logic   [     CIRC_W-1:0]              live_r;
  logic   [     WIDX_W-1:0]              length_r;
  logic   [     CIRC_W-1:0]              gap_start_r;
  logic   [     WIDX_W-1:0]              pre_words_r;
  logic   [     WIDX_W-1:0]              skip_words_r;
  logic   [      ROT_W-1:0]              rotate_r;
  logic                                  gap_r;
  logic   [      COL_W-1:0]              pc_r;
  logic   [      COL_W-1:0]              kb_r;
  logic   [          Z_W:0]              tail_r;
  logic   [            2:0]              k_r;
  logic   [            1:0]              beta_r;
  logic   [    PRIOR_W-1:0]              prior_r;
  logic   [     PASS_W-1:0]              cap_r;

  logic   [     WIDX_W-1:0]              code_words;
  logic   [     WIDX_W-1:0]              fetch_index_r;
  logic   [     WIDX_W-1:0]              fetch_index_nxt;
  logic   [     PASS_W-1:0]              fetch_pass_r;
  logic   [     PASS_W-1:0]              fetch_pass_nxt;
  fetch_e                                fetch_kind;
  fetch_e                                arrive_kind_r;
  logic   [     WIDX_W-1:0]              arrive_index_r;
  logic   [     PASS_W-1:0]              arrive_pass_r;
  logic   [     WIDX_W-1:0]              fetch_word;
  logic                                  fetch_in_code;

  logic   [      SLOTS-1:0][ENTRY_W-1:0] fetched;
  logic   [      SLOTS-1:0][ENTRY_W-1:0] pre_r;
  logic   [      SLOTS-1:0][ENTRY_W-1:0] post_r;
  logic   [      SLOTS-1:0][ENTRY_W-1:0] prev_r;
  logic   [      SLOTS-1:0][ENTRY_W-1:0] left;
  logic   [       PAIR-1:0][ENTRY_W-1:0] pair;
  logic   [      SLOTS-1:0][ENTRY_W-1:0] aligned;
  logic   [     CIRC_W-1:0]              entry_base;
  logic   [      SLOTS-1:0]              pre_sel_nxt;
  logic   [      SLOTS-1:0]              live_sel_nxt;
  logic                                  tail_phase_r;
  logic                                  at_gap_r;
  logic   [      SLOTS-1:0]              pre_sel_r;
  logic   [      SLOTS-1:0]              live_sel_r;
  logic                                  last_in_pass_r;
  logic   [      COL_W-1:0]              shortened_r;

  logic                                  valid0_r;
  logic                                  valid0_nxt;
  logic   [     PASS_W-1:0]              pass0_r;
  logic                                  last_in_pass0_r;
  logic                                  last_issue0_r;
  logic   [     WORD_W-1:0]              word0_r;
  logic   [      SLOTS-1:0]              live0_r;
  logic   [      SLOTS-1:0][  ROW_W-1:0] row0_r;
  logic   [      SLOTS-1:0][  COL_W-1:0] fc0_r;
  logic   [      SLOTS-1:0][    Z_W-1:0] shift0_r;
  logic   [      SLOTS-1:0]              live_nxt;
  logic   [      SLOTS-1:0][  ROW_W-1:0] row_nxt;
  logic   [      SLOTS-1:0][  COL_W-1:0] fc_nxt;
  logic   [      SLOTS-1:0][    Z_W-1:0] shift_nxt;

  logic                                  armed_r;
  logic                                  final_r;
  logic   [     PASS_W-1:0]              commit_pass_r;
  logic                                  running;
  logic                                  stop_zero;
  logic                                  stop_now;
  logic                                  last_fetch;
  logic                                  done_r;
  logic                                  converged_r;
  logic                                  stopped_r;
  logic   [     PASS_W-1:0]              passes_r;

  assign running = (state_r != ST_IDLE);
  assign stop_zero = armed_r && i_zero;
  assign stop_now = running && (stop_zero || final_r || i_stop);
  assign last_fetch = (fetch_pass_r == cap_r) && (fetch_index_r == length_r - 1'b1);
  assign code_words = WIDX_W'((count_r + CIRC_W'(SLOTS - 1)) >> 3);

  // frame constants
  always_ff @(posedge i_clk) begin
    if (i_go) begin
      base_r       <= i_base;
      count_r      <= i_count;
      live_r       <= i_live;
      length_r     <= i_length;
      gap_start_r  <= i_gap_start;
      pre_words_r  <= i_pre_words;
      skip_words_r <= i_skip_words;
      rotate_r     <= i_rotate;
      gap_r        <= i_gap;
      pc_r         <= i_pc;
      kb_r         <= i_kb;
      tail_r       <= i_tail;
      k_r          <= i_k;
      beta_r       <= i_beta;
      prior_r      <= i_prior;
      cap_r        <= i_cap;
    end
  end

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ST_IDLE:  if (i_go) state_nxt = ST_PRE;
      ST_PRE:   state_nxt = ST_POST;
      ST_POST:  state_nxt = ST_RUN;
      ST_RUN:   if (last_fetch) state_nxt = ST_DRAIN;
      ST_DRAIN: state_nxt = ST_DRAIN;
      default:  state_nxt = ST_IDLE;
    endcase
    if (stop_now) begin
      state_nxt = ST_IDLE;
    end
  end

  // code word reads: the first word of the gap and the first word after it, then one a cycle
  always_comb begin
    fetch_kind = FETCH_NONE;
    fetch_word = fetch_index_r;
    if (!stop_now) begin
      case (state_r)
        ST_PRE: begin
          fetch_kind = FETCH_PRE;
          fetch_word = pre_words_r;
        end
        ST_POST: begin
          fetch_kind = FETCH_POST;
          fetch_word = pre_words_r + skip_words_r;
        end
        ST_RUN: begin
          fetch_kind = FETCH_WORD;
          if (gap_r && fetch_index_r >= pre_words_r) begin
            fetch_word = fetch_index_r + skip_words_r + 1'b1;
          end
        end
        ST_IDLE, ST_DRAIN: ;
        default: ;
      endcase
    end
  end

  assign fetch_in_code = (fetch_word < code_words);
  assign o_word_re = (fetch_kind != FETCH_NONE) && fetch_in_code;
  assign o_word_addr = base_r + WORD_ADDR_W'(fetch_word);

  always_comb begin
    fetch_index_nxt = fetch_index_r;
    fetch_pass_nxt  = fetch_pass_r;
    if (state_r == ST_IDLE) begin
      fetch_index_nxt = '0;
      fetch_pass_nxt  = '0;
    end else if (fetch_kind == FETCH_WORD) begin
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
      state_r       <= ST_IDLE;
      arrive_kind_r <= FETCH_NONE;
    end else begin
      state_r       <= state_nxt;
      arrive_kind_r <= fetch_kind;
    end
  end

  // selects of the realignment, worked out while the word is read
  assign entry_base = {fetch_index_r, 3'b000};

  always_comb begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      pre_sel_nxt[j]  = (entry_base + CIRC_W'(j) < gap_start_r);
      live_sel_nxt[j] = (entry_base + CIRC_W'(j) < live_r);
    end
  end

  always_ff @(posedge i_clk) begin
    fetch_index_r  <= fetch_index_nxt;
    fetch_pass_r   <= fetch_pass_nxt;
    arrive_index_r <= fetch_index_r;
    arrive_pass_r  <= fetch_pass_r;
    tail_phase_r   <= gap_r && (fetch_index_r >= pre_words_r);
    at_gap_r       <= (fetch_index_r == pre_words_r);
    pre_sel_r      <= pre_sel_nxt;
    live_sel_r     <= live_sel_nxt;
    last_in_pass_r <= (fetch_index_r == length_r - 1'b1);
    shortened_r    <= kb_r - pc_r;
  end

  // realign: after the shortened columns the entries move down by the dead entry count
  assign fetched = word_t'(i_word);
  assign left = at_gap_r ? post_r : prev_r;
  assign pair = pair_t'({fetched, left});

  always_comb begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      if (!tail_phase_r) begin
        aligned[j] = fetched[j];
      end else if (pre_sel_r[j]) begin
        aligned[j] = pre_r[j];
      end else begin
        aligned[j] = pair[4'(j)+4'(rotate_r)];
      end
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < SLOTS; j++) begin
      logic [COL_W-1:0] col;
      col          = aligned[j][SHIFT_W+:COL_W];
      live_nxt[j]  = live_sel_r[j];
      row_nxt[j]   = aligned[j][SHIFT_W+COL_W+:ROW_W];
      shift_nxt[j] = aligned[j][Z_W-1:0];
      fc_nxt[j]    = (col >= kb_r) ? col - shortened_r : col;
    end
  end

  always_ff @(posedge i_clk) begin
    if (arrive_kind_r == FETCH_PRE) begin
      pre_r <= fetched;
    end
    if (arrive_kind_r == FETCH_POST) begin
      post_r <= fetched;
    end
    if (arrive_kind_r == FETCH_WORD) begin
      prev_r <= fetched;
    end
  end

  // issue register
  assign valid0_nxt = (arrive_kind_r == FETCH_WORD) && !stop_now;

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
    word0_r         <= arrive_index_r[WORD_W-1:0];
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
      state_r == ST_RUN |-> length_r >= WIDX_W'(SLOTS));

  a_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_done |=> !o_done);

endmodule
