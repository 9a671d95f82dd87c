module cel_t1_unload
  import cel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic              i_go,
    input  logic              i_buf,
    input  logic [SLOT_W-1:0] i_slot,
    input  logic [ COL_W-1:0] i_pc,
    input  logic [ COL_W-1:0] i_kb,
    input  logic [ COL_W-1:0] i_nfc,
    output logic              o_busy,
    output logic              o_done,

    output logic             o_rd_re,
    output logic             o_rd_buf,
    output logic [COL_W-1:0] o_rd_fc,
    input  logic [    Z-1:0] i_rd_data,

    output logic              o_unload_valid,
    input  logic              i_unload_ready,
    output logic [ COL_W-1:0] o_unload_col,
    output logic [     Z-1:0] o_unload_data,
    output logic              o_unload_last,
    output logic [SLOT_W-1:0] o_unload_slot
);

  // room for the read in flight keeps one column a cycle
  localparam int unsigned DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned ITEM_W = SLOT_W + 1 + COL_W + Z;

  logic               run_r;
  logic               run_nxt;
  logic               buf_r;
  logic [ SLOT_W-1:0] slot_r;
  logic [  COL_W-1:0] pc_r;
  logic [  COL_W-1:0] kb_r;
  logic [  COL_W-1:0] nfc_r;
  logic [  COL_W-1:0] fc_r;
  logic [  COL_W-1:0] fc_nxt;
  logic               read;
  logic               pending_r;
  logic [  COL_W-1:0] pending_col_r;
  logic               pending_last_r;
  logic [ SLOT_W-1:0] pending_slot_r;
  logic               done_r;
  logic [COUNT_W-1:0] fifo_count;
  logic               fifo_ready;
  logic [ ITEM_W-1:0] fifo_in;
  logic [ ITEM_W-1:0] fifo_out;
  logic               unused_fifo_ready;

  assign read = run_r && ((fifo_count + COUNT_W'(pending_r)) < COUNT_W'(DEPTH));

  always_comb begin
    run_nxt = run_r;
    fc_nxt  = fc_r;
    if (i_go) begin
      run_nxt = 1'b1;
      fc_nxt  = '0;
    end else if (read) begin
      fc_nxt = fc_r + 1'b1;
      if (fc_r == nfc_r - 1'b1) begin
        run_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r     <= 1'b0;
      pending_r <= 1'b0;
      done_r    <= 1'b0;
    end else begin
      run_r     <= run_nxt;
      pending_r <= read;
      done_r    <= read && (fc_r == nfc_r - 1'b1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_go) begin
      buf_r  <= i_buf;
      slot_r <= i_slot;
      pc_r   <= i_pc;
      kb_r   <= i_kb;
      nfc_r  <= i_nfc;
    end
    fc_r           <= fc_nxt;
    pending_col_r  <= (fc_r < pc_r) ? fc_r : fc_r - pc_r + kb_r;
    pending_last_r <= (fc_r == nfc_r - 1'b1);
    pending_slot_r <= slot_r;
  end

  assign o_rd_re  = read;
  assign o_rd_buf = buf_r;
  assign o_rd_fc  = fc_r;

  assign fifo_in  = {pending_slot_r, pending_last_r, pending_col_r, i_rd_data};

  cel_fifo #(
      .WIDTH(ITEM_W),
      .DEPTH(DEPTH)
  ) u_out (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(pending_r),
      .o_ready(fifo_ready),
      .i_data (fifo_in),
      .o_valid(o_unload_valid),
      .i_ready(i_unload_ready),
      .o_data (fifo_out),
      .o_count(fifo_count)
  );

  assign unused_fifo_ready = fifo_ready;
  assign {o_unload_slot, o_unload_last, o_unload_col, o_unload_data} = fifo_out;
  assign o_busy = run_r || pending_r;
  assign o_done = done_r;

  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r |-> fifo_ready);

  a_go_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_go |-> !run_r);

  a_stream_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_unload_valid && !i_unload_ready |=> o_unload_valid && $stable(
      o_unload_data
  ));

endmodule
