module cel_axi_split
  import cel_pkg::*;
#(
    parameter  int unsigned NUM_CLIENTS = 2,
    localparam int unsigned CLIENT_W    = (NUM_CLIENTS > 1) ? $clog2(NUM_CLIENTS) : 1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic         [NUM_CLIENTS-1:0]       i_req_valid,
    output logic         [NUM_CLIENTS-1:0]       o_req_ready,
    input  cel_axi_req_t [NUM_CLIENTS-1:0]       i_req,
    input  logic         [NUM_CLIENTS-1:0]       i_room,
    output logic         [NUM_CLIENTS-1:0]       o_active,
    output logic                                 o_burst_valid,
    input  logic                                 i_burst_ready,
    output logic         [   CLIENT_W-1:0]       o_burst_client,
    output logic         [ AXI_ADDR_W-1:0]       o_burst_addr,
    output logic         [  AXI_LEN_W-1:0]       o_burst_beats,
    output logic                                 o_burst_last
);

  localparam int unsigned BEAT_LOG2 = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned PAGE_LOG2 = 12;
  localparam int unsigned PAGE_BEATS = (1 << PAGE_LOG2) / AXI_BEAT_BYTES;
  localparam int unsigned BURST_MAX = 16;

  // per-client request state
  logic [NUM_CLIENTS-1:0]                 active_r;
  logic [NUM_CLIENTS-1:0]                 active_nxt;
  logic [NUM_CLIENTS-1:0][AXI_ADDR_W-1:0] addr_r;
  logic [NUM_CLIENTS-1:0][AXI_ADDR_W-1:0] addr_nxt;
  logic [NUM_CLIENTS-1:0][ AXI_LEN_W-1:0] remain_r;
  logic [NUM_CLIENTS-1:0][ AXI_LEN_W-1:0] remain_nxt;
  logic [NUM_CLIENTS-1:0][ AXI_LEN_W-1:0] burst;
  logic [NUM_CLIENTS-1:0][ AXI_LEN_W-1:0] page_left;
  logic [NUM_CLIENTS-1:0]                 burst_last;
  logic [NUM_CLIENTS-1:0]                 eligible;

  // arbitration
  logic [   CLIENT_W-1:0]                 rr_r;
  logic [   CLIENT_W-1:0]                 rr_nxt;
  logic                                   grant_any;
  logic [   CLIENT_W-1:0]                 grant;
  logic                                   take;

  // burst sizes
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      page_left[c] = AXI_LEN_W'(PAGE_BEATS) - AXI_LEN_W'(addr_r[c][PAGE_LOG2-1:BEAT_LOG2]);
      burst[c] = remain_r[c];
      if (burst[c] > AXI_LEN_W'(BURST_MAX)) begin
        burst[c] = AXI_LEN_W'(BURST_MAX);
      end
      if (burst[c] > page_left[c]) begin
        burst[c] = page_left[c];
      end
      burst_last[c] = (burst[c] == remain_r[c]);
      eligible[c]   = active_r[c] && i_room[c];
    end
  end

  // round robin from rr_r
  always_comb begin
    grant_any = 1'b0;
    grant = '0;
    for (int unsigned k = 0; k < NUM_CLIENTS; k++) begin
      logic [CLIENT_W:0] idx;
      idx = {1'b0, rr_r} + (CLIENT_W + 1)'(k);
      if (idx >= (CLIENT_W + 1)'(NUM_CLIENTS)) begin
        idx = idx - (CLIENT_W + 1)'(NUM_CLIENTS);
      end
      if (!grant_any && eligible[idx[CLIENT_W-1:0]]) begin
        grant_any = 1'b1;
        grant = idx[CLIENT_W-1:0];
      end
    end
  end

  assign o_burst_valid = grant_any;
  assign o_burst_client = grant;
  assign o_burst_addr = addr_r[grant];
  assign o_burst_beats = burst[grant];
  assign o_burst_last = burst_last[grant];
  assign take = grant_any && i_burst_ready;

  always_comb begin
    active_nxt = active_r;
    addr_nxt   = addr_r;
    remain_nxt = remain_r;
    rr_nxt     = rr_r;

    if (take) begin
      addr_nxt[grant] = addr_r[grant] + (AXI_ADDR_W'(burst[grant]) << BEAT_LOG2);
      remain_nxt[grant] = remain_r[grant] - burst[grant];
      active_nxt[grant] = !burst_last[grant];
      rr_nxt = (grant == CLIENT_W'(NUM_CLIENTS - 1)) ? '0 : grant + 1'b1;
    end

    // new requests
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      if (i_req_valid[c] && o_req_ready[c]) begin
        active_nxt[c] = 1'b1;
        addr_nxt[c]   = i_req[c].addr;
        remain_nxt[c] = i_req[c].beats;
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLIENTS; c++) begin
      o_req_ready[c] = !active_r[c];
    end
  end

  assign o_active = active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= '0;
      rr_r     <= '0;
    end else begin
      active_r <= active_nxt;
      rr_r     <= rr_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    addr_r   <= addr_nxt;
    remain_r <= remain_nxt;
  end

  for (genvar c = 0; c < NUM_CLIENTS; c++) begin : g_assert
    a_req_beats :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[c] |-> i_req[c].beats != '0);

    a_req_align :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[c] |-> i_req[c].addr[BEAT_LOG2-1:0] == '0);

    a_req_hold :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_req_valid[c] && !o_req_ready[c] |=> i_req_valid[c] && $stable(
        i_req[c]
    ));

    a_burst_size :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        active_r[c] |-> burst[c] != '0 && burst[c] <= AXI_LEN_W'(BURST_MAX));
  end

  a_burst_page :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_burst_valid |-> 32'(addr_r[grant][PAGE_LOG2-1:BEAT_LOG2]) + 32'(burst[grant])
      <= PAGE_BEATS);

endmodule
