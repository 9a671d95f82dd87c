module cel_log_merge
  import cel_pkg::*;
  import cel_log_pkg::*;
#(
    parameter  int unsigned SOURCES = 2,
    localparam int unsigned DROP_W  = $clog2(SOURCES + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    input logic            [SOURCES-1:0] i_valid,
    input cel_log_queued_t               i_event[SOURCES],

    output logic                         o_valid,
    output cel_log_queued_t              o_event,
    output logic            [ DROP_W-1:0] o_dropped
);

  localparam int unsigned EVENT_W = $bits(cel_log_queued_t);
  localparam int unsigned SOURCE_W = (SOURCES > 1) ? $clog2(SOURCES) : 1;
  localparam int unsigned QUEUE_COUNT_W = $clog2(LOG_QUEUE_DEPTH + 1);

  logic            [ SOURCES-1:0] queue_ready;
  logic            [ SOURCES-1:0] queue_valid;
  logic            [ SOURCES-1:0] queue_pop;
  cel_log_queued_t                queue_event [SOURCES];
  logic            [ SOURCES-1:0] refused;

  logic            [SOURCE_W-1:0] next_r;
  logic            [SOURCE_W-1:0] next_nxt;
  logic            [ SOURCES-1:0] later;
  logic            [ SOURCES-1:0] grant;
  logic            [SOURCE_W-1:0] grant_index;
  logic                           granted;
  logic                           valid_r;
  cel_log_queued_t                event_r;
  logic            [  DROP_W-1:0] dropped_r;
  logic            [  DROP_W-1:0] dropped_nxt;

  // one small queue per source, so that sources reporting in one cycle all keep their events
  for (genvar s = 0; s < SOURCES; s++) begin : g_queue
    logic [QUEUE_COUNT_W-1:0] count;

    cel_fifo #(
        .WIDTH(EVENT_W),
        .DEPTH(LOG_QUEUE_DEPTH)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(i_valid[s]),
        .o_ready(queue_ready[s]),
        .i_data (i_event[s]),
        .o_valid(queue_valid[s]),
        .i_ready(queue_pop[s]),
        .o_data (queue_event[s]),
        .o_count(count)
    );

    assign refused[s]   = i_valid[s] && !queue_ready[s];
    assign queue_pop[s] = grant[s];

    a_pop_valid :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) queue_pop[s] |-> queue_valid[s]);

    a_count :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count) <= LOG_QUEUE_DEPTH);
  end

  // round robin: the lowest waiting source at or after the pointer, else the lowest of all
  assign later = queue_valid & ~((SOURCES'(1) << next_r) - SOURCES'(1));

  always_comb begin
    grant_index = '0;
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (queue_valid[s]) begin
        grant_index = SOURCE_W'(s);
      end
    end
    for (int s = SOURCES - 1; s >= 0; s--) begin
      if (later[s]) begin
        grant_index = SOURCE_W'(s);
      end
    end
  end

  assign granted = (queue_valid != '0);
  assign grant = granted ? (SOURCES'(1) << grant_index) : '0;

  assign next_nxt = !granted ? next_r
      : ((32'(grant_index) == SOURCES - 1) ? '0 : grant_index + 1'b1);

  always_comb begin
    dropped_nxt = '0;
    for (int s = 0; s < SOURCES; s++) begin
      dropped_nxt = dropped_nxt + DROP_W'(refused[s]);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_r <= '0;
      valid_r <= 1'b0;
      dropped_r <= '0;
    end else begin
      next_r <= next_nxt;
      valid_r <= granted;
      dropped_r <= dropped_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (granted) begin
      event_r <= queue_event[grant_index];
    end
  end

  assign o_valid   = valid_r;
  assign o_event   = event_r;
  assign o_dropped = dropped_r;

  a_one_grant :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_grant_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (queue_valid != '0) |-> granted);

  // the bound behind the error log's slot hold: a waiting head is served within one round
  for (genvar s = 0; s < SOURCES; s++) begin : g_served
    a_head_served :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        queue_valid[s] |-> ##[0:SOURCES-1] queue_pop[s]);
  end

endmodule
