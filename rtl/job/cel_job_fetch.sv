module cel_job_fetch
  import cel_pkg::*;
#(
    parameter int unsigned BUF_DEPTH = 8,
    parameter int unsigned FETCH_MAX = 4
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  cel_sq_cfg_t                   i_host,
    input  cel_sq_cfg_t                   i_gc,
    input  logic         [           7:0] i_gc_guard,
    output logic         [RING_IDX_W-1:0] o_host_head,
    output logic         [RING_IDX_W-1:0] o_gc_head,
    output logic                          o_host_halted,
    output logic                          o_gc_halted,
    output logic                          o_host_fatal,
    output logic                          o_gc_fatal,
    output logic                          o_rd_req_valid,
    input  logic                          i_rd_req_ready,
    output cel_axi_req_t                  o_rd_req,
    input  logic                          i_rd_valid,
    input  logic         [AXI_DATA_W-1:0] i_rd_data,
    input  logic                          i_rd_last,
    input  logic                          i_rd_err,
    output logic                          o_desc_valid,
    input  logic                          i_desc_ready,
    output cel_desc_t                     o_desc,
    output logic                          o_desc_gc
);

  localparam int unsigned RINGS = 2;
  localparam int unsigned HOST = 0;
  localparam int unsigned GC = 1;
  localparam int unsigned IDX_W = RING_LOG2_MAX;
  localparam int unsigned DESC_LOG2 = $clog2(DESC_BYTES);
  localparam int unsigned DESC_BEATS = DESC_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned BEAT_W = (DESC_BEATS > 1) ? $clog2(DESC_BEATS) : 1;
  localparam int unsigned N_W = $clog2(FETCH_MAX + 1);
  localparam int unsigned CREDIT_W = $clog2(BUF_DEPTH + 1);
  localparam int unsigned RUN_W = 9;
  localparam int unsigned ASM_W = DESC_W - AXI_DATA_W;

  // descriptor fields kept in the buffer
  typedef struct packed {
    logic        gc;
    logic [63:0] soft_addr;
    logic [63:0] meta_addr;
    logic [63:0] data_addr;
    cel_page_t   page;
    logic [7:0]  flags;
    logic [7:0]  meta_len;
    logic [15:0] tag;
    logic [7:0]  die;
    logic [7:0]  channel;
    logic [7:0]  code_id;
    logic [7:0]  opcode;
  } kept_t;

  typedef struct packed {
    logic           gc;
    logic [N_W-1:0] count;
  } fetch_t;

  cel_sq_cfg_t                                 cfg             [RINGS];
  logic         [   RINGS-1:0][     IDX_W-1:0] mask;
  logic         [   RINGS-1:0][     IDX_W-1:0] avail;
  logic         [   RINGS-1:0][       IDX_W:0] to_end;
  logic         [   RINGS-1:0][       N_W-1:0] limit;
  logic         [   RINGS-1:0]                 can;

  // ring state
  logic         [   RINGS-1:0][     IDX_W-1:0] ptr_r;
  logic         [   RINGS-1:0][     IDX_W-1:0] ptr_nxt;
  logic         [   RINGS-1:0][     IDX_W-1:0] head_r;
  logic         [   RINGS-1:0][     IDX_W-1:0] head_nxt;
  logic         [   RINGS-1:0]                 halted_r;
  logic         [   RINGS-1:0]                 halted_nxt;
  logic         [   RINGS-1:0]                 discard_r;
  logic         [   RINGS-1:0]                 discard_nxt;
  logic         [   RINGS-1:0][  CREDIT_W-1:0] inflight_r;
  logic         [   RINGS-1:0][  CREDIT_W-1:0] inflight_nxt;
  logic         [   RINGS-1:0]                 enable_d_r;
  logic         [   RINGS-1:0][AXI_ADDR_W-1:0] ring_addr_r;
  logic         [   RINGS-1:0]                 fatal_r;
  logic         [   RINGS-1:0]                 fatal_nxt;

  // ring choice
  logic         [   RUN_W-1:0]                 run_r;
  logic         [   RUN_W-1:0]                 run_nxt;
  logic                                        last_gc_r;
  logic                                        last_gc_nxt;
  logic         [   RUN_W-1:0]                 guard;
  logic                                        pick_valid;
  logic                                        pick_gc;
  logic         [     N_W-1:0]                 pick_n;
  logic                                        issue;
  logic                                        hold_r;
  logic                                        hold_nxt;
  logic         [CREDIT_W-1:0]                 credits_r;
  logic         [CREDIT_W-1:0]                 credits_nxt;

  // request register
  logic                                        req_valid_r;
  logic                                        req_valid_nxt;
  cel_axi_req_t                                req_r;
  cel_axi_req_t                                req_nxt;

  // fetches in flight
  fetch_t                                      fetch_in;
  logic                                        fetch_ready;
  logic                                        fetch_valid;
  fetch_t                                      fetch_head;
  logic                                        fetch_pop;
  logic         [CREDIT_W-1:0]                 fetch_count;

  // descriptor assembly
  logic         [  BEAT_W-1:0]                 beat_r;
  logic         [  BEAT_W-1:0]                 beat_nxt;
  logic         [     N_W-1:0]                 desc_cnt_r;
  logic         [     N_W-1:0]                 desc_cnt_nxt;
  logic         [   ASM_W-1:0]                 asm_r;
  logic                                        err_acc_r;
  logic                                        err_acc_nxt;
  logic                                        desc_end;
  logic                                        desc_err;
  logic                                        desc_keep;
  logic                                        desc_drop;
  cel_desc_t                                   desc_in;
  kept_t                                       kept_in;
  kept_t                                       kept_out;
  logic                                        buf_ready;
  logic         [CREDIT_W-1:0]                 buf_count;
  logic                                        unused_reserved;

  assign cfg[HOST] = i_host;
  assign cfg[GC]   = i_gc;

  // work available per ring
  always_comb begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      mask[r]   = ~({IDX_W{1'b1}} << cfg[r].size_log2);
      avail[r]  = (IDX_W'(cfg[r].tail) - ptr_r[r]) & mask[r];
      to_end[r] = {1'b0, mask[r] - ptr_r[r]} + 1'b1;
      limit[r]  = N_W'(FETCH_MAX);
      if ({1'b0, avail[r]} < (IDX_W + 1)'(limit[r])) begin
        limit[r] = N_W'(avail[r]);
      end
      if (to_end[r] < (IDX_W + 1)'(limit[r])) begin
        limit[r] = N_W'(to_end[r]);
      end
      can[r] = cfg[r].enable && !halted_r[r] && !discard_r[r] && (avail[r] != '0);
    end
  end

  // host first, one gc descriptor after GC_GUARD host descriptors in a row
  assign guard = RUN_W'(i_gc_guard);

  always_comb begin
    pick_valid = can[HOST] || can[GC];
    pick_gc = 1'b0;
    pick_n = limit[HOST];
    if (can[HOST] && can[GC]) begin
      if (!last_gc_r && (run_r >= guard)) begin
        pick_gc = 1'b1;
        pick_n  = N_W'(1);
      end else if (guard > run_r) begin
        if ((guard - run_r) < RUN_W'(limit[HOST])) begin
          pick_n = N_W'(guard - run_r);
        end
      end else begin
        pick_n = N_W'(1);
      end
    end else if (can[GC]) begin
      pick_gc = 1'b1;
      pick_n  = limit[GC];
    end
  end

  assign issue = pick_valid && !hold_r && (credits_r >= CREDIT_W'(pick_n)) &&
      (!req_valid_r || i_rd_req_ready) && fetch_ready;

  always_comb begin
    run_nxt = run_r;
    last_gc_nxt = last_gc_r;
    if (!can[GC]) begin
      run_nxt = '0;
    end
    if (issue) begin
      if (pick_gc) begin
        run_nxt = '0;
        last_gc_nxt = 1'b1;
      end else begin
        last_gc_nxt = 1'b0;
        if (can[GC]) begin
          run_nxt = run_r + RUN_W'(pick_n);
        end
      end
    end
  end

  // request register
  always_comb begin
    req_valid_nxt = req_valid_r && !i_rd_req_ready;
    req_nxt = req_r;
    if (issue) begin
      req_valid_nxt = 1'b1;
      req_nxt.addr  = ring_addr_r[pick_gc];
      req_nxt.beats = AXI_LEN_W'(pick_n) * AXI_LEN_W'(DESC_BEATS);
    end
  end

  assign fetch_in.gc = pick_gc;
  assign fetch_in.count = pick_n;

  cel_fifo #(
      .WIDTH($bits(fetch_t)),
      .DEPTH(BUF_DEPTH)
  ) u_fetches (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(issue),
      .o_ready(fetch_ready),
      .i_data (fetch_in),
      .o_valid(fetch_valid),
      .i_ready(fetch_pop),
      .o_data (fetch_head),
      .o_count(fetch_count)
  );

  // descriptor assembly
  assign desc_end  = i_rd_valid && (beat_r == BEAT_W'(DESC_BEATS - 1));
  assign desc_err  = err_acc_r || i_rd_err;
  assign desc_keep = desc_end && !desc_err && !discard_r[fetch_head.gc];
  assign desc_drop = desc_end && !desc_keep;
  assign fetch_pop = desc_end && (desc_cnt_r == fetch_head.count - 1'b1);
  assign desc_in   = cel_desc_t'({i_rd_data, asm_r});

  always_comb begin
    beat_nxt = beat_r;
    desc_cnt_nxt = desc_cnt_r;
    err_acc_nxt = err_acc_r;
    if (i_rd_valid) begin
      if (desc_end) begin
        beat_nxt = '0;
        err_acc_nxt = 1'b0;
        desc_cnt_nxt = fetch_pop ? '0 : desc_cnt_r + 1'b1;
      end else begin
        beat_nxt = beat_r + 1'b1;
        err_acc_nxt = desc_err;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      asm_r <= ASM_W'({i_rd_data, asm_r} >> AXI_DATA_W);
    end
  end

  assign unused_reserved   = ^{desc_in.reserved, desc_in.reserved_w3};

  assign kept_in.gc        = fetch_head.gc;
  assign kept_in.soft_addr = desc_in.soft_addr;
  assign kept_in.meta_addr = desc_in.meta_addr;
  assign kept_in.data_addr = desc_in.data_addr;
  assign kept_in.page      = desc_in.page;
  assign kept_in.flags     = desc_in.flags;
  assign kept_in.meta_len  = desc_in.meta_len;
  assign kept_in.tag       = desc_in.tag;
  assign kept_in.die       = desc_in.die;
  assign kept_in.channel   = desc_in.channel;
  assign kept_in.code_id   = desc_in.code_id;
  assign kept_in.opcode    = desc_in.opcode;

  cel_fifo #(
      .WIDTH($bits(kept_t)),
      .DEPTH(BUF_DEPTH)
  ) u_buffer (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(desc_keep),
      .o_ready(buf_ready),
      .i_data (kept_in),
      .o_valid(o_desc_valid),
      .i_ready(i_desc_ready),
      .o_data (kept_out),
      .o_count(buf_count)
  );

  always_comb begin
    o_desc = '0;
    o_desc.soft_addr = kept_out.soft_addr;
    o_desc.meta_addr = kept_out.meta_addr;
    o_desc.data_addr = kept_out.data_addr;
    o_desc.page = kept_out.page;
    o_desc.flags = kept_out.flags;
    o_desc.meta_len = kept_out.meta_len;
    o_desc.tag = kept_out.tag;
    o_desc.die = kept_out.die;
    o_desc.channel = kept_out.channel;
    o_desc.code_id = kept_out.code_id;
    o_desc.opcode = kept_out.opcode;
  end

  assign o_desc_gc = kept_out.gc;

  // The buffer space of a fetch is reserved when it is issued and given back as its
  // descriptors are taken or dropped, so a returning descriptor always finds room.
  always_comb begin
    credits_nxt = credits_r;
    if (issue) begin
      credits_nxt = credits_nxt - CREDIT_W'(pick_n);
    end
    if (o_desc_valid && i_desc_ready) begin
      credits_nxt = credits_nxt + 1'b1;
    end
    if (desc_drop) begin
      credits_nxt = credits_nxt + 1'b1;
    end
  end

  // ring pointers, halts and the rewind after a failed fetch
  always_comb begin
    ptr_nxt = ptr_r;
    head_nxt = head_r;
    halted_nxt = halted_r;
    discard_nxt = discard_r;
    inflight_nxt = inflight_r;
    fatal_nxt = '0;
    hold_nxt = issue;

    if (issue) begin
      ptr_nxt[pick_gc] = (ptr_r[pick_gc] + IDX_W'(pick_n)) & mask[pick_gc];
      inflight_nxt[pick_gc] = inflight_nxt[pick_gc] + CREDIT_W'(pick_n);
    end

    if (desc_end) begin
      inflight_nxt[fetch_head.gc] = inflight_nxt[fetch_head.gc] - 1'b1;
      if (desc_keep) begin
        head_nxt[fetch_head.gc] = (head_r[fetch_head.gc] + 1'b1) & mask[fetch_head.gc];
      end
      if (desc_err && !discard_r[fetch_head.gc]) begin
        halted_nxt[fetch_head.gc]  = 1'b1;
        discard_nxt[fetch_head.gc] = 1'b1;
        fatal_nxt[fetch_head.gc]   = 1'b1;
      end
    end

    for (int unsigned r = 0; r < RINGS; r++) begin
      if (cfg[r].enable && !enable_d_r[r]) begin
        halted_nxt[r] = 1'b0;
      end
      if (discard_r[r] && (inflight_nxt[r] == '0)) begin
        discard_nxt[r] = 1'b0;
        ptr_nxt[r] = head_r[r];
        hold_nxt = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ptr_r       <= '0;
      head_r      <= '0;
      halted_r    <= '0;
      discard_r   <= '0;
      inflight_r  <= '0;
      enable_d_r  <= '0;
      fatal_r     <= '0;
      run_r       <= '0;
      last_gc_r   <= 1'b0;
      hold_r      <= 1'b0;
      credits_r   <= CREDIT_W'(BUF_DEPTH);
      req_valid_r <= 1'b0;
      beat_r      <= '0;
      desc_cnt_r  <= '0;
      err_acc_r   <= 1'b0;
    end else begin
      ptr_r       <= ptr_nxt;
      head_r      <= head_nxt;
      halted_r    <= halted_nxt;
      discard_r   <= discard_nxt;
      inflight_r  <= inflight_nxt;
      enable_d_r  <= {cfg[GC].enable, cfg[HOST].enable};
      fatal_r     <= fatal_nxt;
      run_r       <= run_nxt;
      last_gc_r   <= last_gc_nxt;
      hold_r      <= hold_nxt;
      credits_r   <= credits_nxt;
      req_valid_r <= req_valid_nxt;
      beat_r      <= beat_nxt;
      desc_cnt_r  <= desc_cnt_nxt;
      err_acc_r   <= err_acc_nxt;
    end
  end

  // The address of each ring's next fetch is registered to keep the 64-bit add out of the
  // choice path. A fetch waits one cycle after any pointer change for it to settle.
  always_ff @(posedge i_clk) begin
    for (int unsigned r = 0; r < RINGS; r++) begin
      ring_addr_r[r] <= cfg[r].base + (AXI_ADDR_W'(ptr_r[r]) << DESC_LOG2);
    end
    req_r <= req_nxt;
  end

  assign o_rd_req_valid = req_valid_r;
  assign o_rd_req = req_r;
  assign o_host_head = RING_IDX_W'(head_r[HOST]);
  assign o_gc_head = RING_IDX_W'(head_r[GC]);
  assign o_host_halted = halted_r[HOST];
  assign o_gc_halted = halted_r[GC];
  assign o_host_fatal = fatal_r[HOST];
  assign o_gc_fatal = fatal_r[GC];

  a_data_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> fetch_valid);

  a_last_at_fetch_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_rd_valid |-> i_rd_last == fetch_pop);

  a_buffer_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) desc_keep |-> buf_ready);

  a_credit_sum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(credits_r) + 32'(buf_count) + 32'(inflight_r[HOST]) + 32'(inflight_r[GC])
      == BUF_DEPTH);

  a_fetch_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(fetch_count) <= BUF_DEPTH);

  a_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_rd_req_valid && !i_rd_req_ready |=> o_rd_req_valid && $stable(
      o_rd_req
  ));

  a_fetch_in_ring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue |-> pick_n != '0 && {1'b0, ptr_r[pick_gc]} + (IDX_W + 1)'(pick_n)
      <= {1'b0, mask[pick_gc]} + 1'b1);

endmodule
