module cel_t2_bypass
  import cel_pkg::*;
  import cel_t2_pkg::*;
#(
    parameter  int unsigned READERS    = 2,
    localparam int unsigned APP_WORD_W = Z * APP_W
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic [READERS-1:0]                       i_read,
    input logic [READERS-1:0][SLOTS-1:0]            i_read_active,
    input logic [READERS-1:0][SLOTS-1:0][COL_W-1:0] i_read_col,

    input logic                             i_early_write,
    input logic [SLOTS-1:0]                 i_early_write_active,
    input logic [SLOTS-1:0][     COL_W-1:0] i_early_write_col,
    input logic [SLOTS-1:0][APP_WORD_W-1:0] i_early_write_app,

    input logic                        i_next_write,
    input logic [SLOTS-1:0]            i_next_write_active,
    input logic [SLOTS-1:0][COL_W-1:0] i_next_write_col,

    input logic                             i_write,
    input logic [SLOTS-1:0]                 i_write_active,
    input logic [SLOTS-1:0][     COL_W-1:0] i_write_col,
    input logic [SLOTS-1:0][APP_WORD_W-1:0] i_write_app,

    input  logic [READERS-1:0][SLOTS-1:0][APP_WORD_W-1:0] i_app,
    output logic [READERS-1:0][SLOTS-1:0][APP_WORD_W-1:0] o_app
);

  typedef enum logic [2:0] {
    SRC_MEMORY,
    SRC_EARLY,
    SRC_WRITE,
    SRC_HISTORY1,
    SRC_HISTORY2
  } source_e;

  // reads at stage 1
  logic    [READERS-1:0]                            read_r;
  logic    [READERS-1:0][     SLOTS-1:0]            read_active_r;
  logic    [READERS-1:0][     SLOTS-1:0][COL_W-1:0] read_col_r;
  source_e [READERS-1:0][     SLOTS-1:0]            source_nxt;
  source_e [READERS-1:0][     SLOTS-1:0]            source_r;

  // writes of the last two cycles
  logic    [  SLOTS-1:0]                            history1_r;
  logic    [  SLOTS-1:0][     COL_W-1:0]            history1_col_r;
  logic    [  SLOTS-1:0][APP_WORD_W-1:0]            history1_app_r;
  logic    [  SLOTS-1:0][APP_WORD_W-1:0]            history2_app_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_r     <= '0;
      history1_r <= '0;
    end else begin
      read_r     <= i_read;
      history1_r <= i_write_active & {SLOTS{i_write}};
    end
  end

  always_ff @(posedge i_clk) begin
    read_active_r  <= i_read_active;
    read_col_r     <= i_read_col;
    history1_col_r <= i_write_col;
    history1_app_r <= i_write_app;
    history2_app_r <= history1_app_r;
  end

  // source of every read, chosen a cycle ahead: the youngest write that the memory read missed
  always_comb begin
    for (int unsigned r = 0; r < READERS; r++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        source_nxt[r][s] = SRC_MEMORY;
        if (read_r[r] && read_active_r[r][s]) begin
          if (i_early_write && i_early_write_active[s] &&
              i_early_write_col[s] == read_col_r[r][s]) begin
            source_nxt[r][s] = SRC_EARLY;
          end else if (i_next_write && i_next_write_active[s] && i_next_write_col[s] == read_col_r[r][s]) begin
            source_nxt[r][s] = SRC_WRITE;
          end else if (i_write && i_write_active[s] && i_write_col[s] == read_col_r[r][s]) begin
            source_nxt[r][s] = SRC_HISTORY1;
          end else if (history1_r[s] && history1_col_r[s] == read_col_r[r][s]) begin
            source_nxt[r][s] = SRC_HISTORY2;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      source_r <= '{default: '{default: SRC_MEMORY}};
    end else begin
      source_r <= source_nxt;
    end
  end

  // data at stage 2
  always_comb begin
    for (int unsigned r = 0; r < READERS; r++) begin
      for (int unsigned s = 0; s < SLOTS; s++) begin
        case (source_r[r][s])
          SRC_EARLY:    o_app[r][s] = i_early_write_app[s];
          SRC_WRITE:    o_app[r][s] = i_write_app[s];
          SRC_HISTORY1: o_app[r][s] = history1_app_r[s];
          SRC_HISTORY2: o_app[r][s] = history2_app_r[s];
          default:      o_app[r][s] = i_app[r][s];
        endcase
      end
    end
  end

  // assertions
  a_write_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_next_write |=> i_write && i_write_active == $past(
      i_next_write_active
  ) && i_write_col == $past(
      i_next_write_col
  ));

  a_early_write_follows :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_early_write |=> !i_next_write || i_next_write_col == $past(
      i_early_write_col
  ));

  a_write_announced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_write |-> $past(i_next_write));

endmodule
