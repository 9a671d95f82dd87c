module tb_cel_axi_mgr;
  import cel_pkg::*;

  // the routed netlist has the client counts of the top
`ifdef CEL_GLS
  localparam int unsigned NUM_RD = NUM_RD_CLIENTS;
  localparam int unsigned NUM_WR = NUM_WR_CLIENTS;
`else
  localparam int unsigned NUM_RD = 3;
  localparam int unsigned NUM_WR = 3;
`endif
  localparam int unsigned BYTES = AXI_BEAT_BYTES;
  localparam int unsigned BEAT_LOG2 = $clog2(BYTES);
  localparam longint unsigned RD_BASE = 64'h0000_0010_0000_0000;
  localparam longint unsigned WR_BASE = 64'h0000_0020_0000_0000;
  localparam longint unsigned REGION = 64'h0000_0000_0100_0000;

  typedef struct {
    longint unsigned addr;
    int unsigned     beats;
  } req_t;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wbeat_t;

  logic                                          i_clk = 1'b0;
  logic                                          i_rst_n = 1'b0;

  logic         [    NUM_RD-1:0]                 rd_req_valid;
  logic         [    NUM_RD-1:0]                 rd_req_ready;
  cel_axi_req_t [    NUM_RD-1:0]                 rd_req;
  logic         [    NUM_RD-1:0]                 rd_valid;
  logic         [AXI_DATA_W-1:0]                 rd_data;
  logic         [    NUM_RD-1:0]                 rd_last;
  logic                                          rd_err;
  logic         [    NUM_WR-1:0]                 wr_req_valid;
  logic         [    NUM_WR-1:0]                 wr_req_ready;
  cel_axi_req_t [    NUM_WR-1:0]                 wr_req;
  logic         [    NUM_WR-1:0]                 wr_dvalid;
  logic         [    NUM_WR-1:0]                 wr_dready;
  logic         [    NUM_WR-1:0][AXI_DATA_W-1:0] wr_data;
  logic         [    NUM_WR-1:0][AXI_STRB_W-1:0] wr_strb;
  logic         [    NUM_WR-1:0]                 wr_dlast;
  logic         [    NUM_WR-1:0]                 wr_resp_valid;
  logic         [    NUM_WR-1:0]                 wr_resp_ready;
  logic         [    NUM_WR-1:0]                 wr_resp_err;
  logic                                          busy;

  logic awvalid, awready, awlock, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, arlock, rvalid, rready, rlast;
  logic [AXI_ID_W-1:0] awid, bid, arid, rid;
  logic [AXI_ADDR_W-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic [AXI_DATA_W-1:0] wdata, rdata;
  logic         [AXI_STRB_W-1:0] wstrb;

  // per-client drivers write unpacked copies, so that no two processes write one vector
  logic                          rd_req_valid_q[NUM_RD];
  cel_axi_req_t                  rd_req_q      [NUM_RD];
  logic                          wr_req_valid_q[NUM_WR];
  cel_axi_req_t                  wr_req_q      [NUM_WR];
  logic                          wr_dvalid_q   [NUM_WR];
  logic         [AXI_DATA_W-1:0] wr_data_q     [NUM_WR];
  logic         [AXI_STRB_W-1:0] wr_strb_q     [NUM_WR];
  logic                          wr_dlast_q    [NUM_WR];

  always_comb begin
    for (int c = 0; c < NUM_RD; c++) begin
      rd_req_valid[c] = rd_req_valid_q[c];
      rd_req[c] = rd_req_q[c];
    end
    for (int c = 0; c < NUM_WR; c++) begin
      wr_req_valid[c] = wr_req_valid_q[c];
      wr_req[c] = wr_req_q[c];
      wr_dvalid[c] = wr_dvalid_q[c];
      wr_data[c] = wr_data_q[c];
      wr_strb[c] = wr_strb_q[c];
      wr_dlast[c] = wr_dlast_q[c];
    end
  end

  always #1 i_clk = ~i_clk;

  cel_axi_mgr #(
      .NUM_RD(NUM_RD),
      .NUM_WR(NUM_WR)
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rd_req_valid (rd_req_valid),
      .o_rd_req_ready (rd_req_ready),
      .i_rd_req       (rd_req),
      .o_rd_valid     (rd_valid),
      .o_rd_data      (rd_data),
      .o_rd_last      (rd_last),
      .o_rd_err       (rd_err),
      .i_wr_req_valid (wr_req_valid),
      .o_wr_req_ready (wr_req_ready),
      .i_wr_req       (wr_req),
      .i_wr_dvalid    (wr_dvalid),
      .o_wr_dready    (wr_dready),
      .i_wr_data      (wr_data),
      .i_wr_strb      (wr_strb),
      .i_wr_dlast     (wr_dlast),
      .o_wr_resp_valid(wr_resp_valid),
      .i_wr_resp_ready(wr_resp_ready),
      .o_wr_resp_err  (wr_resp_err),
      .o_wr_resp_decerr(),
      .o_busy         (busy),
      .o_axi_awvalid  (awvalid),
      .i_axi_awready  (awready),
      .o_axi_awid     (awid),
      .o_axi_awaddr   (awaddr),
      .o_axi_awlen    (awlen),
      .o_axi_awsize   (awsize),
      .o_axi_awburst  (awburst),
      .o_axi_awcache  (awcache),
      .o_axi_awprot   (awprot),
      .o_axi_awlock   (awlock),
      .o_axi_wvalid   (wvalid),
      .i_axi_wready   (wready),
      .o_axi_wdata    (wdata),
      .o_axi_wstrb    (wstrb),
      .o_axi_wlast    (wlast),
      .i_axi_bvalid   (bvalid),
      .o_axi_bready   (bready),
      .i_axi_bid      (bid),
      .i_axi_bresp    (bresp),
      .o_axi_arvalid  (arvalid),
      .i_axi_arready  (arready),
      .o_axi_arid     (arid),
      .o_axi_araddr   (araddr),
      .o_axi_arlen    (arlen),
      .o_axi_arsize   (arsize),
      .o_axi_arburst  (arburst),
      .o_axi_arcache  (arcache),
      .o_axi_arprot   (arprot),
      .o_axi_arlock   (arlock),
      .i_axi_rvalid   (rvalid),
      .o_axi_rready   (rready),
      .i_axi_rid      (rid),
      .i_axi_rdata    (rdata),
      .i_axi_rresp    (rresp),
      .i_axi_rlast    (rlast)
  );

  tb_axi_mem #(
      .DATA_W (AXI_DATA_W),
      .ID_W   (AXI_ID_W),
      .NUM_IDS(4)
  ) mem (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_awvalid(awvalid),
      .o_awready(awready),
      .i_awid   (awid),
      .i_awaddr (awaddr),
      .i_awlen  (awlen),
      .i_awsize (awsize),
      .i_awburst(awburst),
      .i_awcache(awcache),
      .i_awprot (awprot),
      .i_awlock (awlock),
      .i_wvalid (wvalid),
      .o_wready (wready),
      .i_wdata  (wdata),
      .i_wstrb  (wstrb),
      .i_wlast  (wlast),
      .o_bvalid (bvalid),
      .i_bready (bready),
      .o_bid    (bid),
      .o_bresp  (bresp),
      .i_arvalid(arvalid),
      .o_arready(arready),
      .i_arid   (arid),
      .i_araddr (araddr),
      .i_arlen  (arlen),
      .i_arsize (arsize),
      .i_arburst(arburst),
      .i_arcache(arcache),
      .i_arprot (arprot),
      .i_arlock (arlock),
      .o_rvalid (rvalid),
      .i_rready (rready),
      .o_rid    (rid),
      .o_rdata  (rdata),
      .o_rresp  (rresp),
      .o_rlast  (rlast)
  );

  int unsigned errors = 0;
  longint unsigned cycle = 0;

  // expectations, per client
  req_t rd_exp[NUM_RD][$];
  int unsigned rd_beat[NUM_RD];
  int unsigned rd_done[NUM_RD];
  int unsigned rd_beats_seen = 0;
  int unsigned rd_err_seen = 0;
  req_t wr_issued[NUM_WR][$];
  bit wr_exp_err[NUM_WR][$];
  wbeat_t wr_beats[NUM_WR][$];
  int unsigned wr_done[NUM_WR];
  int unsigned wr_err_seen = 0;
  logic [AXI_DATA_W-1:0] exp_mem[longint unsigned];
  longint unsigned wr_next[NUM_WR];
  int outstanding = 0;
  bit traffic_on = 1'b0;
  int unsigned max_busy_gap = 0;
  int unsigned wr_data_pct = 75;

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("%0t FAIL %s", $time, msg);
  endfunction

  function automatic bit req_err(req_t r);
    for (int unsigned b = 0; b < r.beats; b++) begin
      if (mem.page_resp(r.addr + (longint'(b) << BEAT_LOG2)) inside {2'b10, 2'b11}) return 1'b1;
    end
    return 1'b0;
  endfunction

  always @(posedge i_clk) cycle++;

  bit trace;
  initial begin
    trace = $test$plusargs("trace");
    mem.trace = trace;
  end

  always @(posedge i_clk) begin
    if (trace && i_rst_n) begin
      if (arvalid && arready) $display("%0t ar id %0d addr %h len %0d", $time, arid, araddr, arlen);
      if (rvalid && rready) $display("%0t r id %0d resp %0d last %0d", $time, rid, rresp, rlast);
      if (wvalid && wready) $display("%0t w last %0d", $time, wlast);
      if (awvalid && awready) $display("%0t aw id %0d addr %h len %0d", $time, awid, awaddr, awlen);
      if (bvalid && bready) $display("%0t b id %0d resp %0d", $time, bid, bresp);
      for (int c = 0; c < NUM_RD; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          $display("%0t rd req %0d addr %h beats %0d", $time, c, rd_req[c].addr, rd_req[c].beats);
        end
        if (rd_valid[c]) $display("%0t rd beat %0d last %0d err %0d", $time, c, rd_last[c], rd_err);
      end
    end
  end

  // read checker
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int c = 0; c < NUM_RD; c++) begin
        if (rd_valid[c]) begin
          if (rd_exp[c].size() == 0) begin
            fail($sformatf("read client %0d: beat without request", c));
          end else begin
            req_t r;
            longint unsigned a;
            logic exp_err;
            r = rd_exp[c][0];
            a = r.addr + (longint'(rd_beat[c]) << BEAT_LOG2);
            exp_err = mem.page_resp(a) inside {2'b10, 2'b11};
            if (rd_data != mem.read_beat(a)) begin
              fail($sformatf("read client %0d addr %h: data mismatch", c, a));
            end
            if (rd_err != exp_err) begin
              fail($sformatf("read client %0d addr %h: err %0d expected %0d", c, a, rd_err, exp_err
                   ));
            end
            if (rd_last[c] != (rd_beat[c] == r.beats - 1)) begin
              fail(
                  $sformatf(
                  "read client %0d: last %0d on beat %0d of %0d", c, rd_last[c], rd_beat[c], r.beats
                  ));
            end
            rd_beats_seen++;
            if (exp_err) rd_err_seen++;
            rd_beat[c]++;
            if (rd_beat[c] == r.beats) begin
              rd_beat[c] = 0;
              void'(rd_exp[c].pop_front());
              rd_done[c]++;
              outstanding--;
            end
          end
        end
      end
    end
  end

  // write response checker
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int c = 0; c < NUM_WR; c++) begin
        if (wr_resp_valid[c] && wr_resp_ready[c]) begin
          if (wr_exp_err[c].size() == 0) begin
            fail($sformatf("write client %0d: response without request", c));
          end else begin
            bit e;
            e = wr_exp_err[c].pop_front();
            if (wr_resp_err[c] != e) begin
              fail($sformatf("write client %0d: response err %0d expected %0d", c, wr_resp_err[c], e
                   ));
            end
            if (e) wr_err_seen++;
            wr_done[c]++;
            outstanding--;
          end
        end
      end
      wr_resp_ready <= NUM_WR'($urandom());
    end else begin
      wr_resp_ready <= '0;
    end
  end

  // fairness: with the memory at full rate, a client with beats left to issue never waits
  // behind more than a few bursts of one other client
  bit fair_check = 1'b0;
  int rd_left[NUM_RD];
  int wr_left[NUM_WR];
  int rd_bursts[NUM_RD];
  int rd_run = 0;
  int wr_run = 0;
  int rd_run_id = -1;
  int wr_run_id = -1;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int c = 0; c < NUM_RD; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) rd_left[c] += int'(rd_req[c].beats);
      end
      for (int c = 0; c < NUM_WR; c++) begin
        if (wr_req_valid[c] && wr_req_ready[c]) wr_left[c] += int'(wr_req[c].beats);
      end
      if (arvalid && arready) begin
        bit other;
        other = 1'b0;
        for (int c = 0; c < NUM_RD; c++) begin
          if (c != int'(arid) && rd_left[c] > 0 && rd_bursts[c] < 14) other = 1'b1;
        end
        rd_run = (int'(arid) == rd_run_id && other) ? rd_run + 1 : 1;
        rd_run_id = int'(arid);
        if (fair_check && rd_run > 3) fail($sformatf("read client %0d starves the others", arid));
        rd_left[arid] -= int'(arlen) + 1;
        rd_bursts[arid]++;
      end
      if (rvalid && rready && rlast) rd_bursts[rid]--;
      if (awvalid && awready) begin
        bit other;
        other = 1'b0;
        for (int c = 0; c < NUM_WR; c++) if (c != int'(awid) && wr_left[c] > 0) other = 1'b1;
        wr_run = (int'(awid) == wr_run_id && other) ? wr_run + 1 : 1;
        wr_run_id = int'(awid);
        if (fair_check && wr_run > 3) fail($sformatf("write client %0d starves the others", awid));
        wr_left[awid] -= int'(awlen) + 1;
      end
    end else begin
      for (int c = 0; c < NUM_RD; c++) begin
        rd_left[c]   = 0;
        rd_bursts[c] = 0;
      end
      for (int c = 0; c < NUM_WR; c++) wr_left[c] = 0;
    end
  end

  // busy must cover every request in flight
  always @(negedge i_clk) begin
    if (i_rst_n && traffic_on && outstanding > 0 && !busy) begin
      fail($sformatf("o_busy low with %0d requests in flight", outstanding));
    end
  end

  // write data rate: with ready at 100%, once a beat of a burst other than its last is taken,
  // the next beat must be taken in the next cycle if its client offers it in that cycle
  bit w_rate_check = 1'b0;
  int unsigned w_rate_beats = 0;
  int w_owner[$];
  bit w_next_due = 1'b0;
  int w_due_client = 0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      w_owner.delete();
      w_next_due = 1'b0;
    end else begin
      if (w_next_due && !(wvalid && wready)) begin
        fail($sformatf("write client %0d: offered beat not taken in the cycle after the last one",
                       w_due_client));
      end
      w_next_due = 1'b0;
      if (wvalid && wready) begin
        if (w_owner.size() == 0) begin
          fail("w beat without a client beat taken");
        end else begin
          int c;
          c = w_owner.pop_front();
          if (w_rate_check && !wlast && wr_dvalid[c]) begin
            w_next_due = 1'b1;
            w_due_client = c;
            w_rate_beats++;
          end
        end
      end
      for (int c = 0; c < NUM_WR; c++) begin
        if (wr_dvalid[c] && wr_dready[c]) w_owner.push_back(c);
      end
    end
  end

  // progress: with requests in flight, some request, beat or response moves within
  // STALL_LIMIT cycles, else the run ends
  localparam int unsigned STALL_LIMIT = 20000;
  int unsigned stall_cycles = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && outstanding > 0 && rd_valid == '0 && (wr_dvalid & wr_dready) == '0 &&
        (wr_resp_valid & wr_resp_ready) == '0 && (rd_req_valid & rd_req_ready) == '0 &&
        (wr_req_valid & wr_req_ready) == '0) begin
      stall_cycles++;
      if (stall_cycles == STALL_LIMIT) begin
        $display("FAIL: axi_mgr: no progress for %0d cycles with %0d requests in flight",
                 STALL_LIMIT, outstanding);
        $fatal(1);
      end
    end else begin
      stall_cycles = 0;
    end
  end

  // reset behaviour, from the first clock edge in reset on
  logic rst_seen_n = 1'b1;
  always @(posedge i_clk) rst_seen_n <= i_rst_n;
  always @(posedge i_clk) begin
    if (!i_rst_n && !rst_seen_n && cycle > 2) begin
      if (awvalid || wvalid || arvalid || rready || bready || (rd_valid != '0) ||
          (wr_resp_valid != '0)) begin
        fail("output active in reset");
      end
    end
  end

  task automatic rd_request(int c, longint unsigned addr, int unsigned beats);
    req_t r;
    r.addr  = addr;
    r.beats = beats;
    rd_req_valid_q[c] <= 1'b1;
    rd_req_q[c].addr  <= addr;
    rd_req_q[c].beats <= AXI_LEN_W'(beats);
    @(posedge i_clk);
    while (!rd_req_ready[c]) @(posedge i_clk);
    if (trace) $display("%0t push rd exp %0d addr %h beats %0d", $time, c, r.addr, r.beats);
    rd_exp[c].push_back(r);
    outstanding++;
    rd_req_valid_q[c] <= 1'b0;
  endtask

  task automatic wr_request(int c, longint unsigned addr, int unsigned beats);
    req_t r;
    r.addr  = addr;
    r.beats = beats;
    for (int unsigned b = 0; b < beats; b++) begin
      wbeat_t w;
      longint unsigned a;
      for (int i = 0; i < AXI_DATA_W / 32; i++) w.data[i*32+:32] = $urandom();
      w.strb = ($urandom_range(3) == 0) ? AXI_STRB_W'({$urandom(), $urandom()}) : '1;
      w.last = (b == beats - 1);
      wr_beats[c].push_back(w);
      a = addr + (longint'(b) << BEAT_LOG2);
      if (mem.page_resp(a) == 2'b00) begin
        logic [AXI_DATA_W-1:0] v;
        v = exp_mem.exists(a >> BEAT_LOG2) ? exp_mem[a>>BEAT_LOG2] : mem.read_beat(a);
        for (int i = 0; i < AXI_STRB_W; i++) begin
          if (w.strb[i]) v[i*8+:8] = w.data[i*8+:8];
        end
        exp_mem[a>>BEAT_LOG2] = v;
      end
    end
    wr_exp_err[c].push_back(req_err(r));
    wr_req_valid_q[c] <= 1'b1;
    wr_req_q[c].addr  <= addr;
    wr_req_q[c].beats <= AXI_LEN_W'(beats);
    @(posedge i_clk);
    while (!wr_req_ready[c]) @(posedge i_clk);
    outstanding++;
    wr_req_valid_q[c] <= 1'b0;
  endtask

  // write data drivers: beats of every request in order, with random gaps
  for (genvar c = 0; c < NUM_WR; c++) begin : g_wdata
    always @(posedge i_clk) begin
      if (!i_rst_n) begin
        wr_dvalid_q[c] <= 1'b0;
      end else begin
        if (wr_dvalid[c] && wr_dready[c]) begin
          void'(wr_beats[c].pop_front());
        end
        if (wr_dvalid[c] && !wr_dready[c]) begin
          wr_dvalid_q[c] <= 1'b1;
        end else if (wr_beats[c].size() > 0 && $urandom_range(99) < wr_data_pct) begin
          wr_dvalid_q[c] <= 1'b1;
          wr_data_q[c]   <= wr_beats[c][0].data;
          wr_strb_q[c]   <= wr_beats[c][0].strb;
          wr_dlast_q[c]  <= wr_beats[c][0].last;
        end else begin
          wr_dvalid_q[c] <= 1'b0;
        end
      end
    end
  end

  function automatic int unsigned rand_beats();
    int unsigned k;
    k = $urandom_range(99);
    if (k < 40) return $urandom_range(4, 1);
    if (k < 80) return $urandom_range(40, 5);
    if (k < 97) return $urandom_range(300, 41);
    return $urandom_range(1200, 301);
  endfunction

  task automatic rd_client(int c, int n);
    for (int i = 0; i < n; i++) begin
      longint unsigned addr;
      addr = RD_BASE + longint'(c) * REGION + (longint'($urandom_range(4095)) << BEAT_LOG2);
      rd_request(c, addr, rand_beats());
      repeat ($urandom_range(6)) @(posedge i_clk);
    end
  endtask

  task automatic wr_client(int c, int n);
    for (int i = 0; i < n; i++) begin
      int unsigned beats;
      beats = rand_beats();
      if (beats > 200) beats = 200;
      wr_next[c] += longint'($urandom_range(50)) << BEAT_LOG2;
      wr_request(c, wr_next[c], beats);
      wr_next[c] += longint'(beats) << BEAT_LOG2;
      repeat ($urandom_range(6)) @(posedge i_clk);
    end
  endtask

  task automatic drain(int limit);
    int n;
    n = 0;
    while ((outstanding > 0 || busy) && n < limit) begin
      @(posedge i_clk);
      n++;
    end
    if (n >= limit) fail($sformatf("traffic did not drain, %0d in flight", outstanding));
  endtask

  task automatic traffic(int n_rd, int n_wr);
    traffic_on = 1'b1;
    for (int c = 0; c < NUM_RD; c++) begin
      automatic int cc = c;
      fork
        rd_client(cc, n_rd);
      join_none
    end
    for (int c = 0; c < NUM_WR; c++) begin
      automatic int cc = c;
      fork
        wr_client(cc, n_wr);
      join_none
    end
    wait fork;
  endtask

  // ready and gap percentages of the memory model on its three manager channels and two
  // response channels, and its read reordering
  function automatic void mem_rates(int unsigned ready_pct, int unsigned r_gap_pct,
                                    int unsigned b_gap_pct, bit reorder);
    mem.ar_ready_pct = ready_pct;
    mem.aw_ready_pct = ready_pct;
    mem.w_ready_pct = ready_pct;
    mem.r_gap_pct = r_gap_pct;
    mem.b_gap_pct = b_gap_pct;
    mem.reorder = reorder;
  endfunction

  // memory ready counts at the start of a phase
  longint unsigned ar_waits_base;
  longint unsigned aw_waits_base;
  longint unsigned w_waits_base;

  function automatic void waits_mark();
    ar_waits_base = mem.ar_waits;
    aw_waits_base = mem.aw_waits;
    w_waits_base = mem.w_waits;
  endfunction

  // the ready-after-valid case must be met on every channel
  function automatic void waits_check(string phase);
    if (mem.ar_waits == ar_waits_base) fail({phase, ": arready never rose after arvalid"});
    if (mem.aw_waits == aw_waits_base) fail({phase, ": awready never rose after awvalid"});
    if (mem.w_waits == w_waits_base) fail({phase, ": wready never rose after wvalid"});
  endfunction

  task automatic check_memory();
    foreach (exp_mem[b]) begin
      if (mem.read_beat(b << BEAT_LOG2) != exp_mem[b]) begin
        fail($sformatf("memory at %h differs after writes", b << BEAT_LOG2));
      end
    end
  endtask

  initial begin
    for (int c = 0; c < NUM_RD; c++) rd_req_valid_q[c] = 1'b0;
    for (int c = 0; c < NUM_WR; c++) wr_req_valid_q[c] = 1'b0;
    for (int c = 0; c < NUM_WR; c++) wr_next[c] = WR_BASE + longint'(c) * REGION;

    // error pages in both read and write regions
    for (int c = 0; c < NUM_RD; c++) begin
      mem.add_err_page(RD_BASE + longint'(c) * REGION + 64'h3000, 2'b10);
      mem.add_err_page(RD_BASE + longint'(c) * REGION + 64'h5000, 2'b11);
    end
    for (int c = 0; c < NUM_WR; c++) begin
      mem.add_err_page(WR_BASE + longint'(c) * REGION + 64'h2000, 2'b10);
      mem.add_err_page(WR_BASE + longint'(c) * REGION + 64'h6000, 2'b11);
    end

    repeat (5) @(posedge i_clk);
    i_rst_n <= 1'b1;

    // random latency, backpressure and reordering
    traffic(60, 40);
    drain(200000);
    check_memory();
    $display("phase 1: %0d read beats (%0d with error), %0d write errors", rd_beats_seen,
             rd_err_seen, wr_err_seen);

    // full rate, in order
    mem_rates(100, 0, 0, 1'b0);
    fair_check = 1'b1;
    w_rate_check = 1'b1;
    w_rate_beats = 0;
    traffic(30, 30);
    drain(200000);
    fair_check = 1'b0;
    w_rate_check = 1'b0;
    check_memory();
    if (w_rate_beats == 0) fail("phase 2: no write beat rate-checked");
    $display("phase 2: %0d read beats, %0d bursts read, %0d bursts written, %0d beats rate-checked",
             rd_beats_seen, mem.reads, mem.writes, w_rate_beats);

    // reset in mid-traffic, then a request in the first cycle after reset
    mem_rates(60, 10, 0, 1'b1);
    fork
      traffic(1000, 1000);
    join_none
    repeat (1500) @(posedge i_clk);
    disable fork;
    i_rst_n <= 1'b0;
    for (int c = 0; c < NUM_RD; c++) rd_req_valid_q[c] <= 1'b0;
    for (int c = 0; c < NUM_WR; c++) wr_req_valid_q[c] <= 1'b0;
    repeat (4) @(posedge i_clk);
    for (int c = 0; c < NUM_RD; c++) begin
      rd_exp[c].delete();
      rd_beat[c] = 0;
    end
    for (int c = 0; c < NUM_WR; c++) begin
      wr_exp_err[c].delete();
      wr_beats[c].delete();
    end
    outstanding = 0;
    exp_mem.delete();
    rd_req_valid_q[0] <= 1'b1;
    rd_req_q[0].addr <= RD_BASE + 64'h40000;
    rd_req_q[0].beats <= AXI_LEN_W'(20);
    wr_req_valid_q[1] <= 1'b1;
    wr_req_q[1].addr <= WR_BASE + REGION + 64'h80000;
    wr_req_q[1].beats <= AXI_LEN_W'(3);
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    if (!rd_req_ready[0] || !wr_req_ready[1])
      fail("request refused in the first cycle after reset");
    begin
      req_t r;
      r.addr  = RD_BASE + 64'h40000;
      r.beats = 20;
      rd_exp[0].push_back(r);
      r.addr  = WR_BASE + REGION + 64'h80000;
      r.beats = 3;
      wr_exp_err[1].push_back(1'b0);
      for (int b = 0; b < 3; b++) begin
        wbeat_t w;
        w.data = {AXI_DATA_W / 32{32'hC0DE_0000 + 32'(b)}};
        w.strb = '1;
        w.last = (b == 2);
        wr_beats[1].push_back(w);
        exp_mem[(r.addr>>BEAT_LOG2)+longint'(b)] = w.data;
      end
      outstanding = 2;
    end
    rd_req_valid_q[0] <= 1'b0;
    wr_req_valid_q[1] <= 1'b0;
    drain(20000);
    traffic(20, 20);
    drain(200000);
    check_memory();
    $display("phase 3: %0d read beats, %0d bursts read, %0d bursts written", rd_beats_seen,
             mem.reads, mem.writes);

    // ready only after valid, full rate, every write beat offered
    mem.ready_waits_valid = 1'b1;
    mem_rates(100, 0, 0, 1'b0);
    wr_data_pct = 100;
    w_rate_check = 1'b1;
    w_rate_beats = 0;
    waits_mark();
    traffic(30, 30);
    drain(200000);
    w_rate_check = 1'b0;
    check_memory();
    waits_check("phase 4");
    if (w_rate_beats == 0) fail("phase 4: no write beat rate-checked");
    $display("phase 4: %0d read beats, %0d bursts read, %0d bursts written, %0d beats rate-checked",
             rd_beats_seen, mem.reads, mem.writes, w_rate_beats);
    $display("phase 4: ready after valid %0d ar, %0d aw, %0d w", mem.ar_waits - ar_waits_base,
             mem.aw_waits - aw_waits_base, mem.w_waits - w_waits_base);

    // ready only after valid, random ready, latency and reordering
    mem_rates(70, 20, 20, 1'b1);
    wr_data_pct = 75;
    waits_mark();
    traffic(40, 30);
    drain(200000);
    check_memory();
    waits_check("phase 5");
    $display("phase 5: %0d read beats, %0d bursts read, %0d bursts written", rd_beats_seen,
             mem.reads, mem.writes);
    $display("phase 5: ready after valid %0d ar, %0d aw, %0d w", mem.ar_waits - ar_waits_base,
             mem.aw_waits - aw_waits_base, mem.w_waits - w_waits_base);

    if (mem.errors != 0)
      fail($sformatf("%0d protocol errors seen by the memory model", mem.errors));
    for (int c = 0; c < NUM_RD; c++) begin
      if (rd_exp[c].size() != 0) fail($sformatf("read client %0d: requests left", c));
    end
    if (rd_err_seen == 0 || wr_err_seen == 0) fail("error injection never hit");
    if (errors == 0) begin
      $display("PASS: axi_mgr");
    end else begin
      $display("FAIL: axi_mgr: %0d errors", errors);
    end
    if (errors != 0) $fatal(1);
    $finish;
  end

  initial begin
    #4000000;
    $display("FAIL: axi_mgr: timeout");
    $fatal(1);
  end

endmodule
