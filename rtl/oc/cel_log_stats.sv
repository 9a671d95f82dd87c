module cel_log_stats
  import cel_pkg::*;
  import cel_log_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                  i_valid,
    input logic                  i_decoded,
    input logic                  i_tier2,
    input logic [ LOG_BIN_W-1:0] i_bin,
    input logic [LOG_RUNG_W-1:0] i_rung,
    input logic                  i_hint,
    input logic [ LOG_DIE_W-1:0] i_die,

    input logic i_clear_hist,
    input logic i_clear_rungs,
    input logic i_clear_hints,

    output logic [LOG_COUNTER_W-1:0] o_hist [LOG_TIERS][LOG_BINS],
    output logic [LOG_COUNTER_W-1:0] o_rungs[LOG_RUNGS],
    output logic [LOG_COUNTER_W-1:0] o_hints[ LOG_DIES]
);

  // a clear and an increment in one cycle leave a count of one
  function automatic logic [LOG_COUNTER_W-1:0] next_count(logic [LOG_COUNTER_W-1:0] count,
                                                          logic clear, logic increment);
    logic [LOG_COUNTER_W-1:0] base;
    base = clear ? '0 : count;
    if (increment && (base != '1)) begin
      base = base + 1'b1;
    end
    return base;
  endfunction

  for (genvar t = 0; t < LOG_TIERS; t++) begin : g_tier
    for (genvar b = 0; b < LOG_BINS; b++) begin : g_bin
      logic hit;

      assign hit = i_valid && i_decoded && (i_tier2 == (t == 1)) && (32'(i_bin) == b);

      always_ff @(posedge i_clk) begin
        if (!i_rst_n) begin
          o_hist[t][b] <= '0;
        end else begin
          o_hist[t][b] <= next_count(o_hist[t][b], i_clear_hist, hit);
        end
      end
    end
  end

  for (genvar r = 0; r < LOG_RUNGS; r++) begin : g_rung
    logic hit;

    assign hit = i_valid && (32'(i_rung) == r);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_rungs[r] <= '0;
      end else begin
        o_rungs[r] <= next_count(o_rungs[r], i_clear_rungs, hit);
      end
    end
  end

  for (genvar d = 0; d < LOG_DIES; d++) begin : g_die
    logic hit;

    assign hit = i_valid && i_hint && (32'(i_die) == d);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        o_hints[d] <= '0;
      end else begin
        o_hints[d] <= next_count(o_hints[d], i_clear_hints, hit);
      end
    end
  end

  a_rung_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid |-> 32'(i_rung) < LOG_RUNGS);

endmodule
