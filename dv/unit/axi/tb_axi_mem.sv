module tb_axi_mem #(
    parameter int unsigned DATA_W = 256,
    parameter int unsigned ID_W = 4,
    parameter int unsigned NUM_IDS = 4
) (
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_awvalid,
    output logic                o_awready,
    input  logic [    ID_W-1:0] i_awid,
    input  logic [        63:0] i_awaddr,
    input  logic [         7:0] i_awlen,
    input  logic [         2:0] i_awsize,
    input  logic [         1:0] i_awburst,
    input  logic [         3:0] i_awcache,
    input  logic [         2:0] i_awprot,
    input  logic                i_awlock,
    input  logic                i_wvalid,
    output logic                o_wready,
    input  logic [  DATA_W-1:0] i_wdata,
    input  logic [DATA_W/8-1:0] i_wstrb,
    input  logic                i_wlast,
    output logic                o_bvalid,
    input  logic                i_bready,
    output logic [    ID_W-1:0] o_bid,
    output logic [         1:0] o_bresp,
    input  logic                i_arvalid,
    output logic                o_arready,
    input  logic [    ID_W-1:0] i_arid,
    input  logic [        63:0] i_araddr,
    input  logic [         7:0] i_arlen,
    input  logic [         2:0] i_arsize,
    input  logic [         1:0] i_arburst,
    input  logic [         3:0] i_arcache,
    input  logic [         2:0] i_arprot,
    input  logic                i_arlock,
    output logic                o_rvalid,
    input  logic                i_rready,
    output logic [    ID_W-1:0] o_rid,
    output logic [  DATA_W-1:0] o_rdata,
    output logic [         1:0] o_rresp,
    output logic                o_rlast
);

  localparam int unsigned BYTES = DATA_W / 8;
  localparam int unsigned BEAT_LOG2 = $clog2(BYTES);

  typedef struct {
    logic [ID_W-1:0] id;
    longint unsigned addr;
    int unsigned     len;
    int unsigned     beat;
    longint unsigned ready_at;
  } burst_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    longint unsigned ready_at;
  } resp_t;

  typedef struct {
    longint unsigned addr;
    logic [1:0]      resp;
  } err_region_t;

  typedef struct {
    longint unsigned   addr;
    logic [DATA_W-1:0] data;
    logic [BYTES-1:0]  strb;
  } wlog_t;

  typedef struct {
    logic [DATA_W-1:0] data;
    logic [BYTES-1:0]  strb;
    logic              last;
  } wbeat_t;

  // knobs, set by the bench
  int unsigned                  ar_ready_pct = 70;
  int unsigned                  aw_ready_pct = 70;
  int unsigned                  w_ready_pct = 70;
  int unsigned                  r_gap_pct = 20;
  int unsigned                  b_gap_pct = 20;
  int unsigned                  lat_min = 20;
  int unsigned                  lat_max = 80;
  bit                           ready_waits_valid = 1'b0;
  bit                           reorder = 1'b1;
  bit                           exokay = 1'b1;
  bit                           log_writes = 1'b0;
  int unsigned                  errors = 0;
  bit                           trace = 1'b0;
  longint unsigned              reads = 0;
  longint unsigned              writes = 0;
  longint unsigned              ar_waits = 0;
  longint unsigned              aw_waits = 0;
  longint unsigned              w_waits = 0;

  logic            [DATA_W-1:0] mem               [longint unsigned];
  err_region_t                  err_pages         [      $];
  logic            [       1:0] err_beats         [longint unsigned];
  wlog_t                        wlog              [      $];

  burst_t                       rq                [NUM_IDS]          [$];
  burst_t                       awq               [      $];
  wbeat_t                       wq                [      $];
  resp_t                        bq                [NUM_IDS]          [$];
  longint unsigned              now;
  logic            [       1:0] b_err = 2'b00;

  // memory content of a beat never written
  function automatic logic [DATA_W-1:0] pattern(longint unsigned beat_addr);
    logic [DATA_W-1:0] value;
    longint unsigned x;
    x = beat_addr * 64'h9E37_79B9_7F4A_7C15 + 64'h1234_5678;
    for (int i = 0; i < DATA_W / 64; i++) begin
      x = x ^ (x >> 29);
      x = x * 64'hBF58_476D_1CE4_E5B9;
      x = x ^ (x >> 32);
      value[i*64+:64] = x;
    end
    return value;
  endfunction

  function automatic logic [DATA_W-1:0] read_beat(longint unsigned byte_addr);
    longint unsigned b;
    b = byte_addr >> BEAT_LOG2;
    if (mem.exists(b)) begin
      return mem[b];
    end
    return pattern(b);
  endfunction

  function automatic void write_beat(longint unsigned byte_addr, logic [DATA_W-1:0] data,
                                     logic [BYTES-1:0] strb);
    longint unsigned b;
    logic [DATA_W-1:0] value;
    b = byte_addr >> BEAT_LOG2;
    value = read_beat(byte_addr);
    for (int i = 0; i < BYTES; i++) begin
      if (strb[i]) begin
        value[i*8+:8] = data[i*8+:8];
      end
    end
    mem[b] = value;
  endfunction

  function automatic void write_byte(longint unsigned byte_addr, logic [7:0] value);
    logic [DATA_W-1:0] data;
    logic [BYTES-1:0] strb;
    int lane;
    lane = int'(byte_addr & longint'(BYTES - 1));
    data = '0;
    data[lane*8+:8] = value;
    strb = '0;
    strb[lane] = 1'b1;
    write_beat(byte_addr, data, strb);
  endfunction

  function automatic logic [7:0] read_byte(longint unsigned byte_addr);
    logic [DATA_W-1:0] data;
    int lane;
    lane = int'(byte_addr & longint'(BYTES - 1));
    data = read_beat(byte_addr);
    return data[lane*8+:8];
  endfunction

  // error pages are whole 4 KiB pages, so a legal burst is all in or all out
  function automatic void add_err_page(longint unsigned byte_addr, logic [1:0] resp);
    err_region_t r;
    r.addr = byte_addr >> 12;
    r.resp = resp;
    err_pages.push_back(r);
  endfunction

  // a single beat in error, for errors inside a page
  function automatic void add_err_beat(longint unsigned byte_addr, logic [1:0] resp);
    err_beats[byte_addr>>BEAT_LOG2] = resp;
  endfunction

  function automatic void clear_err_pages();
    err_pages.delete();
    err_beats.delete();
  endfunction

  function automatic logic [1:0] page_resp(longint unsigned byte_addr);
    if (err_beats.exists(byte_addr >> BEAT_LOG2)) return err_beats[byte_addr>>BEAT_LOG2];
    foreach (err_pages[i]) begin
      if (err_pages[i].addr == (byte_addr >> 12)) begin
        return err_pages[i].resp;
      end
    end
    return 2'b00;
  endfunction

  function automatic bit chance(int unsigned pct);
    return ($urandom_range(99) < pct);
  endfunction

  function automatic longint unsigned latency();
    return longint'($urandom_range(lat_max, lat_min));
  endfunction

  function automatic void fail(string msg);
    errors++;
    $display("%0t axi model: %s", $time, msg);
  endfunction

  function automatic void check_attr(string ch, logic [ID_W-1:0] id, longint unsigned addr,
                                     logic [7:0] len, logic [2:0] size, logic [1:0] burst,
                                     logic [3:0] cache, logic [2:0] prot, logic lock);
    if (32'(id) >= NUM_IDS) fail($sformatf("%s id %0d out of range", ch, id));
    if (size != 3'(BEAT_LOG2)) fail($sformatf("%s size %0d", ch, size));
    if (burst != 2'b01) fail($sformatf("%s burst type %0d", ch, burst));
    if (cache != 4'b0011) fail($sformatf("%s cache %b", ch, cache));
    if (prot != 3'b000) fail($sformatf("%s prot %b", ch, prot));
    if (lock != 1'b0) fail($sformatf("%s lock", ch));
    if (len > 8'd15) fail($sformatf("%s len %0d above 16 beats", ch, len));
    if ((addr & longint'(BYTES - 1)) != 0) fail($sformatf("%s addr %h unaligned", ch, addr));
    if (((addr & 64'hFFF) + ((longint'(len) + 1) << BEAT_LOG2)) > 64'h1000) begin
      fail($sformatf("%s addr %h len %0d crosses 4 KiB", ch, addr, len));
    end
  endfunction

  // stability of the manager's channels
  logic                  arvalid_d;
  logic                  awvalid_d;
  logic                  wvalid_d;
  logic                  arready_d;
  logic                  awready_d;
  logic                  wready_d;
  logic [ ID_W+64+8-1:0] ar_d;
  logic [ ID_W+64+8-1:0] aw_d;
  logic [DATA_W+BYTES:0] w_d;
  bit                    waits_d = 1'b0;

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      // with ready_waits_valid, no ready may be high after a cycle without its valid
      if (waits_d && o_arready && !arvalid_d) fail("arready high after a cycle without arvalid");
      if (waits_d && o_awready && !awvalid_d) fail("awready high after a cycle without awvalid");
      if (waits_d && o_wready && !wvalid_d) fail("wready high after a cycle without wvalid");
      if (arvalid_d && !arready_d && (!i_arvalid || ar_d != {i_arid, i_araddr, i_arlen})) begin
        fail("ar changed before ready");
      end
      if (awvalid_d && !awready_d && (!i_awvalid || aw_d != {i_awid, i_awaddr, i_awlen})) begin
        fail("aw changed before ready");
      end
      if (wvalid_d && !wready_d && (!i_wvalid || w_d != {i_wdata, i_wstrb, i_wlast})) begin
        fail("w changed before ready");
      end
    end
    arvalid_d <= i_rst_n && i_arvalid;
    awvalid_d <= i_rst_n && i_awvalid;
    wvalid_d  <= i_rst_n && i_wvalid;
    arready_d <= o_arready;
    awready_d <= o_awready;
    wready_d  <= o_wready;
    ar_d      <= {i_arid, i_araddr, i_arlen};
    aw_d      <= {i_awid, i_awaddr, i_awlen};
    w_d       <= {i_wdata, i_wstrb, i_wlast};
    waits_d   <= ready_waits_valid;
  end

  // channels
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int i = 0; i < NUM_IDS; i++) begin
        rq[i].delete();
        bq[i].delete();
      end
      awq.delete();
      wq.delete();
      b_err = 2'b00;
      o_rvalid  <= 1'b0;
      o_bvalid  <= 1'b0;
      o_arready <= 1'b0;
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      now = 0;
    end else begin
      now++;

      // address and data acceptance
      if (i_arvalid && o_arready) begin
        burst_t b;
        check_attr("ar", i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arcache, i_arprot,
                   i_arlock);
        b.id = i_arid;
        b.addr = i_araddr;
        b.len = int'(i_arlen) + 1;
        b.beat = 0;
        b.ready_at = now + latency();
        if (32'(i_arid) < NUM_IDS) rq[i_arid].push_back(b);
        reads++;
      end
      if (i_awvalid && o_awready) begin
        burst_t b;
        check_attr("aw", i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awcache, i_awprot,
                   i_awlock);
        b.id = i_awid;
        b.addr = i_awaddr;
        b.len = int'(i_awlen) + 1;
        b.beat = 0;
        b.ready_at = 0;
        awq.push_back(b);
        writes++;
      end
      if (i_wvalid && o_wready) begin
        wbeat_t w;
        w.data = i_wdata;
        w.strb = i_wstrb;
        w.last = i_wlast;
        wq.push_back(w);
      end

      // match write data with addresses in order
      while (awq.size() > 0 && wq.size() > 0) begin
        burst_t b;
        wbeat_t w;
        longint unsigned a;
        b = awq[0];
        w = wq.pop_front();
        a = b.addr + (longint'(b.beat) << BEAT_LOG2);
        if (w.last != (b.beat == b.len - 1)) begin
          fail($sformatf("wlast %0d on beat %0d of %0d", w.last, b.beat, b.len));
        end
        if (page_resp(a) != 2'b00) begin
          b_err = page_resp(a);
        end else begin
          write_beat(a, w.data, w.strb);
          if (log_writes) begin
            wlog_t l;
            l.addr = a;
            l.data = w.data;
            l.strb = w.strb;
            wlog.push_back(l);
          end
        end
        b.beat++;
        awq[0] = b;
        if (b.beat == b.len) begin
          resp_t r;
          void'(awq.pop_front());
          r.id   = b.id;
          r.resp = b_err;
          b_err  = 2'b00;
          if (r.resp == 2'b00 && exokay && chance(10)) r.resp = 2'b01;
          r.ready_at = now + latency();
          if (trace) $display("%0t model: burst done id %0d addr %h", $time, b.id, b.addr);
          if (32'(b.id) < NUM_IDS) bq[b.id].push_back(r);
        end
      end

      // read data: any id whose head burst is due, one beat at a time
      if (!o_rvalid || i_rready) begin
        int pick;
        int cand[$];
        longint unsigned oldest;
        pick = -1;
        cand.delete();
        for (int i = 0; i < NUM_IDS; i++) begin
          if (rq[i].size() > 0 && rq[i][0].ready_at <= now) cand.push_back(i);
        end
        if (cand.size() > 0 && !chance(r_gap_pct)) begin
          if (reorder) begin
            pick = cand[$urandom_range(cand.size()-1)];
          end else begin
            oldest = '1;
            foreach (cand[k]) begin
              if (rq[cand[k]][0].ready_at < oldest) begin
                oldest = rq[cand[k]][0].ready_at;
                pick   = cand[k];
              end
            end
          end
        end
        if (pick >= 0) begin
          burst_t b;
          longint unsigned a;
          logic [1:0] resp;
          b = rq[pick][0];
          a = b.addr + (longint'(b.beat) << BEAT_LOG2);
          resp = page_resp(a);
          if (resp == 2'b00 && exokay && chance(5)) resp = 2'b01;
          o_rvalid <= 1'b1;
          o_rid    <= ID_W'(pick);
          o_rdata  <= read_beat(a);
          o_rresp  <= resp;
          o_rlast  <= (b.beat == b.len - 1);
          b.beat++;
          if (b.beat == b.len) begin
            void'(rq[pick].pop_front());
          end else begin
            rq[pick][0] = b;
          end
        end else begin
          o_rvalid <= 1'b0;
        end
      end

      // write responses
      if (!o_bvalid || i_bready) begin
        int pick;
        int cand [$];
        pick = -1;
        cand.delete();
        for (int i = 0; i < NUM_IDS; i++) begin
          if (bq[i].size() > 0 && bq[i][0].ready_at <= now) cand.push_back(i);
        end
        if (cand.size() > 0 && !chance(b_gap_pct)) begin
          pick = reorder ? cand[$urandom_range(cand.size()-1)] : cand[0];
        end
        if (pick >= 0) begin
          resp_t r;
          r = bq[pick].pop_front();
          o_bvalid <= 1'b1;
          o_bid    <= ID_W'(pick);
          o_bresp  <= r.resp;
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      // ready from a random draw, or with ready_waits_valid only in the cycle after its valid
      // was seen, as a subordinate may do
      if (ready_waits_valid) begin
        logic ar_next;
        logic aw_next;
        logic w_next;
        ar_next = i_arvalid && chance(ar_ready_pct);
        aw_next = i_awvalid && chance(aw_ready_pct);
        w_next  = i_wvalid && chance(w_ready_pct);

        // a valid held through a low ready that then rose
        if (i_arvalid && !o_arready && ar_next) ar_waits++;
        if (i_awvalid && !o_awready && aw_next) aw_waits++;
        if (i_wvalid && !o_wready && w_next) w_waits++;
        o_arready <= ar_next;
        o_awready <= aw_next;
        o_wready  <= w_next;
      end else begin
        o_arready <= chance(ar_ready_pct);
        o_awready <= chance(aw_ready_pct);
        o_wready  <= chance(w_ready_pct);
      end
    end
  end

  function automatic bit idle();
    int n;
    n = awq.size() + wq.size();
    for (int i = 0; i < NUM_IDS; i++) n += rq[i].size() + bq[i].size();
    return (n == 0) && !o_rvalid && !o_bvalid;
  endfunction

endmodule
