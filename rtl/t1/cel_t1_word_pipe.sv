module cel_t1_word_pipe
  import cel_pkg::*;
#(
    parameter int unsigned STAGES = 8,
    localparam int unsigned SLOTS = 8,
    localparam int unsigned CODE_WORDS = NB_MAX,
    localparam int unsigned WORD_W = $clog2(CODE_WORDS),
    localparam int unsigned PASS_W = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic i_kill,

    input logic                         i_valid,
    input logic [PASS_W-1:0]            i_pass,
    input logic                         i_last_in_pass,
    input logic                         i_last_issue,
    input logic [WORD_W-1:0]            i_word,
    input logic [ SLOTS-1:0]            i_live,
    input logic [ SLOTS-1:0][ROW_W-1:0] i_row,
    input logic [ SLOTS-1:0][COL_W-1:0] i_fc,
    input logic [ SLOTS-1:0][  Z_W-1:0] i_shift,

    output logic [STAGES:0]                        o_valid,
    output logic [STAGES:0][PASS_W-1:0]            o_pass,
    output logic [STAGES:0]                        o_last_in_pass,
    output logic [STAGES:0]                        o_last_issue,
    output logic [STAGES:0][WORD_W-1:0]            o_word,
    output logic [STAGES:0][ SLOTS-1:0]            o_live,
    output logic [STAGES:0][ SLOTS-1:0][ROW_W-1:0] o_row,
    output logic [STAGES:0][ SLOTS-1:0][COL_W-1:0] o_fc,
    output logic [STAGES:0][ SLOTS-1:0][  Z_W-1:0] o_shift
);

  logic [STAGES:1]                        valid_r;
  logic [STAGES:1][PASS_W-1:0]            pass_r;
  logic [STAGES:1]                        last_in_pass_r;
  logic [STAGES:1]                        last_issue_r;
  logic [STAGES:1][WORD_W-1:0]            word_r;
  logic [STAGES:1][ SLOTS-1:0]            live_r;
  logic [STAGES:1][ SLOTS-1:0][ROW_W-1:0] row_r;
  logic [STAGES:1][ SLOTS-1:0][COL_W-1:0] fc_r;
  logic [STAGES:1][ SLOTS-1:0][  Z_W-1:0] shift_r;

  assign o_valid[0]        = i_valid;
  assign o_pass[0]         = i_pass;
  assign o_last_in_pass[0] = i_last_in_pass;
  assign o_last_issue[0]   = i_last_issue;
  assign o_word[0]         = i_word;
  assign o_live[0]         = i_live;
  assign o_row[0]          = i_row;
  assign o_fc[0]           = i_fc;
  assign o_shift[0]        = i_shift;

  // a stopped frame leaves nothing in flight
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else if (i_kill) begin
      valid_r <= '0;
    end else begin
      valid_r <= o_valid[STAGES-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    pass_r         <= o_pass[STAGES-1:0];
    last_in_pass_r <= o_last_in_pass[STAGES-1:0];
    last_issue_r   <= o_last_issue[STAGES-1:0];
    word_r         <= o_word[STAGES-1:0];
    live_r         <= o_live[STAGES-1:0];
    row_r          <= o_row[STAGES-1:0];
    fc_r           <= o_fc[STAGES-1:0];
    shift_r        <= o_shift[STAGES-1:0];
  end

  assign o_valid[STAGES:1]        = valid_r;
  assign o_pass[STAGES:1]         = pass_r;
  assign o_last_in_pass[STAGES:1] = last_in_pass_r;
  assign o_last_issue[STAGES:1]   = last_issue_r;
  assign o_word[STAGES:1]         = word_r;
  assign o_live[STAGES:1]         = live_r;
  assign o_row[STAGES:1]          = row_r;
  assign o_fc[STAGES:1]           = fc_r;
  assign o_shift[STAGES:1]        = shift_r;

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(valid_r));

endmodule
