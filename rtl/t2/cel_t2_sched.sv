module cel_t2_sched
  import cel_pkg::*;
  import cel_t2_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic              i_start,
    input logic [  MB_W-1:0] i_mb,
    input logic [ COL_W-1:0] i_kb,
    input logic [ COL_W-1:0] i_pc,
    input logic              i_tail,
    input logic [ITER_W-1:0] i_limit,
    input logic              i_stop,

    output logic                                o_list_re,
    output logic [ SLOTS-1:0]                   o_list_present,
    output logic [ROWS_W-1:0]                   o_list_row,
    output logic [PAIR_W-1:0]                   o_list_pair,
    input  logic [ SLOTS-1:0][       COL_W-1:0] i_list_col,
    input  logic [ SLOTS-1:0][         Z_W-1:0] i_list_shift,
    input  logic                                i_list_error,
    output logic [ROWS_W-1:0]                   o_count_row,
    input  logic [ SLOTS-1:0][LIST_COUNT_W-1:0] i_count,

    output logic         o_p1_request,
    output cel_t2_pair_t o_p1_request_pair,
    output logic         o_p1_issue,
    output cel_t2_pair_t o_p1_pair,
    output logic         o_p1_kill,
    output logic         o_p2_issue,
    output cel_t2_pair_t o_p2_pair,
    output logic         o_p2_kill_all,
    output logic         o_p2_kill_young,

    input logic               i_p1_ecc_valid,
    input logic [LAYER_W-1:0] i_p1_ecc_layer,
    input logic               i_p2_ecc_valid,
    input logic [LAYER_W-1:0] i_p2_ecc_layer,

    input logic               i_layer_valid,
    input logic [LAYER_W-1:0] i_layer,
    input logic               i_layer_ok,
    input logic               i_layer_flip,

    input logic                        i_release,
    input logic [SLOTS-1:0]            i_release_active,
    input logic [SLOTS-1:0][COL_W-1:0] i_release_col,

    output logic              o_done,
    output logic              o_converged,
    output logic              o_stopped,
    output logic              o_ecc_fail,
    output logic [ITER_W-1:0] o_iterations,
    output logic              o_busy,

    output logic o_replay_corrected,
    output logic o_replay_failed
);

  localparam int unsigned PAIR_BITS = $bits(cel_t2_pair_t);
  localparam int unsigned PREFETCH_COUNT_W = $clog2(PREFETCH_DEPTH + 1);
  localparam int unsigned DRAIN_W = $clog2(P2_STAGES + 1);
  localparam int unsigned OPEN_W = 2;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_RUN,
    ST_DRAIN
  } state_e;

  state_e                                              state_r;
  state_e                                              state_nxt;

  // fetch walker
  logic         [          ROWS_W-1:0]                 fetch_row_r;
  logic         [          ROWS_W-1:0]                 fetch_row_nxt;
  logic         [          PAIR_W-1:0]                 fetch_pair_r;
  logic         [          PAIR_W-1:0]                 fetch_pair_nxt;
  logic         [          ITER_W-1:0]                 fetch_iter_r;
  logic         [          ITER_W-1:0]                 fetch_iter_nxt;
  logic         [         LAYER_W-1:0]                 fetch_layer_r;
  logic         [         LAYER_W-1:0]                 fetch_layer_nxt;
  logic         [           SLOTS-1:0][MSG_ADDR_W-1:0] fetch_next_r;
  logic         [           SLOTS-1:0][MSG_ADDR_W-1:0] fetch_next_nxt;
  logic                                                fetch_toggle_r;
  logic                                                fetch_toggle_nxt;
  logic         [           SLOTS-1:0]                 fetch_present;
  logic                                                fetch_single;
  logic                                                fetch_mswap;
  logic                                                fetch_done_r;
  logic                                                fetch_done_nxt;
  logic                                                fetch;
  logic         [    LIST_COUNT_W-1:0]                 row_pairs;
  logic                                                row_last;

  // fetched pair, two cycles behind the list request
  logic                                                request_valid_r;
  cel_t2_pair_t                                        request_r;
  logic         [           SLOTS-1:0]                 request_present_r;
  logic                                                meta_valid_r;
  cel_t2_pair_t                                        meta_r;
  logic         [           SLOTS-1:0]                 meta_present_r;
  cel_t2_pair_t                                        fetched;

  // queues
  logic                                                prefetch_ready;
  logic                                                prefetch_valid;
  cel_t2_pair_t                                        prefetch_data;
  logic         [PREFETCH_COUNT_W-1:0]                 prefetch_count;
  logic                                                prefetch_pop;
  cel_t2_pair_t                                        head;
  logic                                                replay_ready;
  logic                                                replay_valid;
  cel_t2_pair_t                                        replay_data;
  logic                                                replay_error;
  logic                                                replay_corrected;
  logic [                  $clog2(REPLAY_DEPTH + 1)-1:0] replay_count;
  logic                                                unused_replay;
  logic                                                replay_bad;
  logic                                                replay_pop;
  logic                                                replay_corrected_r;
  logic                                                replay_failed_r;

  // issue
  logic         [          NB_MAX-1:0]                 pending_r;
  logic         [          NB_MAX-1:0]                 pending_nxt;
  logic         [          OPEN_W-1:0]                 open_r;
  logic         [          OPEN_W-1:0]                 open_nxt;
  logic                                                head_waits;
  logic                                                head_blocked;
  logic                                                set_aside_waits;
  logic                                                set_aside_r;
  logic                                                set_aside_nxt;
  cel_t2_pair_t                                        set_aside_pair_r;
  logic                                                started_r;
  logic                                                started_nxt;
  logic                                                issue_run;
  logic                                                issue_set_aside;
  logic                                                issue_head;
  logic                                                move;
  logic                                                issue1;
  cel_t2_pair_t                                        issued;
  logic                                                issue1_r;
  cel_t2_pair_t                                        issued_r;
  logic                                                last_allowed;
  logic                                                issue2;

  // layer decisions
  logic         [          ROWS_W-1:0]                 decide_row_r;
  logic         [          ROWS_W-1:0]                 decide_row_nxt;
  logic         [          ITER_W-1:0]                 decide_iter_r;
  logic         [          ITER_W-1:0]                 decide_iter_nxt;
  logic         [            MB_W-1:0]                 good_r;
  logic         [            MB_W-1:0]                 good_nxt;
  logic                                                ecc_r;
  logic                                                ecc_nxt;
  logic         [         LAYER_W-1:0]                 ecc_layer_r;
  logic         [         LAYER_W-1:0]                 ecc_layer_nxt;
  logic                                                list_ecc;
  logic                                                end_young;
  logic                                                end_all;
  logic                                                kill_young_r;
  logic                                                kill_all_r;
  logic                                                converged_r;
  logic                                                converged_nxt;
  logic                                                stopped_r;
  logic                                                stopped_nxt;
  logic                                                ecc_fail_r;
  logic                                                ecc_fail_nxt;
  logic         [         DRAIN_W-1:0]                 drain_r;
  logic         [         DRAIN_W-1:0]                 drain_nxt;
  logic                                                done_r;
  logic                                                done_nxt;

  // frame settings
  logic         [            MB_W-1:0]                 mb_r;
  logic         [           COL_W-1:0]                 kb_r;
  logic         [           COL_W-1:0]                 pc_r;
  logic                                                tail_r;
  logic         [          ITER_W-1:0]                 limit_r;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      mb_r    <= i_mb;
      kb_r    <= i_kb;
      pc_r    <= i_pc;
      tail_r  <= i_tail;
      limit_r <= (i_limit == '0) ? ITER_W'(1) : i_limit;
    end
  end

  // row lists, one pair a cycle while the prefetch queue has room
  assign o_count_row = fetch_row_r;
  assign row_pairs = (i_count[0] > i_count[1]) ? i_count[0] : i_count[1];
  assign row_last = (LIST_COUNT_W'(fetch_pair_r) + 1'b1 >= row_pairs);
  assign fetch = (state_r == ST_RUN) && !fetch_done_r &&
      (32'(prefetch_count) + 32'(request_valid_r) + 32'(meta_valid_r) + 1 < PREFETCH_DEPTH);

  // A pair with both slots takes a word of each message bank. The edge of a pair with one slot
  // goes to the two banks in turn, so each bank needs at most half the edges of a code.
  for (genvar s = 0; s < SLOTS; s++) begin : g_present
    assign fetch_present[s] = (LIST_COUNT_W'(fetch_pair_r) < i_count[s]);
  end

  assign fetch_single = (fetch_present != '1);
  assign fetch_mswap = fetch_single && (fetch_present[1] != fetch_toggle_r);

  assign o_list_re = fetch;
  assign o_list_present = fetch_present;
  assign o_list_row = fetch_row_r;
  assign o_list_pair = fetch_pair_r;

  always_comb begin
    fetch_row_nxt = fetch_row_r;
    fetch_pair_nxt = fetch_pair_r;
    fetch_iter_nxt = fetch_iter_r;
    fetch_layer_nxt = fetch_layer_r;
    fetch_next_nxt = fetch_next_r;
    fetch_toggle_nxt = fetch_toggle_r;
    fetch_done_nxt = fetch_done_r;

    if (fetch && fetch_single) begin
      fetch_next_nxt[fetch_toggle_r] = fetch_next_r[fetch_toggle_r] + 1'b1;
      fetch_toggle_nxt = !fetch_toggle_r;
    end else if (fetch) begin
      for (int unsigned b = 0; b < SLOTS; b++) begin
        fetch_next_nxt[b] = fetch_next_r[b] + 1'b1;
      end
    end

    if (i_start) begin
      fetch_row_nxt = '0;
      fetch_pair_nxt = '0;
      fetch_iter_nxt = ITER_W'(1);
      fetch_layer_nxt = '0;
      fetch_next_nxt = '0;
      fetch_toggle_nxt = 1'b0;
      fetch_done_nxt = 1'b0;
    end else if (fetch && row_last) begin
      fetch_pair_nxt  = '0;
      fetch_layer_nxt = fetch_layer_r + 1'b1;
      if (MB_W'(fetch_row_r) + 1'b1 == mb_r) begin
        fetch_row_nxt = '0;
        fetch_next_nxt = '0;
        fetch_toggle_nxt = 1'b0;
        fetch_iter_nxt = fetch_iter_r + 1'b1;
        fetch_done_nxt = (fetch_iter_r == limit_r);
      end else begin
        fetch_row_nxt = fetch_row_r + 1'b1;
      end
    end else if (fetch) begin
      fetch_pair_nxt = fetch_pair_r + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      request_valid_r <= 1'b0;
      meta_valid_r    <= 1'b0;
    end else begin
      request_valid_r <= fetch;
      meta_valid_r    <= request_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch) begin
      request_r.layer      <= fetch_layer_r;
      request_r.first_iter <= (fetch_iter_r == ITER_W'(1));
      request_r.first      <= 1'b0;
      request_r.last       <= row_last;
      request_r.pair       <= fetch_pair_r;
      request_r.active     <= '0;
      request_r.tail       <= '0;
      request_r.col        <= '0;
      request_r.shift      <= '0;
      request_r.mswap      <= fetch_mswap;
      request_r.maddr      <= fetch_next_r;
      request_present_r    <= fetch_present;
    end
    meta_r         <= request_r;
    meta_present_r <= request_present_r;
  end

  // shortened columns are inactive, and the last payload column carries the shortened lanes
  always_comb begin
    fetched = meta_r;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      fetched.col[s]    = i_list_col[s];
      fetched.shift[s]  = i_list_shift[s];
      fetched.active[s] = meta_present_r[s] && ((i_list_col[s] < pc_r) || (i_list_col[s] >= kb_r));
      fetched.tail[s]   = meta_present_r[s] && tail_r && (i_list_col[s] + 1'b1 == pc_r);
    end

    // an uncorrectable list word leaves its pair without edges, and the frame fails at its layer
    if (i_list_error) begin
      fetched.active = '0;
      fetched.tail   = '0;
    end
  end

  assign list_ecc = meta_valid_r && i_list_error;

  cel_fifo #(
      .WIDTH(PAIR_BITS),
      .DEPTH(PREFETCH_DEPTH)
  ) u_prefetch (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(meta_valid_r),
      .o_ready(prefetch_ready),
      .i_data (fetched),
      .o_valid(prefetch_valid),
      .i_ready(prefetch_pop),
      .o_data (prefetch_data),
      .o_count(prefetch_count)
  );

  assign head = prefetch_data;

  // pass 1 waits on a pending column and, for the last pair of a layer, on pass 2 of the one before
  always_comb begin
    head_waits      = 1'b0;
    set_aside_waits = 1'b0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      if (head.active[s] && pending_r[head.col[s]]) begin
        head_waits = 1'b1;
      end
      if (set_aside_pair_r.active[s] && pending_r[set_aside_pair_r.col[s]]) begin
        set_aside_waits = 1'b1;
      end
    end
  end

  // a waiting pair other than the last of its layer is set aside once, and goes first when free
  assign head_blocked = head_waits || (head.last && (!last_allowed || set_aside_r));
  assign issue_run = (state_r == ST_RUN);
  assign issue_set_aside = issue_run && set_aside_r && !set_aside_waits;
  assign issue_head = issue_run && prefetch_valid && !head_blocked && !issue_set_aside;
  assign move = issue_run && prefetch_valid && head_waits && !head.last && !set_aside_r;
  assign issue1 = issue_set_aside || issue_head;
  assign prefetch_pop = issue_head || move || ((state_r == ST_DRAIN) && prefetch_valid);

  // first and last follow the issue order, which pass 2 replays
  always_comb begin
    issued       = issue_set_aside ? set_aside_pair_r : head;
    issued.first = !started_r;
    issued.last  = issue_head && head.last;
  end

  always_comb begin
    set_aside_nxt = set_aside_r;
    started_nxt   = started_r;
    if (move) begin
      set_aside_nxt = 1'b1;
    end else if (issue_set_aside) begin
      set_aside_nxt = 1'b0;
    end
    if (issue1) begin
      started_nxt = !issued.last;
    end
    if (i_start || state_r != ST_RUN || end_all || end_young) begin
      set_aside_nxt = 1'b0;
      started_nxt   = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (move) begin
      set_aside_pair_r <= head;
    end
  end

  // The memories read an issued pair a cycle later from their own address registers, and the
  // replay queue takes it then. Neither sees the decision logic of this cycle.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      issue1_r <= 1'b0;
    end else begin
      issue1_r <= issue1;
    end
  end

  always_ff @(posedge i_clk) begin
    issued_r <= issued;
  end

  cel_fifo_ecc #(
      .WIDTH(PAIR_BITS),
      .DEPTH(REPLAY_DEPTH)
  ) u_replay (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (issue1_r),
      .o_ready        (replay_ready),
      .i_data         (issued_r),
      .o_valid        (replay_valid),
      .i_ready        (replay_pop),
      .o_data         (replay_data),
      .o_corrected    (replay_corrected),
      .o_uncorrectable(replay_error),
      .o_count        (replay_count)
  );

  assign unused_replay = ^replay_count;

  // Each pair leaves the queue exactly once, in a run or in the drain, so its flags are reported
  // as it is popped and not while it waits at the head.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      replay_corrected_r <= 1'b0;
      replay_failed_r    <= 1'b0;
    end else begin
      replay_corrected_r <= replay_pop && replay_corrected;
      replay_failed_r    <= replay_pop && replay_error;
    end
  end

  assign o_replay_corrected = replay_corrected_r;
  assign o_replay_failed    = replay_failed_r;

  // Pass 2 starts a layer once its last pair is in the queue. The last pair of the next layer
  // may be issued in the cycle in which pass 2 takes the last pair of the open layer. A pair
  // read back uncorrectable is never issued, because its flags and columns cannot be trusted.
  assign replay_bad = (state_r == ST_RUN) && replay_valid && open_r != '0 && replay_error;
  assign issue2 = (state_r == ST_RUN) && replay_valid && open_r != '0 && !replay_error;
  assign replay_pop = issue2 || ((state_r == ST_DRAIN) && replay_valid);
  assign last_allowed = !(issue1_r && issued_r.last) &&
      (open_r == '0 || (issue2 && replay_data.last));

  assign o_p1_request = issue1;
  assign o_p1_request_pair = issued;
  assign o_p1_issue = issue1_r;
  assign o_p1_pair = issued_r;
  assign o_p2_issue = issue2;
  assign o_p2_pair = replay_data;

  // pending columns and open layers
  always_comb begin
    pending_nxt = pending_r;
    if (i_release) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (i_release_active[s]) begin
          pending_nxt[i_release_col[s]] = 1'b0;
        end
      end
    end
    if (issue1) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        if (issued.active[s]) begin
          pending_nxt[issued.col[s]] = 1'b1;
        end
      end
    end
    if (i_start) begin
      pending_nxt = '0;
    end

    open_nxt = open_r;
    if (issue1_r && issued_r.last) begin
      open_nxt = open_nxt + 1'b1;
    end
    if (issue2 && replay_data.last) begin
      open_nxt = open_nxt - 1'b1;
    end
    if (i_start) begin
      open_nxt = '0;
    end
  end

  // layer decisions and the end of the frame
  always_comb begin
    state_nxt       = state_r;
    decide_row_nxt  = decide_row_r;
    decide_iter_nxt = decide_iter_r;
    good_nxt        = good_r;
    ecc_nxt         = ecc_r;
    ecc_layer_nxt   = ecc_layer_r;
    converged_nxt   = converged_r;
    stopped_nxt     = stopped_r;
    ecc_fail_nxt    = ecc_fail_r;
    drain_nxt       = drain_r;
    done_nxt        = 1'b0;
    end_young       = 1'b0;
    end_all         = 1'b0;

    // lowest layer with an uncorrectable read
    if (i_p1_ecc_valid && (!ecc_nxt || i_p1_ecc_layer < ecc_layer_nxt)) begin
      ecc_nxt       = 1'b1;
      ecc_layer_nxt = i_p1_ecc_layer;
    end
    if (i_p2_ecc_valid && (!ecc_nxt || i_p2_ecc_layer < ecc_layer_nxt)) begin
      ecc_nxt       = 1'b1;
      ecc_layer_nxt = i_p2_ecc_layer;
    end
    if (list_ecc && (!ecc_nxt || meta_r.layer < ecc_layer_nxt)) begin
      ecc_nxt       = 1'b1;
      ecc_layer_nxt = meta_r.layer;
    end

    case (state_r)
      ST_IDLE: begin
        if (i_start) begin
          state_nxt       = ST_RUN;
          decide_row_nxt  = '0;
          decide_iter_nxt = ITER_W'(1);
          good_nxt        = '0;
          ecc_nxt         = 1'b0;
          converged_nxt   = 1'b0;
          stopped_nxt     = 1'b0;
          ecc_fail_nxt    = 1'b0;
        end
      end

      ST_RUN: begin
        if (i_stop) begin
          end_all     = 1'b1;
          stopped_nxt = 1'b1;
        end else if (i_layer_valid) begin
          good_nxt = (i_layer_ok && !i_layer_flip) ? good_r + 1'b1 : '0;
          if (ecc_r && ecc_layer_r <= i_layer) begin
            end_young    = 1'b1;
            ecc_fail_nxt = 1'b1;
          end else if (good_nxt == mb_r) begin
            end_young     = 1'b1;
            converged_nxt = 1'b1;
          end else if (MB_W'(decide_row_r) + 1'b1 == mb_r && decide_iter_r == limit_r) begin
            end_young = 1'b1;
          end else if (ecc_nxt) begin
            end_young    = 1'b1;
            ecc_fail_nxt = 1'b1;
          end else if (MB_W'(decide_row_r) + 1'b1 == mb_r) begin
            decide_row_nxt  = '0;
            decide_iter_nxt = decide_iter_r + 1'b1;
          end else begin
            decide_row_nxt = decide_row_r + 1'b1;
          end
        end

        // an uncorrectable replay word ends the frame at once, as a stop does
        if (replay_bad && !end_all && !end_young) begin
          end_all      = 1'b1;
          ecc_fail_nxt = 1'b1;
        end
        if (end_all || end_young) begin
          state_nxt = ST_DRAIN;
          drain_nxt = DRAIN_W'(P2_STAGES);
        end
      end

      ST_DRAIN: begin
        if (drain_r != '0) begin
          drain_nxt = drain_r - 1'b1;
        end else if (!prefetch_valid && !replay_valid && !request_valid_r && !meta_valid_r) begin
          state_nxt = ST_IDLE;
          done_nxt  = 1'b1;
        end
      end

      default: state_nxt = ST_IDLE;
    endcase
  end

  // the kills are registered, and the pairs issued in the cycle of the decision die with them
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kill_young_r <= 1'b0;
      kill_all_r   <= 1'b0;
    end else begin
      kill_young_r <= end_young && !end_all;
      kill_all_r   <= end_all;
    end
  end

  assign o_p1_kill       = kill_young_r || kill_all_r;
  assign o_p2_kill_all   = kill_all_r;
  assign o_p2_kill_young = kill_young_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= ST_IDLE;
      set_aside_r    <= 1'b0;
      started_r      <= 1'b0;
      fetch_done_r   <= 1'b1;
      pending_r      <= '0;
      open_r         <= '0;
      ecc_r          <= 1'b0;
      good_r         <= '0;
      drain_r        <= '0;
      done_r         <= 1'b0;
      converged_r    <= 1'b0;
      stopped_r      <= 1'b0;
      ecc_fail_r     <= 1'b0;
      fetch_row_r    <= '0;
      fetch_pair_r   <= '0;
      fetch_iter_r   <= '0;
      fetch_layer_r  <= '0;
      fetch_next_r   <= '0;
      fetch_toggle_r <= 1'b0;
      decide_row_r   <= '0;
      decide_iter_r  <= '0;
      ecc_layer_r    <= '0;
    end else begin
      state_r        <= state_nxt;
      set_aside_r    <= set_aside_nxt;
      started_r      <= started_nxt;
      fetch_done_r   <= fetch_done_nxt;
      pending_r      <= pending_nxt;
      open_r         <= open_nxt;
      ecc_r          <= ecc_nxt;
      good_r         <= good_nxt;
      drain_r        <= drain_nxt;
      done_r         <= done_nxt;
      converged_r    <= converged_nxt;
      stopped_r      <= stopped_nxt;
      ecc_fail_r     <= ecc_fail_nxt;
      fetch_row_r    <= fetch_row_nxt;
      fetch_pair_r   <= fetch_pair_nxt;
      fetch_iter_r   <= fetch_iter_nxt;
      fetch_layer_r  <= fetch_layer_nxt;
      fetch_next_r   <= fetch_next_nxt;
      fetch_toggle_r <= fetch_toggle_nxt;
      decide_row_r   <= decide_row_nxt;
      decide_iter_r  <= decide_iter_nxt;
      ecc_layer_r    <= ecc_layer_nxt;
    end
  end

  assign o_done       = done_r;
  assign o_converged  = converged_r;
  assign o_stopped    = stopped_r;
  assign o_ecc_fail   = ecc_fail_r;
  assign o_iterations = decide_iter_r;
  assign o_busy       = (state_r != ST_IDLE);

  // assertions
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == ST_IDLE);

  a_prefetch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) meta_valid_r |-> prefetch_ready);

  a_replay_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_RUN && open_r != '0) |-> replay_valid);

  a_row_not_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) fetch |-> row_pairs != '0);

  a_layer_order :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_RUN && i_layer_valid) |->
      i_layer == LAYER_W'(decide_iter_r - 1'b1) * LAYER_W'(mb_r) + LAYER_W'(decide_row_r));

  a_set_aside_layer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (set_aside_r && prefetch_valid) |-> head.layer == set_aside_pair_r.layer);

  a_set_aside_not_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) set_aside_r |-> !set_aside_pair_r.last);

  a_replay_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue1_r |-> replay_ready);

  // a one-slot pair takes a word of the bank named by the toggle only
  a_message_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch |-> 32'(fetch_next_r[fetch_toggle_r]) < MSG_WORDS
      && (fetch_single || 32'(fetch_next_r[!fetch_toggle_r]) < MSG_WORDS));

  a_open_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) open_r <= OPEN_W'(1));

  a_release_pending :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (state_r == ST_RUN && i_release) |->
      (!i_release_active[0] || pending_r[i_release_col[0]]) &&
      (!i_release_active[1] || pending_r[i_release_col[1]]));

endmodule
