module cel_fb_wr_port
  import cel_pkg::*;
#(
    localparam int unsigned PLANE_IDX_W = $clog2(FB_PLANES),
    localparam int unsigned BANK_W = $clog2(FB_BANKS),
    localparam int unsigned ROWS_PER_PLANE = (FB_PLANE_WORDS + FB_BANKS - 2) / FB_BANKS + 1,
    localparam int unsigned BANK_ROW_W = $clog2(FB_PLANES * ROWS_PER_PLANE),
    localparam int unsigned ECC_GROUPS = Z / 64,
    localparam int unsigned SRAM_W = Z + 8 * ECC_GROUPS
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic            i_wr_valid,
    output logic            o_wr_ready,
    input  cel_plane_word_t i_wr,
    input  cel_fb_target_t  i_wr_target,
    input  logic            i_done_valid,
    output logic            o_done_ready,
    input  cel_plane_done_t i_done,
    input  cel_fb_target_t  i_done_target,

    output logic                      o_bind_req,
    output logic [        SLOT_W-1:0] o_bind_job,
    input  logic                      i_bind_grant,
    input  logic [FB_HARD_SLOT_W-1:0] i_bind_slot,

    output logic                  o_bank_valid,
    output logic [    BANK_W-1:0] o_bank,
    output logic [BANK_ROW_W-1:0] o_row,
    output logic [    SRAM_W-1:0] o_wdata,
    input  logic                  i_bank_grant,

    output logic                      o_free_valid,
    output logic [FB_HARD_SLOT_W-1:0] o_free_slot,

    output logic         o_plane_valid,
    input  logic         i_plane_ready,
    output cel_fb_done_t o_plane
);

  localparam int unsigned DONE_DEPTH = 2;
  localparam int unsigned RECOVERY_PLANES = 3;

  // plane in progress
  logic                                    bound_r;
  logic                                    bound_nxt;
  logic         [      FB_HARD_SLOT_W-1:0] hard_slot_r;
  logic         [      FB_HARD_SLOT_W-1:0] hard_slot_nxt;
  logic         [           FB_WORD_W-1:0] count_r;
  logic         [           FB_WORD_W-1:0] count_nxt;
  logic                                    closed_r;
  logic                                    closed_nxt;

  logic                                    hard;
  logic                                    plane_ok;
  logic         [         PLANE_IDX_W-1:0] plane_index;
  logic                                    open_word;
  logic                                    in_range;
  logic                                    accept;
  logic                                    done_take;
  logic                                    done_hard;
  logic                                    done_fifo_ready;
  logic         [$clog2(DONE_DEPTH+1)-1:0] unused_done_count;
  cel_fb_done_t                            record;
  logic         [        8*ECC_GROUPS-1:0] check;

  assign hard = !i_wr_target.recovery;
  assign plane_ok = hard ? (i_wr.plane == '0) : (32'(i_wr.plane) < RECOVERY_PLANES);
  assign plane_index = hard ? PLANE_IDX_W'(hard_slot_r) :
      PLANE_IDX_W'(HARD_SLOTS) + PLANE_IDX_W'(i_wr_target.slot) * PLANE_IDX_W'(RECOVERY_PLANES)
      + PLANE_IDX_W'(i_wr.plane);

  // A done takes its cycle, so that no word or binding of the next plane meets it.
  assign open_word = i_wr_valid && !i_done_valid && !closed_r;
  assign in_range = (32'(count_r) < FB_PLANE_WORDS) && plane_ok;

  assign o_bind_req = open_word && hard && !bound_r;
  assign o_bind_job = i_wr.slot;

  assign o_bank_valid = open_word && (!hard || bound_r) && in_range;
  assign o_wr_ready = open_word && (!hard || bound_r) && (!in_range || i_bank_grant);
  assign accept = i_wr_valid && o_wr_ready;

  cel_fb_addr u_addr (
      .i_plane(plane_index),
      .i_word (count_r),
      .o_bank (o_bank),
      .o_row  (o_row)
  );

  for (genvar g = 0; g < ECC_GROUPS; g++) begin : g_ecc
    cel_secded_enc u_enc (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_data (i_wr.data[64*g+:64]),
        .o_check(check[8*g+:8])
    );
  end

  assign o_wdata = {check, i_wr.data};

  // plane done record
  assign o_done_ready = done_fifo_ready;
  assign done_take = i_done_valid && o_done_ready;
  assign done_hard = !i_done_target.recovery;

  always_comb begin
    record        = '0;
    record.slot   = i_done.slot;
    record.plane  = i_done.plane;
    record.status = i_done.status;
    if (done_hard) begin
      record.held                             = bound_r && (i_done.status == PLANE_OK);
      record.buffer.recovery                  = 1'b0;
      record.buffer.index[FB_HARD_SLOT_W-1:0] = hard_slot_r;
    end else begin
      record.held            = (i_done.status == PLANE_OK);
      record.buffer.recovery = 1'b1;
      record.buffer.index    = FB_SLOT_W'(i_done_target.slot);
    end
  end

  cel_fifo #(
      .WIDTH($bits(cel_fb_done_t)),
      .DEPTH(DONE_DEPTH)
  ) u_done_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(done_take),
      .o_ready(done_fifo_ready),
      .i_data (record),
      .o_valid(o_plane_valid),
      .i_ready(i_plane_ready),
      .o_data (o_plane),
      .o_count(unused_done_count)
  );

  // a failed plane gives its hard-read slot back
  assign o_free_valid = bound_r && done_take && done_hard && (i_done.status != PLANE_OK);
  assign o_free_slot  = hard_slot_r;

  always_comb begin
    bound_nxt     = bound_r;
    hard_slot_nxt = hard_slot_r;
    count_nxt     = count_r;
    closed_nxt    = closed_r;

    if (i_bind_grant) begin
      bound_nxt     = 1'b1;
      hard_slot_nxt = i_bind_slot;
    end

    if (accept) begin
      if (i_wr.last) begin
        closed_nxt = 1'b1;
        count_nxt  = '0;
      end else if (in_range) begin
        count_nxt = count_r + 1'b1;
      end
    end

    if (done_take) begin
      bound_nxt  = 1'b0;
      count_nxt  = '0;
      closed_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_r     <= 1'b0;
      hard_slot_r <= '0;
      count_r     <= '0;
      closed_r    <= 1'b0;
    end else begin
      bound_r     <= bound_nxt;
      hard_slot_r <= hard_slot_nxt;
      count_r     <= count_nxt;
      closed_r    <= closed_nxt;
    end
  end

  a_word_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_wr_valid && !o_wr_ready |=> i_wr_valid && $stable(
      i_wr
  ) && $stable(
      i_wr_target
  ));

  a_bind_only_on_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bind_grant |-> o_bind_req);

  a_plane_index_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_wr_valid |-> plane_ok);

  a_done_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_done_valid && !o_done_ready |=> i_done_valid && $stable(
      i_done
  ));

  a_count_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= FB_PLANE_WORDS);

endmodule
