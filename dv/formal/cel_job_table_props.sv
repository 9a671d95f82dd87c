module cel_job_table_props
  import cel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic              accept,
    input logic [SLOT_W-1:0] alloc_slot_r,
    input logic              o_push_valid,
    input logic              o_push_read,
    input logic              push,
    input logic [SLOT_W-1:0] push_slot,

    input logic              i_enc_handed,
    input logic [SLOT_W-1:0] i_enc_slot,
    input logic              i_rd_handed,
    input logic [SLOT_W-1:0] i_rd_slot,
    input logic              i_enc_done_valid,
    input logic              o_enc_done_ready,
    input logic [SLOT_W-1:0] enc_done_slot,
    input logic              i_rd_result_valid,
    input logic              o_rd_result_ready,
    input logic [SLOT_W-1:0] rd_result_slot,
    input logic              i_post_valid,
    input logic [SLOT_W-1:0] i_post_slot,

    input logic [JOB_SLOTS-1:0] busy_r,
    input logic [JOB_SLOTS-1:0] held_r,
    input logic [JOB_SLOTS-1:0] issued_r,
    input logic [JOB_SLOTS-1:0] done_r,
    input logic [JOB_SLOTS-1:0] killed_r,
    input logic [JOB_SLOTS-1:0] read_r,
    input logic                 alloc_ok_r,
    input logic                 alloc_d1_r
);

  // the formal flow reads the design with this module empty, then reads it again with its
  // assertions, which the design's own SVA would keep Yosys from reading
`ifndef CEL_PROPS_BLACKBOX
  // jobs completed since their allocation, and the jobs that the neighbours hold
  logic [JOB_SLOTS-1:0] completed_r;
  logic [JOB_SLOTS-1:0] completed_nxt;
  logic [JOB_SLOTS-1:0] queued_enc_r;
  logic [JOB_SLOTS-1:0] queued_enc_nxt;
  logic [JOB_SLOTS-1:0] queued_rd_r;
  logic [JOB_SLOTS-1:0] queued_rd_nxt;
  logic [JOB_SLOTS-1:0] running_enc_r;
  logic [JOB_SLOTS-1:0] running_enc_nxt;
  logic [JOB_SLOTS-1:0] running_rd_r;
  logic [JOB_SLOTS-1:0] running_rd_nxt;
  logic [JOB_SLOTS-1:0] posting_r;
  logic [JOB_SLOTS-1:0] posting_nxt;
  logic                 renewed;

  assign renewed = accept && (push_slot == alloc_slot_r);

  always_comb begin
    completed_nxt = completed_r;
    queued_enc_nxt = queued_enc_r;
    queued_rd_nxt = queued_rd_r;
    running_enc_nxt = running_enc_r;
    running_rd_nxt = running_rd_r;
    posting_nxt = posting_r;

    if (accept) begin
      completed_nxt[alloc_slot_r] = 1'b0;
    end

    // dispatch queues, which never hand out a killed job, wherever its entry stands
    queued_enc_nxt = queued_enc_nxt & ~killed_r;
    queued_rd_nxt  = queued_rd_nxt & ~killed_r;
    if (o_push_valid) begin
      queued_enc_nxt[alloc_slot_r] = !o_push_read;
      queued_rd_nxt[alloc_slot_r]  = o_push_read;
    end
    if (i_enc_handed) begin
      queued_enc_nxt[i_enc_slot] = 1'b0;
    end
    if (i_rd_handed) begin
      queued_rd_nxt[i_rd_slot] = 1'b0;
    end

    // units
    if (i_enc_handed) begin
      running_enc_nxt[i_enc_slot] = 1'b1;
    end
    if (i_rd_handed) begin
      running_rd_nxt[i_rd_slot] = 1'b1;
    end
    if (i_enc_done_valid && o_enc_done_ready) begin
      running_enc_nxt[enc_done_slot] = 1'b0;
    end
    if (i_rd_result_valid && o_rd_result_ready) begin
      running_rd_nxt[rd_result_slot] = 1'b0;
    end

    // completion queue
    if (push) begin
      completed_nxt[push_slot] = 1'b1;
      posting_nxt[push_slot]   = 1'b1;
    end
    if (i_post_valid) begin
      posting_nxt[i_post_slot] = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      completed_r <= '0;
      queued_enc_r <= '0;
      queued_rd_r <= '0;
      running_enc_r <= '0;
      running_rd_r <= '0;
      posting_r <= '0;
    end else begin
      completed_r <= completed_nxt;
      queued_enc_r <= queued_enc_nxt;
      queued_rd_r <= queued_rd_nxt;
      running_enc_r <= running_enc_nxt;
      running_rd_r <= running_rd_nxt;
      posting_r <= posting_nxt;
    end
  end

  // The dispatch queues hand out only queued jobs that have not completed, each unit reports
  // only the jobs that it was handed, and a completion is posted only once it is in the queue.
  // These bound the inputs of a proof, and simulation checks them against the neighbours.
`ifdef FORMAL
  cel_formal_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  m_enc_handed :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_enc_handed || (queued_enc_r[i_enc_slot] && !completed_r[i_enc_slot]));

  m_rd_handed :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_rd_handed || (queued_rd_r[i_rd_slot] && !completed_r[i_rd_slot]));

  m_enc_done :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_enc_done_valid || running_enc_r[enc_done_slot]);

  m_rd_result :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_rd_result_valid || running_rd_r[rd_result_slot]);

  m_post :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_post_valid || posting_r[i_post_slot]);
`else
  m_enc_handed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_enc_handed || (queued_enc_r[i_enc_slot] && !completed_r[i_enc_slot]));

  m_rd_handed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_rd_handed || (queued_rd_r[i_rd_slot] && !completed_r[i_rd_slot]));

  m_enc_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_enc_done_valid || running_enc_r[enc_done_slot]);

  m_rd_result :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_rd_result_valid || running_rd_r[rd_result_slot]);

  m_post :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_post_valid || posting_r[i_post_slot]);
`endif
  // completions
  p_complete_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !push || !completed_r[push_slot] || renewed);

  p_done_completed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) done_r == completed_r);

  // slot state against the neighbours, which makes the proof inductive
  p_queued_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (queued_enc_r | queued_rd_r) == held_r);

  p_queued_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((queued_enc_r & read_r) | (queued_rd_r & ~read_r)) == '0);

  p_held_live :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (held_r & ~busy_r & ~done_r) == '0);

  p_held_unissued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (held_r & issued_r) == '0);

  p_running_issued :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (running_enc_r | running_rd_r) == (busy_r & issued_r & ~done_r));

  p_running_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      ((running_enc_r & read_r) | (running_rd_r & ~read_r)) == '0);

  p_posting_done :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) posting_r == (busy_r & done_r));

  p_alloc_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !alloc_ok_r || alloc_d1_r || !(busy_r[alloc_slot_r] || held_r[alloc_slot_r]));
`endif

endmodule
