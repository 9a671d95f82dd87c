module tb_cel_job_mgr;
  import cel_pkg::*;

  localparam longint unsigned HSQ_BASE = 64'h0000_0001_0000_0000;
  localparam longint unsigned GSQ_BASE = 64'h0000_0001_0001_0000;
  localparam longint unsigned CQ_BASE = 64'h0000_0001_0002_0000;
  localparam longint unsigned DATA_BASE = 64'h0000_0004_0000_0000;
  localparam longint unsigned META_BASE = 64'h0000_0005_0000_0000;
  localparam longint unsigned SOFT_BASE = 64'h0000_0006_0000_0000;
  localparam longint NEVER = 64'h7FFF_FFFF_FFFF_FFFF;

  // stand-in behaviour of a job
  localparam int MODE_NORMAL = 0;
  localparam int MODE_HANG = 1;
  localparam int MODE_LONG = 2;

  typedef struct {
    int          tag;
    bit          gc;
    cel_desc_t   d;
    cel_status_e verdict;
    int          mode;
    cel_status_e unit_status;
    longint      submit_at;
    bit          handed;
    int          slot;
    bit          unit_done;
    bit          unit_dropped;
    cel_status_e unit_done_status;
    cel_result_t rd_result;
    bit          drop_seen;
    bit          completed;
    longint      cpl_at;
    cel_status_e cpl_status;
    bit          abortable;
    longint      accept_at;
    longint      drop_at;
    longint      hand_at;
    longint      abort_at;
    longint      kill_at;
    longint      kill_by;
    int          phase_id;
    int          ecc_fault;
  } job_t;

  typedef struct {
    int     tag;
    int     slot;
    longint start_at;
    longint done_at;
    bit     started;
    bit     dropped;
  } unit_job_t;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  always #1 i_clk = ~i_clk;

  // configuration, one writer per variable
  logic            [          63:0] host_base_q = '0;
  logic            [          63:0] gc_base_q = '0;
  logic            [          63:0] cq_base_q = '0;
  logic            [           3:0] host_size_q = 4'd2;
  logic            [           3:0] gc_size_q = 4'd2;
  logic            [           3:0] cq_size_q = 4'd2;
  logic            [          15:0] host_tail_q = '0;
  logic            [          15:0] gc_tail_q = '0;
  logic            [          15:0] cq_head_q = '0;
  logic                             host_en_q = 1'b0;
  logic                             gc_en_q = 1'b0;
  logic                             cq_en_q = 1'b0;
  logic            [           7:0] guard_q = 8'd8;
  logic            [          15:0] prescale_q = 16'h1000;
  logic            [          15:0] t_host_q = '0;
  logic            [          15:0] t_gc_q = '0;
  cel_abort_cmd_t                   abort_q = '0;
  logic            [ NUM_CODES-1:0] code_en_q = '0;
  cel_code_dims_t                   dims_q                 [NUM_CODES];

  cel_job_cfg_t                     cfg;
  cel_job_status_t                  status;
  logic            [           3:0] irq_events;
  logic                             inuse_inc;
  logic            [    CODE_W-1:0] inuse_inc_code;
  logic                             inuse_dec;
  logic            [    CODE_W-1:0] inuse_dec_code;

  // clients between the job manager and the AXI manager
  logic                             rd_req_valid;
  logic                             rd_req_ready;
  cel_axi_req_t                     rd_req;
  logic                             rd_valid;
  logic            [AXI_DATA_W-1:0] rd_data;
  logic                             rd_last;
  logic                             rd_err;
  logic                             wr_req_valid;
  logic                             wr_req_ready;
  cel_axi_req_t                     wr_req;
  logic                             wr_dvalid;
  logic                             wr_dready;
  logic            [AXI_DATA_W-1:0] wr_data;
  logic            [AXI_STRB_W-1:0] wr_strb;
  logic                             wr_dlast;
  logic                             wr_resp_valid;
  logic                             wr_resp_ready;
  logic                             wr_resp_err;
  logic                             axi_busy;

  // units
  logic                             enc_job_valid;
  logic                             enc_job_ready = 1'b0;
  cel_enc_job_t                     enc_job;
  logic                             enc_drop;
  logic            [    SLOT_W-1:0] enc_drop_slot;
  logic                             enc_done_valid = 1'b0;
  logic                             enc_done_ready;
  cel_enc_done_t                    enc_done = '0;
  logic                             rd_job_valid;
  logic                             rd_job_ready = 1'b0;
  cel_read_job_t                    rd_job;
  logic                             rd_drop;
  logic            [    SLOT_W-1:0] rd_drop_slot;
  logic                             rd_result_valid = 1'b0;
  logic                             rd_result_ready;
  cel_result_t                      rd_result = '0;

  // AXI
  logic awvalid, awready, awlock, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, arlock, rvalid, rready, rlast;
  logic [AXI_ID_W-1:0] awid, bid, arid, rid;
  logic [AXI_ADDR_W-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic [AXI_DATA_W-1:0] wdata, rdata;
  logic [AXI_STRB_W-1:0] wstrb;

  always_comb begin
    cfg = '0;
    cfg.host.base = host_base_q;
    cfg.host.size_log2 = host_size_q;
    cfg.host.tail = host_tail_q;
    cfg.host.enable = host_en_q;
    cfg.gc.base = gc_base_q;
    cfg.gc.size_log2 = gc_size_q;
    cfg.gc.tail = gc_tail_q;
    cfg.gc.enable = gc_en_q;
    cfg.cpl.base = cq_base_q;
    cfg.cpl.size_log2 = cq_size_q;
    cfg.cpl.head = cq_head_q;
    cfg.cpl.enable = cq_en_q;
    cfg.gc_guard = guard_q;
    cfg.timeout_prescale = prescale_q;
    cfg.timeout_host = t_host_q;
    cfg.timeout_gc = t_gc_q;
  end

  logic ecc_corrected;
  logic ecc_uncorrectable;
  logic end_valid;
  logic [SLOT_W-1:0] end_slot;
  cel_status_e end_status;
  logic [7:0] end_rung;
  logic end_write;
  logic [15:0] end_tag;
  logic post_valid;
  logic [SLOT_W-1:0] post_slot;
  logic alloc_valid;
  logic [SLOT_W-1:0] alloc_slot;
  logic [JOB_SLOTS-1:0] slot_draining = '0;

  cel_job_mgr dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_cfg              (cfg),
      .o_status           (status),
      .i_abort            (abort_q),
      .o_irq_events       (irq_events),
      .i_code_enabled     (code_en_q),
      .i_code_dims        (dims_q),
      .o_inuse_inc        (inuse_inc),
      .o_inuse_inc_code   (inuse_inc_code),
      .o_inuse_dec        (inuse_dec),
      .o_inuse_dec_code   (inuse_dec_code),
      .o_rd_req_valid     (rd_req_valid),
      .i_rd_req_ready     (rd_req_ready),
      .o_rd_req           (rd_req),
      .i_rd_valid         (rd_valid),
      .i_rd_data          (rd_data),
      .i_rd_last          (rd_last),
      .i_rd_err           (rd_err),
      .o_wr_req_valid     (wr_req_valid),
      .i_wr_req_ready     (wr_req_ready),
      .o_wr_req           (wr_req),
      .o_wr_dvalid        (wr_dvalid),
      .i_wr_dready        (wr_dready),
      .o_wr_data          (wr_data),
      .o_wr_strb          (wr_strb),
      .o_wr_dlast         (wr_dlast),
      .i_wr_resp_valid    (wr_resp_valid),
      .o_wr_resp_ready    (wr_resp_ready),
      .i_wr_resp_err      (wr_resp_err),
      .o_enc_job_valid    (enc_job_valid),
      .i_enc_job_ready    (enc_job_ready),
      .o_enc_job          (enc_job),
      .o_enc_drop         (enc_drop),
      .o_enc_drop_slot    (enc_drop_slot),
      .i_enc_done_valid   (enc_done_valid),
      .o_enc_done_ready   (enc_done_ready),
      .i_enc_done         (enc_done),
      .o_rd_job_valid     (rd_job_valid),
      .i_rd_job_ready     (rd_job_ready),
      .o_rd_job           (rd_job),
      .o_rd_drop          (rd_drop),
      .o_rd_drop_slot     (rd_drop_slot),
      .i_rd_result_valid  (rd_result_valid),
      .o_rd_result_ready  (rd_result_ready),
      .i_rd_result        (rd_result),
      .o_ecc_corrected    (ecc_corrected),
      .o_ecc_uncorrectable(ecc_uncorrectable),
      .o_end_valid        (end_valid),
      .o_end_slot         (end_slot),
      .o_end_status       (end_status),
      .o_end_rung         (end_rung),
      .o_end_write        (end_write),
      .i_log_slot         (end_slot),
      .o_log_tag          (end_tag),
      .o_post_valid       (post_valid),
      .o_post_slot        (post_slot),
      .o_alloc_valid      (alloc_valid),
      .o_alloc_slot       (alloc_slot),
      .i_slot_draining    (slot_draining)
  );

  // The error log's hold of freed slots, with a fixed length here. Every allocation is checked
  // against the hold as it stood in the cycle of the acceptance, one cycle before o_alloc_valid.
  localparam int unsigned DRAIN_CYCLES = 90;
  int drain_left[JOB_SLOTS];
  logic [JOB_SLOTS-1:0] draining_before = '0;
  int drain_posts = 0;
  int drained_allocs = 0;

  always @(posedge i_clk) begin
    draining_before <= slot_draining;
    if (!i_rst_n) begin
      slot_draining <= '0;
      foreach (drain_left[s]) drain_left[s] = 0;
    end else begin
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (drain_left[s] > 0) begin
          drain_left[s]--;
          if (drain_left[s] == 0) slot_draining[s] <= 1'b0;
        end
      end
      if (post_valid) begin
        if (slot_draining[post_slot]) fail($sformatf("slot %0d posted while held", post_slot));
        drain_left[post_slot] = DRAIN_CYCLES;
        slot_draining[post_slot] <= 1'b1;
        drain_posts++;
      end
      if (alloc_valid) begin
        if (draining_before[alloc_slot]) fail($sformatf("slot %0d allocated while held", alloc_slot));
        drained_allocs++;
      end
    end
  end

  cel_axi_mgr #(
      .NUM_RD(1),
      .NUM_WR(1)
  ) u_axi (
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
      .o_busy         (axi_busy),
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
      .NUM_IDS(2)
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

  // bookkeeping

  int unsigned errors = 0;
  longint now = 0;
  bit trace;
  job_t jobs[int];
  int next_tag = 1;
  int submitted = 0;
  int consumed = 0;
  string phase = "reset";
  int inuse[NUM_CODES];
  int inuse_incs = 0;
  int irq_posted = 0;
  int irq_fatal[4];
  int late_drops = 0;
  int unit_drops = 0;
  // cycles from an abort command to the drop of a held job with no other drop pending
  localparam int DROP_LATENCY = 5;
  int drops_checked = 0;
  cel_status_e kill_status = ST_ABORTED;
  int enc_order[$];
  int expect_accept_tag = -1;
  bit hold_results = 1'b0;
  int phase_id = 0;

  always @(posedge i_clk) now <= now + 1;

  function automatic void fail(string msg);
    errors++;
    if (errors < 100) $display("%0t FAIL [%s] %s", now, phase, msg);
  endfunction

  // descriptor checks of the specification
  function automatic cel_status_e expect_verdict(cel_desc_t d);
    int unsigned kb;
    int unsigned need;
    if (!(d.opcode inside {8'd1, 8'd2})) return ST_BAD_DESCRIPTOR;
    if (d.code_id >= NUM_CODES) return ST_BAD_DESCRIPTOR;
    if (d.channel >= NUM_CHANNELS) return ST_BAD_DESCRIPTOR;
    if (d.die >= DIES_PER_CHANNEL) return ST_BAD_DESCRIPTOR;
    if (d.meta_len > 64 || (d.meta_len % 8) != 0) return ST_BAD_DESCRIPTOR;
    if ((d.data_addr % 32) != 0) return ST_BAD_DESCRIPTOR;
    if (d.meta_len != 0 && (d.meta_addr % 32) != 0) return ST_BAD_DESCRIPTOR;
    if (d.opcode == 8'd2 && (d.soft_addr % 32) != 0) return ST_BAD_DESCRIPTOR;
    if (!code_en_q[d.code_id]) return ST_BAD_CODE;
    kb   = int'(dims_q[d.code_id].nb) - int'(dims_q[d.code_id].mb);
    need = 8 * (FRAME_DATA_BYTES + int'(d.meta_len) / FRAMES_PER_SECTOR + 4);
    if (need > kb * Z) return ST_BAD_DESCRIPTOR;
    return ST_OK;
  endfunction

  function automatic cel_desc_t write_desc(int tag, int code, int chan);
    cel_desc_t d;
    d = '0;
    d.opcode = 8'd1;
    d.code_id = 8'(code);
    d.channel = 8'(chan);
    d.die = 8'($urandom_range(7));
    d.tag = 16'(tag);
    d.meta_len = 8'(8 * $urandom_range(8));
    d.page = cel_page_t'($urandom());
    d.page.frame = 1'b0;
    d.data_addr = DATA_BASE + (longint'(tag) << 12);
    d.meta_addr = META_BASE + (longint'(tag) << 7);
    d.soft_addr = SOFT_BASE + (longint'(tag) << 12);
    return d;
  endfunction

  function automatic cel_desc_t read_desc(int tag, int code, int chan);
    cel_desc_t d;
    d = write_desc(tag, code, chan);
    d.opcode = 8'd2;
    return d;
  endfunction

  function automatic int tag_of_addr(logic [63:0] addr);
    return int'((addr - DATA_BASE) >> 12);
  endfunction

  // firmware: submission

  function automatic int ring_size(bit gc);
    return 1 << (gc ? gc_size_q : host_size_q);
  endfunction

  task automatic submit(bit gc, cel_desc_t d, int mode = MODE_NORMAL,
                        cel_status_e unit_status = ST_OK);
    job_t j;
    int size;
    int tail;
    longint unsigned base;
    logic [DESC_W-1:0] bits;
    size = ring_size(gc);
    tail = gc ? int'(gc_tail_q) : int'(host_tail_q);
    base = gc ? gc_base_q : host_base_q;
    while (((tail + 1) % size) == (gc ? int'(status.gc_head) : int'(status.host_head))) begin
      @(posedge i_clk);
    end
    bits = d;
    for (int i = 0; i < DESC_BYTES; i++) begin
      mem.write_byte(base + longint'(tail) * DESC_BYTES + longint'(i), bits[i*8+:8]);
    end
    j.handed = 1'b0;
    j.unit_done = 1'b0;
    j.unit_dropped = 1'b0;
    j.unit_done_status = ST_OK;
    j.rd_result = '0;
    j.drop_seen = 1'b0;
    j.completed = 1'b0;
    j.cpl_at = 0;
    j.cpl_status = ST_OK;
    j.abortable = 1'b0;
    j.accept_at = -1;
    j.hand_at = -1;
    j.abort_at = -1;
    j.kill_at = -1;
    j.kill_by = -1;
    j.phase_id = phase_id;
    j.ecc_fault = 0;
    j.drop_at = -1;
    j.tag = int'(d.tag);
    j.gc = gc;
    j.d = d;
    j.verdict = expect_verdict(d);
    j.mode = mode;
    j.unit_status = unit_status;
    j.submit_at = now;
    j.slot = -1;
    if (jobs.exists(j.tag) && !jobs[j.tag].completed) fail($sformatf("tag %0d reused", j.tag));
    jobs[j.tag] = j;
    submitted++;
    if (gc) gc_tail_q <= 16'((tail + 1) % size);
    else host_tail_q <= 16'((tail + 1) % size);
    @(posedge i_clk);
  endtask

  function automatic int new_tag();
    int t;
    t = next_tag;
    next_tag++;
    if (next_tag > 60000) next_tag = 1;
    return t;
  endfunction

  // firmware: completion ring consumer, by phase bit

  longint cq_consumed_lin = 0;
  int cq_consume_pct = 100;
  int cq_head_delay = 0;
  bit cq_pause = 1'b0;
  logic [CPL_W-1:0] cq_shadow[int];

  function automatic int cq_size();
    return 1 << cq_size_q;
  endfunction

  function automatic logic [CPL_W-1:0] read_entry(int pos);
    logic [CPL_W-1:0] e;
    for (int i = 0; i < CPL_BYTES; i++) begin
      e[i*8+:8] = mem.read_byte(cq_base_q + longint'(pos) * CPL_BYTES + longint'(i));
    end
    return e;
  endfunction

  task automatic check_completion(cel_cpl_t c);
    job_t j;
    int   tag;
    tag = int'(c.tag);
    if (!jobs.exists(tag)) begin
      fail($sformatf("completion for unknown tag %0d", tag));
      return;
    end
    j = jobs[tag];
    if (j.completed) begin
      fail($sformatf("tag %0d completed twice", tag));
      return;
    end
    if (trace) begin
      $display("%0t cpl tag %0d status %0d handed %0d unit_done %0d dropped %0d mode %0d", now,
               tag, c.status, j.handed, j.unit_done, j.unit_dropped, j.mode);
    end
    j.completed = 1'b1;
    j.cpl_at = now;
    j.cpl_status = cel_status_e'(c.status);
    if (c.gc != j.gc) fail($sformatf("tag %0d: gc flag %0d", tag, c.gc));
    if (c.reserved != '0 || c.flags_reserved != '0) fail($sformatf("tag %0d: reserved bits", tag));
    if (j.ecc_fault == 2) begin
      if (c.status != ST_ECC_ERROR) begin
        fail($sformatf("tag %0d: status %0d after a table double error", tag, c.status));
      end
      if (j.handed && !j.unit_dropped) fail($sformatf("tag %0d: ran after a table error", tag));
    end else if (j.verdict != ST_OK) begin
      if (c.status != j.verdict) begin
        fail($sformatf("tag %0d: status %0d expected verdict %0d", tag, c.status, j.verdict));
      end
      if (j.handed) fail($sformatf("tag %0d: refused descriptor reached a unit", tag));
    end else if (j.handed && j.unit_done && !j.unit_dropped) begin
      if (c.status != j.unit_done_status) begin
        fail($sformatf("tag %0d: status %0d, unit reported %0d", tag, c.status, j.unit_done_status
             ));
      end
    end else if (j.handed && !j.unit_done) begin
      fail($sformatf("tag %0d: completed while held by a unit", tag));
    end else begin
      // never handed over, or dropped by the unit
      if (c.status != kill_status) begin
        fail($sformatf("tag %0d: status %0d expected %0d (killed)", tag, c.status, kill_status));
      end
      if (!j.abortable) begin
        fail($sformatf("tag %0d: killed without an abort or timeout", tag));
      end
    end
    // one end event for every failed end that the job manager decides, none for a read result
    // that keeps the sequencer's status
    begin
      bit expect_end;
      int seen;
      expect_end = c.status inside {ST_BUS_ERROR, ST_TIMEOUT, ST_ABORTED, ST_ECC_ERROR} &&
          j.verdict == ST_OK && !(j.d.opcode == 8'd2 && j.handed && j.unit_done && !j.unit_dropped);
      seen = ends_of_tag.exists(tag) ? ends_of_tag[tag] : 0;
      end_checks++;
      if (seen != int'(expect_end)) begin
        fail($sformatf("tag %0d: %0d end events for status %0d, expected %0d (opcode %0d)", tag,
                       seen, c.status, expect_end, j.d.opcode));
      end else if (expect_end) begin
        if (end_status_of_tag[tag] != cel_status_e'(c.status)) begin
          fail($sformatf("tag %0d: end event status %0d, completion %0d", tag,
                         end_status_of_tag[tag], c.status));
        end
        if (end_rung_of_tag[tag] != int'(c.rung)) begin
          fail($sformatf("tag %0d: end event rung %0d, completion %0d", tag,
                         end_rung_of_tag[tag], c.rung));
        end
        if (end_write_of_tag[tag] != (j.d.opcode == 8'd1)) begin
          fail($sformatf("tag %0d: end event job type %0d for opcode %0d (handed %0d)", tag,
                         end_write_of_tag[tag], j.d.opcode, j.handed));
        end
      end
      ends_of_tag.delete(tag);
    end
    if (j.d.opcode == 8'd2 && j.handed && j.unit_done && !j.unit_dropped) begin
      logic [16:0] sum;
      sum = 17'(j.rd_result.corrected_0to1) + 17'(j.rd_result.corrected_1to0);
      if (c.rung != j.rd_result.rung || c.iterations != j.rd_result.iterations ||
          c.corrected_0to1 != j.rd_result.corrected_0to1 ||
          c.corrected_1to0 != j.rd_result.corrected_1to0 ||
          c.corrected_total != (sum[16] ? 16'hFFFF : sum[15:0]) ||
          c.poison != j.rd_result.poison || c.miscorrection != j.rd_result.miscorrection ||
          c.refresh_hint != j.rd_result.refresh_hint) begin
        fail($sformatf("tag %0d: read result fields differ", tag));
      end
    end else if (c.rung != 0 || c.iterations != 0 || c.corrected_total != 0 ||
                 c.corrected_0to1 != 0 || c.corrected_1to0 != 0 || c.poison || c.miscorrection ||
                 c.refresh_hint) begin
      fail($sformatf("tag %0d: nonzero result fields", tag));
    end
    jobs[tag] = j;
    consumed++;
  endtask

  // reads the entry at the firmware head if its phase is current, and the caller writes the
  // head register
  task automatic consume_one(output bit got);
    int pos;
    logic [CPL_W-1:0] e;
    cel_cpl_t c;
    bit want;
    pos = int'(cq_consumed_lin % longint'(cq_size()));
    want = ((cq_consumed_lin / longint'(cq_size())) % 2) == 0;
    e = read_entry(pos);
    c = e;
    got = (c.phase == want);
    if (got) begin
      check_completion(c);
      cq_shadow[pos] = e;
      cq_consumed_lin++;
    end
  endtask

  initial begin
    forever begin
      @(posedge i_clk);
      if (i_rst_n && cq_en_q && !cq_pause && ($urandom_range(99) < cq_consume_pct)) begin
        bit got;
        consume_one(got);
        if (got) begin
          repeat (cq_head_delay) @(posedge i_clk);
          cq_head_q <= 16'(cq_consumed_lin % longint'(cq_size()));
        end
      end
    end
  end

  // Every write into the completion ring is placed by its phase bit on the unwrapped index
  // line. A new entry never lands on an entry firmware has not read, and never fills the last
  // free place; a replayed entry matches what firmware read there.
  int cq_writes = 0;
  int cq_writes_ring = 0;
  always @(posedge i_clk) begin
    while (mem.wlog.size() > 0) begin
      longint unsigned a;
      logic [AXI_DATA_W-1:0] data;
      logic [AXI_STRB_W-1:0] strb;
      a = mem.wlog[0].addr;
      data = mem.wlog[0].data;
      strb = mem.wlog[0].strb;
      void'(mem.wlog.pop_front());
      for (int lane = 0; lane < AXI_STRB_W / CPL_BYTES; lane++) begin
        if (strb[lane*CPL_BYTES+:CPL_BYTES] != '0) begin
          longint unsigned ea;
          int pos;
          cel_cpl_t c;
          longint lin;
          longint lap;
          ea = a + longint'(lane * CPL_BYTES);
          if (strb[lane*CPL_BYTES+:CPL_BYTES] != '1) fail("partial completion strobe");
          if (ea < cq_base_q || ea >= cq_base_q + longint'(cq_size() * CPL_BYTES)) begin
            fail($sformatf("write outside the completion ring at %h", ea));
          end else begin
            pos = int'((ea - cq_base_q) / CPL_BYTES);
            c   = data[lane*CPL_W+:CPL_W];
            lap = (cq_consumed_lin - longint'(cq_size())) / longint'(cq_size());
            if (cq_consumed_lin < longint'(cq_size())) lap = 0;
            lin = -1;
            for (longint l = lap; l <= lap + 2; l++) begin
              longint cand;
              cand = l * longint'(cq_size()) + longint'(pos);
              if ((((l % 2) == 0) == c.phase) && cand >= cq_consumed_lin - longint'(cq_size()) &&
                  cand < cq_consumed_lin + longint'(cq_size())) begin
                lin = cand;
              end
            end
            cq_writes++;
            if (lin < 0) begin
              fail($sformatf("completion write at %0d with phase %0d fits no lap", pos, c.phase));
            end else if (lin >= cq_consumed_lin) begin
              if (lin - cq_consumed_lin > longint'(cq_size() - 2)) begin
                fail($sformatf("completion written into a full ring at %0d", pos));
              end
            end else if (!cq_shadow.exists(pos) || cq_shadow[pos] != data[lane*CPL_W+:CPL_W]) begin
              fail($sformatf("completion at %0d overwrites a read entry with new data", pos));
            end
          end
        end
      end
    end
  end

  // encoder stand-in

  unit_job_t enc_held[$];
  cel_enc_done_t enc_done_q[$];
  longint enc_done_at[$];
  int enc_ready_pct = 70;
  int enc_done_pct = 70;
  int enc_start_max = 60;
  int enc_run_max = 120;
  int long_run = 3000;

  function automatic int find_held(unit_job_t q[$], int slot);
    foreach (q[i]) if (q[i].slot == slot) return i;
    return -1;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      enc_held.delete();
      enc_done_q.delete();
      enc_done_at.delete();
      enc_job_ready  <= 1'b0;
      enc_done_valid <= 1'b0;
    end else begin
      // job handover
      if (enc_job_valid && enc_job_ready) begin
        int tag;
        unit_job_t u;
        tag = tag_of_addr(enc_job.data_addr);
        if (!jobs.exists(tag)) begin
          fail($sformatf("encoder job for unknown address %h", enc_job.data_addr));
        end else begin
          job_t j;
          j = jobs[tag];
          if (j.handed) fail($sformatf("tag %0d handed twice", tag));
          if (j.verdict != ST_OK || j.d.opcode != 8'd1) begin
            fail($sformatf("tag %0d reached the encoder", tag));
          end
          if (enc_job.code != CODE_W'(j.d.code_id) || enc_job.channel != CHAN_W'(j.d.channel) ||
              enc_job.die != DIE_W'(j.d.die) || enc_job.page != j.d.page ||
              enc_job.meta_len != 7'(j.d.meta_len) || enc_job.meta_addr != j.d.meta_addr) begin
            fail($sformatf("tag %0d: encoder job fields differ", tag));
          end
          if (find_held(enc_held, int'(enc_job.slot)) >= 0) begin
            fail($sformatf("slot %0d handed while the encoder holds it", enc_job.slot));
          end
          // the kill is seen two edges after the command; the job is no longer offered then
          if (j.abort_at >= 0 && now > j.abort_at + 2) begin
            fail($sformatf("tag %0d handed %0d cycles after its abort", tag, now - j.abort_at));
          end
          j.handed = 1'b1;
          j.hand_at = now;
          j.slot = int'(enc_job.slot);
          jobs[tag] = j;
          enc_order.push_back(tag);
          u.tag = tag;
          u.slot = int'(enc_job.slot);
          u.started = 1'b0;
          u.dropped = 1'b0;
          case (j.mode)
            MODE_HANG: begin
              u.start_at = NEVER;
              u.done_at  = NEVER;
            end
            MODE_LONG: begin
              u.start_at = now;
              u.done_at  = now + longint'(long_run);
            end
            default: begin
              u.start_at = now + longint'($urandom_range(enc_start_max));
              u.done_at  = u.start_at + longint'($urandom_range(enc_run_max));
            end
          endcase
          enc_held.push_back(u);
        end
      end

      // drops: ignored once the codeword has started
      if (enc_drop) begin
        int k;
        if (trace) $display("%0t encoder drop slot %0d", now, enc_drop_slot);
        unit_drops++;
        k = find_held(enc_held, int'(enc_drop_slot));
        if (k < 0) begin
          late_drops++;
        end else if (!enc_held[k].started) begin
          enc_held[k].dropped = 1'b1;
          enc_held[k].done_at = now + longint'($urandom_range(20));
        end
        if (k >= 0) begin
          job_t j;
          j = jobs[enc_held[k].tag];
          if (j.drop_seen) fail($sformatf("second drop for tag %0d", j.tag));
          if (j.kill_at >= 0 && now < j.kill_at + DROP_LATENCY) begin
            fail($sformatf("tag %0d dropped %0d cycles after its abort", j.tag, now - j.kill_at));
          end
          j.drop_seen = 1'b1;
          j.drop_at = now;
          jobs[enc_held[k].tag] = j;
        end
      end
      foreach (enc_held[i]) check_drop_due(enc_held[i].tag);

      // progress
      for (int i = 0; i < enc_held.size(); i++) begin
        if (!enc_held[i].started && !enc_held[i].dropped && now >= enc_held[i].start_at) begin
          enc_held[i].started = 1'b1;
        end
        if (now >= enc_held[i].done_at) begin
          cel_enc_done_t dn;
          dn.slot = SLOT_W'(enc_held[i].slot);
          dn.dropped = enc_held[i].dropped;
          dn.status = enc_held[i].dropped ? ST_ABORTED : jobs[enc_held[i].tag].unit_status;
          enc_done_q.push_back(dn);
          enc_held.delete(i);
          i--;
        end
      end

      // done handshake
      if (enc_done_valid && enc_done_ready) begin
        int k;
        if (trace) $display("%0t encoder done slot %0d", now, enc_done.slot);
        k = -1;
        foreach (jobs[t]) begin
          if (jobs[t].handed && !jobs[t].unit_done && jobs[t].slot == int'(enc_done.slot) &&
              jobs[t].d.opcode == 8'd1) begin
            k = t;
          end
        end
        if (k < 0) begin
          fail($sformatf("encoder done for slot %0d matches no job", enc_done.slot));
        end else begin
          jobs[k].unit_done = 1'b1;
          jobs[k].unit_dropped = enc_done.dropped;
          jobs[k].unit_done_status = enc_done.status;
        end
        void'(enc_done_q.pop_front());
      end
      if (enc_done_q.size() > 0 && !hold_results && $urandom_range(99) < enc_done_pct) begin
        enc_done_valid <= 1'b1;
        enc_done <= enc_done_q[0];
      end else if (enc_done_valid && !enc_done_ready) begin
        enc_done_valid <= 1'b1;
      end else begin
        enc_done_valid <= 1'b0;
      end
      enc_job_ready <= ($urandom_range(99) < enc_ready_pct);
    end
  end

  // read path stand-in, off in the landing configuration

  unit_job_t rd_held[$];
  cel_result_t rd_done_q[$];
  int rd_ready_pct = 0;
  int rd_order[$];

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_held.delete();
      rd_done_q.delete();
      rd_job_ready <= 1'b0;
      rd_result_valid <= 1'b0;
    end else begin
      if (rd_job_valid && rd_job_ready) begin
        int tag;
        unit_job_t u;
        tag = tag_of_addr(rd_job.data_addr);
        if (!jobs.exists(tag)) begin
          fail($sformatf("read job for unknown address %h", rd_job.data_addr));
        end else begin
          job_t j;
          j = jobs[tag];
          if (j.handed || j.verdict != ST_OK || j.d.opcode != 8'd2) begin
            fail($sformatf("tag %0d: bad read handover", tag));
          end
          if (rd_job.gc != j.gc || rd_job.soft_addr != j.d.soft_addr ||
              rd_job.code != CODE_W'(j.d.code_id) || rd_job.page != j.d.page) begin
            fail($sformatf("tag %0d: read job fields differ", tag));
          end
          j.handed = 1'b1;
          j.slot = int'(rd_job.slot);
          jobs[tag] = j;
          rd_order.push_back(tag);
          u.tag = tag;
          u.slot = int'(rd_job.slot);
          u.started = 1'b0;
          u.dropped = 1'b0;
          u.start_at = (j.mode == MODE_HANG) ? NEVER : now + longint'($urandom_range(50));
          u.done_at = (j.mode == MODE_HANG) ? NEVER : u.start_at + longint'($urandom_range(100));
          rd_held.push_back(u);
        end
      end
      if (rd_drop) begin
        int k;
        unit_drops++;
        k = find_held(rd_held, int'(rd_drop_slot));
        if (k < 0) begin
          late_drops++;
        end else if (!rd_held[k].started) begin
          rd_held[k].dropped = 1'b1;
          rd_held[k].done_at = now + longint'($urandom_range(20));
        end
        if (k >= 0) begin
          job_t j;
          j = jobs[rd_held[k].tag];
          if (j.drop_seen) fail($sformatf("second drop for tag %0d", j.tag));
          if (j.kill_at >= 0 && now < j.kill_at + DROP_LATENCY) begin
            fail($sformatf("tag %0d dropped %0d cycles after its abort", j.tag, now - j.kill_at));
          end
          j.drop_seen = 1'b1;
          j.drop_at = now;
          jobs[rd_held[k].tag] = j;
        end
      end
      foreach (rd_held[i]) check_drop_due(rd_held[i].tag);
      for (int i = 0; i < rd_held.size(); i++) begin
        if (!rd_held[i].started && !rd_held[i].dropped && now >= rd_held[i].start_at) begin
          rd_held[i].started = 1'b1;
        end
        if (now >= rd_held[i].done_at) begin
          cel_result_t r;
          r = '0;
          r.slot = SLOT_W'(rd_held[i].slot);
          if (rd_held[i].dropped) begin
            r.status = ST_ABORTED;
          end else begin
            r.status = ($urandom_range(3) == 0) ? ST_UNCORRECTABLE : ST_OK;
            r.poison = (r.status == ST_UNCORRECTABLE);
            r.miscorrection = 1'($urandom());
            r.refresh_hint = 1'($urandom());
            r.rung = 8'($urandom_range(20));
            r.iterations = 8'($urandom());
            // a third of the results overflow the 16-bit total
            if ($urandom_range(2) == 0) begin
              r.corrected_0to1 = 16'hF000 + 16'($urandom_range(255));
              r.corrected_1to0 = 16'h2000 + 16'($urandom_range(255));
            end else begin
              r.corrected_0to1 = 16'($urandom_range(3000));
              r.corrected_1to0 = 16'($urandom_range(3000));
            end
          end
          rd_done_q.push_back(r);
          rd_held.delete(i);
          i--;
        end
      end
      if (rd_result_valid && rd_result_ready) begin
        int k;
        k = -1;
        foreach (jobs[t]) begin
          if (jobs[t].handed && !jobs[t].unit_done && jobs[t].slot == int'(rd_result.slot) &&
              jobs[t].d.opcode == 8'd2) begin
            k = t;
          end
        end
        if (k < 0) begin
          fail($sformatf("read result for slot %0d matches no job", rd_result.slot));
        end else begin
          jobs[k].unit_done = 1'b1;
          jobs[k].unit_dropped = (rd_result.status == ST_ABORTED);
          jobs[k].unit_done_status = cel_status_e'(rd_result.status);
          jobs[k].rd_result = rd_result;
        end
        void'(rd_done_q.pop_front());
      end
      if (rd_done_q.size() > 0 && !hold_results && $urandom_range(99) < enc_done_pct) begin
        rd_result_valid <= 1'b1;
        rd_result <= rd_done_q[0];
      end else if (rd_result_valid && !rd_result_ready) begin
        rd_result_valid <= 1'b1;
      end else begin
        rd_result_valid <= 1'b0;
      end
      rd_job_ready <= ($urandom_range(99) < rd_ready_pct);
    end
  end

  // port monitors

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (inuse_inc) begin
        if (!code_en_q[inuse_inc_code])
          fail($sformatf("in-use increment of disabled code %0d", inuse_inc_code));
        inuse[inuse_inc_code]++;
        inuse_incs++;
        if (expect_accept_tag >= 0) begin
          jobs[expect_accept_tag].accept_at = now;
          expect_accept_tag = -1;
        end
      end
      if (inuse_dec) begin
        inuse[inuse_dec_code]--;
        if (inuse[inuse_dec_code] < 0)
          fail($sformatf("in-use count of code %0d below zero", inuse_dec_code));
      end
      if (irq_events[0]) irq_posted++;
      for (int i = 1; i < 4; i++) if (irq_events[i]) irq_fatal[i]++;
      if (int'(status.jobs_active) > JOB_SLOTS) fail("jobs active above the slot count");
    end
  end

  // outputs in reset, from the first edge in reset on
  logic rst_seen_n = 1'b1;
  always @(posedge i_clk) rst_seen_n <= i_rst_n;
  always @(posedge i_clk) begin
    if (!i_rst_n && !rst_seen_n && now > 2) begin
      if (awvalid || wvalid || arvalid || enc_job_valid || rd_job_valid || enc_drop || rd_drop ||
          inuse_inc || inuse_dec || (irq_events != '0)) begin
        fail("output active in reset");
      end
    end
  end

  // sequences

  task automatic wait_cycles(int n);
    repeat (n) @(posedge i_clk);
  endtask

  task automatic wait_all(int limit = 50000);
    int n;
    n = 0;
    while (consumed < submitted && n < limit) begin
      @(posedge i_clk);
      n++;
    end
    if (consumed < submitted) begin
      fail($sformatf("%0d of %0d jobs never completed", submitted - consumed, submitted));
      foreach (jobs[t]) begin
        if (!jobs[t].completed && n < limit + 10) begin
          $display("  pending tag %0d gc %0d verdict %0d handed %0d unit_done %0d", t, jobs[t].gc,
                   jobs[t].verdict, jobs[t].handed, jobs[t].unit_done);
          n++;
        end
      end
    end
    // firmware may read an entry before its write is answered; wait for the postings
    n = 0;
    while ((status.jobs_active != '0 || axi_busy) && n < 5000) begin
      @(posedge i_clk);
      n++;
    end
    wait_cycles(4);
  endtask

  function automatic void summary();
    int count[int];
    string line;
    foreach (jobs[t]) begin
      if (jobs[t].phase_id == phase_id) begin
        int k;
        k = int'(jobs[t].cpl_status);
        if (count.exists(k)) count[k]++;
        else count[k] = 1;
      end
    end
    line = "";
    foreach (count[k]) line = {line, $sformatf(" status %0d: %0d", k, count[k])};
    $display("phase %s:%s, drops %0d, cycle %0d", phase, line, unit_drops, now);
  endfunction

  task automatic check_idle();
    summary();
    if (status.jobs_active != '0) fail($sformatf("%0d jobs active when idle", status.jobs_active));
    for (int c = 0; c < NUM_CODES; c++) begin
      if (inuse[c] != 0) fail($sformatf("in-use count of code %0d is %0d when idle", c, inuse[c]));
    end
    if (enc_held.size() != 0 || enc_done_q.size() != 0) fail("encoder stand-in still holds jobs");
    if (int'(status.cpl_tail) != int'(cq_consumed_lin % longint'(cq_size()))) begin
      fail($sformatf(
           "completion tail %0d, firmware read up to %0d",
           status.cpl_tail,
           cq_consumed_lin % longint'(cq_size())
           ));
    end
    if (irq_posted != consumed)
      fail($sformatf("%0d completion interrupts for %0d completions", irq_posted, consumed));
  endtask

  // A job held by a unit when a command takes it must see its drop within DROP_LATENCY cycles,
  // plus one cycle for every other drop that may be pending.
  function automatic bit cmd_takes(cel_abort_cmd_t cmd, job_t j);
    return (cmd.abort_tag && j.tag == int'(cmd.tag)) ||
        (cmd.abort_chan && cmd.chan_mask[j.d.channel]) || cmd.flush;
  endfunction

  function automatic void check_drop_due(int tag);
    job_t j;
    j = jobs[tag];
    if (j.kill_at >= 0 && !j.drop_seen && now > j.kill_by) begin
      fail($sformatf("tag %0d: no drop %0d cycles after its abort", tag, now - j.kill_at));
      j.kill_at = -1;
      jobs[tag] = j;
    end
  endfunction

  task automatic abort_cmd(cel_abort_cmd_t cmd);
    int held[$];
    foreach (enc_held[i]) held.push_back(enc_held[i].tag);
    foreach (rd_held[i]) held.push_back(rd_held[i].tag);
    foreach (held[i]) begin
      job_t j;
      j = jobs[held[i]];
      if (j.kill_at < 0 && !j.drop_seen && cmd_takes(cmd, j)) begin
        j.kill_at = now;
        j.kill_by = now + DROP_LATENCY + held.size();
        jobs[held[i]] = j;
        drops_checked++;
      end
    end
    abort_q <= cmd;
    @(posedge i_clk);
    abort_q <= '0;
  endtask

  function automatic void mark_abortable(bit by_tag, int tag, bit by_chan,
                                         logic [NUM_CHANNELS-1:0] mask, bit all);
    foreach (jobs[t]) begin
      if (!jobs[t].completed && jobs[t].verdict == ST_OK &&
          ((by_tag && t == tag) || (by_chan && mask[jobs[t].d.channel]) || all)) begin
        jobs[t].abortable = 1'b1;
      end
    end
  endfunction

  task automatic abort_tag(int tag);
    cel_abort_cmd_t cmd;
    cmd = '0;
    cmd.abort_tag = 1'b1;
    cmd.tag = 16'(tag);
    mark_abortable(1, tag, 0, '0, 0);
    abort_cmd(cmd);
  endtask

  // Tag aborts on consecutive cycles. In a loop of abort_tag calls, the clearing assignment of
  // one call and the command of the next fall in the same time step, and Verilator can let the
  // clear win, so every command but the first is lost. This task assigns abort_q once a cycle.
  task automatic abort_tags(int tags[$]);
    foreach (tags[i]) begin
      cel_abort_cmd_t cmd;
      cmd = '0;
      cmd.abort_tag = 1'b1;
      cmd.tag = 16'(tags[i]);
      mark_abortable(1, tags[i], 0, '0, 0);
      foreach (enc_held[k]) begin
        if (enc_held[k].tag == tags[i] && jobs[tags[i]].kill_at < 0 && !jobs[tags[i]].drop_seen) begin
          jobs[tags[i]].kill_at = now;
          jobs[tags[i]].kill_by = now + DROP_LATENCY + enc_held.size() + rd_held.size();
        end
      end
      foreach (rd_held[k]) begin
        if (rd_held[k].tag == tags[i] && jobs[tags[i]].kill_at < 0 && !jobs[tags[i]].drop_seen) begin
          jobs[tags[i]].kill_at = now;
          jobs[tags[i]].kill_by = now + DROP_LATENCY + enc_held.size() + rd_held.size();
        end
      end
      abort_q <= cmd;
      @(posedge i_clk);
    end
    abort_q <= '0;
  endtask

  task automatic abort_chan(logic [NUM_CHANNELS-1:0] mask);
    cel_abort_cmd_t cmd;
    cmd = '0;
    cmd.abort_chan = 1'b1;
    cmd.chan_mask = mask;
    mark_abortable(0, 0, 1, mask, 0);
    abort_cmd(cmd);
  endtask

  task automatic flush();
    cel_abort_cmd_t cmd;
    cmd = '0;
    cmd.flush = 1'b1;
    mark_abortable(0, 0, 0, '0, 1);
    abort_cmd(cmd);
  endtask

  // Jobs that were still waiting for a slot when a flush came are accepted after it and are not
  // flushed, so the flush is repeated until every job has completed.
  task automatic flush_all();
    for (int k = 0; k < 6 && consumed < submitted; k++) begin
      int n;
      flush();
      n = 0;
      while (consumed < submitted && n < 5000) begin
        @(posedge i_clk);
        n++;
      end
    end
  endtask

  // ring geometry changes only across a reset, so that firmware and block indices agree
  task automatic new_config(int host_log2, int gc_log2, int cq_log2, longint unsigned cq_off);
    i_rst_n   <= 1'b0;
    host_en_q <= 1'b0;
    gc_en_q   <= 1'b0;
    cq_en_q   <= 1'b0;
    wait_cycles(3);
    reset_bench();
    host_size_q <= 4'(host_log2);
    gc_size_q <= 4'(gc_log2);
    cq_size_q <= 4'(cq_log2);
    cq_base_q <= CQ_BASE + cq_off;
    i_rst_n <= 1'b1;
    @(posedge i_clk);
    host_en_q <= 1'b1;
    gc_en_q   <= 1'b1;
    cq_en_q   <= 1'b1;
    @(posedge i_clk);
  endtask

  task automatic reset_bench();
    jobs.delete();
    submitted = 0;
    consumed = 0;
    cq_consumed_lin = 0;
    cq_shadow.delete();
    irq_posted = 0;
    for (int c = 0; c < NUM_CODES; c++) inuse[c] = 0;
    host_tail_q <= '0;
    gc_tail_q   <= '0;
    cq_head_q   <= '0;
    cq_writes_ring = 0;
    for (int i = 0; i < 4096 + 64; i++) mem.write_byte(CQ_BASE + longint'(i), 8'h00);
  endtask

  // table faults, placed in the flop model of each table RAM
  int ecc_corrected_events = 0;
  int ecc_uncorrectable_events = 0;
  int ecc_end_events = 0;

  // end events for the error log, by the tag the log looks up from the slot
  int ends_of_tag[int];
  cel_status_e end_status_of_tag[int];
  int end_rung_of_tag[int];
  bit end_write_of_tag[int];
  int end_checks = 0;

  always @(posedge i_clk) begin
    if (i_rst_n && end_valid) begin
      int t;
      t = int'(end_tag);
      // an end event follows a queued completion, so it names a job not yet completed
      if (!jobs.exists(t) || jobs[t].completed) begin
        fail($sformatf("end event for tag %0d, which is no job in flight", t));
      end
      ends_of_tag[t] = ends_of_tag.exists(t) ? ends_of_tag[t] + 1 : 1;
      end_status_of_tag[t] = end_status;
      end_rung_of_tag[t] = int'(end_rung);
      end_write_of_tag[t] = end_write;
    end
  end

  always @(posedge i_clk) begin
    if (i_rst_n) begin
      if (ecc_corrected) ecc_corrected_events++;
      if (ecc_uncorrectable) ecc_uncorrectable_events++;
      if (end_valid && end_status == ST_ECC_ERROR) ecc_end_events++;
    end
  end

  function automatic int slot_of_tag(int tag);
    for (int s = 0; s < JOB_SLOTS; s++) begin
      if (dut.u_table.busy_r[s] && !dut.u_table.done_r[s] && int'(dut.u_table.tag_r[s]) == tag) begin
        return s;
      end
    end
    return -1;
  endfunction

  task automatic flip_entry(int slot, int bits);
    @(negedge i_clk);
    dut.u_dispatch.u_jobs.u_ram.g_flops.mem_r[slot][7] ^= 1'b1;
    if (bits == 2) dut.u_dispatch.u_jobs.u_ram.g_flops.mem_r[slot][30] ^= 1'b1;
  endtask

  task automatic flip_stamp(int slot, int bits);
    @(negedge i_clk);
    dut.u_table.u_stamps.u_ram.g_flops.mem_r[slot][2] ^= 1'b1;
    if (bits == 2) dut.u_table.u_stamps.u_ram.g_flops.mem_r[slot][9] ^= 1'b1;
  endtask

  // A double error in a job's stored entry or time stamp completes it ECC_ERROR once, whether it
  // waits in a queue or runs in a unit. A single error is corrected and the job runs as stored.
  task automatic phase_ecc();
    int tags[6];
    int slots[6];
    int corrected;
    int uncorrectable;
    int ends;
    phase = "table ecc";
    phase_id++;
    kill_status = ST_ABORTED;
    corrected = ecc_corrected_events;
    uncorrectable = ecc_uncorrectable_events;
    ends = ecc_end_events;

    // entries: the first job waits at the encoder, the others in the write queue
    enc_ready_pct = 0;
    for (int i = 0; i < 4; i++) begin
      tags[i] = new_tag();
      submit(0, write_desc(tags[i], 0, i % NUM_CHANNELS), MODE_NORMAL, ST_OK);
    end
    wait_cycles(400);
    for (int i = 0; i < 4; i++) begin
      slots[i] = slot_of_tag(tags[i]);
      if (slots[i] < 0) fail($sformatf("tag %0d not in the table", tags[i]));
    end
    jobs[tags[1]].ecc_fault = 2;
    jobs[tags[2]].ecc_fault = 1;
    flip_entry(slots[1], 2);
    flip_entry(slots[2], 1);
    enc_ready_pct = 70;
    wait_all();

    // stamps: a job held by the encoder, a queued one, and a corrected one
    tags[4] = new_tag();
    submit(0, write_desc(tags[4], 0, 0), MODE_HANG, ST_OK);
    while (!jobs[tags[4]].handed) @(posedge i_clk);
    enc_ready_pct = 0;
    tags[5] = new_tag();
    submit(0, write_desc(tags[5], 0, 1 % NUM_CHANNELS), MODE_NORMAL, ST_OK);
    tags[0] = new_tag();
    submit(0, write_desc(tags[0], 0, 0), MODE_LONG, ST_OK);
    wait_cycles(400);
    slots[4] = slot_of_tag(tags[4]);
    slots[5] = slot_of_tag(tags[5]);
    slots[0] = slot_of_tag(tags[0]);
    if (slots[4] < 0 || slots[5] < 0 || slots[0] < 0) fail("stamp jobs not in the table");
    jobs[tags[4]].ecc_fault = 2;
    jobs[tags[5]].ecc_fault = 2;
    flip_stamp(slots[4], 2);
    flip_stamp(slots[5], 2);
    flip_stamp(slots[0], 1);
    wait_cycles(2 * JOB_SLOTS + 16);
    enc_ready_pct = 70;
    wait_all();

    if (ecc_uncorrectable_events - uncorrectable != 3) begin
      fail($sformatf(
           "%0d uncorrectable table events for 3 double errors",
           ecc_uncorrectable_events - uncorrectable
           ));
    end
    if (ecc_corrected_events - corrected < 2) fail("single table errors not reported corrected");
    if (ecc_end_events - ends != 3) begin
      fail($sformatf("%0d ECC_ERROR end events for 3 jobs", ecc_end_events - ends));
    end
    if (!jobs[tags[2]].handed || jobs[tags[2]].cpl_status != ST_OK) fail("corrected entry failed");
    if (!jobs[tags[0]].handed || jobs[tags[0]].cpl_status != ST_OK) fail("corrected stamp failed");
    check_idle();
  endtask

  // jobs of all kinds with random unit timing and a slow consumer
  task automatic phase_basic(int n);
    phase = "basic";
    phase_id++;
    kill_status = ST_ABORTED;
    for (int i = 0; i < n; i++) begin
      cel_desc_t d;
      int tag;
      bit gc;
      tag = new_tag();
      gc  = ($urandom_range(2) == 0);
      d   = write_desc(tag, $urandom_range(1), $urandom_range(NUM_CHANNELS - 1));
      submit(gc, d, MODE_NORMAL, ($urandom_range(5) == 0) ? ST_BUS_ERROR : ST_OK);
      if ($urandom_range(3) == 0) wait_cycles($urandom_range(200));
    end
    wait_all();
    check_idle();
  endtask

  // both rings full at once: the encoder sees host and gc jobs in the guard order
  task automatic phase_guard(int guard, int n_host, int n_gc);
    int exp[$];
    int host_tags[$];
    int gc_tags[$];
    int run;
    bit last_gc;
    phase = $sformatf("guard %0d", guard);
    phase_id++;
    host_en_q <= 1'b0;
    gc_en_q   <= 1'b0;
    guard_q   <= 8'(guard);
    @(posedge i_clk);
    enc_order.delete();
    for (int i = 0; i < n_host; i++) begin
      int tag;
      tag = new_tag();
      host_tags.push_back(tag);
      submit(0, write_desc(tag, 0, 0), MODE_NORMAL, ST_OK);
    end
    for (int i = 0; i < n_gc; i++) begin
      int tag;
      tag = new_tag();
      gc_tags.push_back(tag);
      submit(1, write_desc(tag, 0, 1), MODE_NORMAL, ST_OK);
    end
    host_en_q <= 1'b1;
    gc_en_q   <= 1'b1;
    // model of the guard rule, one descriptor at a time
    run = 0;
    last_gc = 1'b0;
    while (host_tags.size() > 0 || gc_tags.size() > 0) begin
      if (host_tags.size() > 0 && gc_tags.size() > 0) begin
        if (!last_gc && run >= guard) begin
          exp.push_back(gc_tags.pop_front());
          run = 0;
          last_gc = 1'b1;
        end else begin
          exp.push_back(host_tags.pop_front());
          run++;
          last_gc = 1'b0;
        end
      end else if (host_tags.size() > 0) begin
        exp.push_back(host_tags.pop_front());
      end else begin
        exp.push_back(gc_tags.pop_front());
      end
    end
    wait_all();
    if (enc_order.size() != exp.size()) begin
      fail($sformatf("%0d jobs reached the encoder, %0d expected", enc_order.size(), exp.size()));
    end else begin
      foreach (exp[i]) begin
        if (enc_order[i] != exp[i]) begin
          fail($sformatf("job %0d in order: tag %0d expected %0d", i, enc_order[i], exp[i]));
          break;
        end
      end
    end
    check_idle();
  endtask

  // every descriptor check, and the payload fit boundary
  task automatic phase_checks();
    cel_desc_t d;
    phase = "checks";
    phase_id++;
    kill_status = ST_ABORTED;
    d = write_desc(new_tag(), 0, 0);
    d.opcode = 8'd0;
    submit(0, d);
    d = write_desc(new_tag(), 0, 0);
    d.opcode = 8'd3;
    submit(0, d);
    d = write_desc(new_tag(), 0, 0);
    d.code_id = 8'd8;
    submit(0, d);
    d = write_desc(new_tag(), 0, 0);
    d.channel = 8'(NUM_CHANNELS);
    submit(1, d);
    d = write_desc(new_tag(), 0, 0);
    d.die = 8'd8;
    submit(0, d);
    d = write_desc(new_tag(), 0, 0);
    d.meta_len = 8'd72;
    submit(0, d);
    d = write_desc(new_tag(), 0, 0);
    d.meta_len = 8'd12;
    submit(0, d);
    d = write_desc(new_tag(), 0, 0);
    d.data_addr = d.data_addr + 64'd16;
    submit(0, d);
    d = write_desc(new_tag(), 0, 0);
    d.meta_len = 8'd8;
    d.meta_addr = d.meta_addr + 64'd8;
    submit(1, d);
    d = write_desc(new_tag(), 0, 0);
    d.meta_len = 8'd0;
    d.meta_addr = d.meta_addr + 64'd4;
    submit(0, d);
    d = write_desc(new_tag(), 0, 0);
    d.soft_addr = d.soft_addr + 64'd1;
    submit(0, d);
    d = read_desc(new_tag(), 0, 0);
    d.soft_addr = d.soft_addr + 64'd2;
    submit(0, d);
    d = write_desc(new_tag(), 3, 0);
    submit(0, d);
    d = read_desc(new_tag(), 5, 1);
    submit(1, d);
    // code 2 holds 8 (data + meta / frames + 4) bytes up to 24 metadata bytes
    d = write_desc(new_tag(), 2, 0);
    d.meta_len = 8'd24;
    submit(0, d);
    d = write_desc(new_tag(), 2, 1);
    d.meta_len = 8'd32;
    submit(0, d);
    d = write_desc(new_tag(), 2, 1);
    d.meta_len = 8'd0;
    submit(1, d);
    d = write_desc(new_tag(), 4, 1);
    d.meta_len = 8'd0;
    submit(0, d);
    wait_all();
    check_idle();
  endtask

  // aborts of jobs at every place: queued, presented, held by the encoder, and read jobs
  task automatic phase_abort_fixed();
    int wtags[$];
    int rtags[$];
    int alias_tag;
    int late_tags[$];
    phase = "abort fixed";
    phase_id++;
    kill_status   = ST_ABORTED;
    enc_ready_pct = 0;
    for (int i = 0; i < 24; i++) begin
      int tag;
      tag = new_tag();
      wtags.push_back(tag);
      submit(i % 2, write_desc(tag, 0, i % NUM_CHANNELS), MODE_HANG, ST_OK);
    end
    for (int i = 0; i < 5; i++) begin
      int tag;
      tag = new_tag();
      rtags.push_back(tag);
      submit(i % 2, read_desc(tag, 1, i % NUM_CHANNELS), MODE_HANG, ST_OK);
    end
    // same low byte as a tag aborted below
    alias_tag = (wtags[10] + 32768) % 65536;
    submit(1, write_desc(alias_tag, 0, 1), MODE_HANG, ST_OK);
    wait_cycles(2000);
    if (int'(status.jobs_active) != 30)
      fail($sformatf("%0d jobs active, 30 accepted", status.jobs_active));
    // queued in the job manager
    abort_tag(wtags[10]);
    abort_tag(wtags[11]);
    // the one presented to the encoder
    abort_tag(wtags[0]);
    abort_tag(rtags[2]);
    wait_cycles(JOB_SLOTS + 400);
    if (!jobs[wtags[10]].completed || !jobs[wtags[11]].completed || !jobs[wtags[0]].completed ||
        !jobs[rtags[2]].completed) begin
      fail("aborted queued jobs did not complete");
    end
    if (jobs[alias_tag].completed) fail("a tag abort took a job with another tag");
    // new jobs reuse the freed slots while the aborted jobs still sit in the queue
    for (int i = 0; i < 3; i++) begin
      int tag;
      tag = new_tag();
      late_tags.push_back(tag);
      submit(0, write_desc(tag, 0, 1), MODE_NORMAL, ST_OK);
    end
    wait_cycles(500);
    // hand the rest to the encoder, where they hang until dropped
    enc_ready_pct = 100;
    wait_cycles(500);
    abort_chan(NUM_CHANNELS'(1));
    wait_cycles(JOB_SLOTS + 600);
    abort_tag(wtags[3]);
    flush();
    abort_tag(wtags[5]);
    wait_all();
    foreach (jobs[t]) begin
      if (jobs[t].mode == MODE_HANG && (jobs[t].phase_id == phase_id) &&
          jobs[t].cpl_status != ST_ABORTED) begin
        fail($sformatf("tag %0d not aborted, status %0d", t, jobs[t].cpl_status));
      end
    end
    enc_ready_pct = 70;
    check_idle();
  endtask

  // aborts at random times against running jobs
  task automatic phase_abort_race(int n);
    int live[$];
    phase = "abort race";
    phase_id++;
    kill_status   = ST_ABORTED;
    enc_start_max = 8;
    enc_run_max   = 8;
    for (int i = 0; i < n; i++) begin
      int tag;
      tag = new_tag();
      submit($urandom_range(1), write_desc(tag, $urandom_range(1), $urandom_range(NUM_CHANNELS - 1)
             ), ($urandom_range(4) == 0) ? MODE_HANG : MODE_NORMAL, ST_OK);
      live.push_back(tag);
      if ($urandom_range(2) == 0) begin
        int k;
        wait_cycles($urandom_range(40));
        k = $urandom_range(live.size() - 1);
        abort_tag(live[k]);
      end
      if ($urandom_range(30) == 0)
        abort_chan(NUM_CHANNELS'($urandom_range((1 << NUM_CHANNELS) - 1)));
    end
    // aborts of the job on offer while the encoder hesitates
    enc_ready_pct = 50;
    for (int i = 0; i < 40; i++) begin
      int tag;
      tag = new_tag();
      submit(0, write_desc(tag, 0, 0), MODE_HANG, ST_OK);
      while (!enc_job_valid) @(posedge i_clk);
      jobs[tag_of_addr(enc_job.data_addr)].abort_at = now;
      abort_tag(tag_of_addr(enc_job.data_addr));
      wait_cycles($urandom_range(5));
    end
    enc_ready_pct = 70;
    wait_cycles(3000);
    flush_all();
    wait_all();
    enc_start_max = 60;
    enc_run_max   = 120;
    check_idle();
  endtask

  // Two commands back to back, or in one cycle, over jobs held by the encoder: every job taken
  // by either command gets one drop and completes ABORTED once, the first drop follows the first
  // command by DROP_LATENCY cycles and the others follow one a cycle, and no other job is touched.
  task automatic abort_pair(string name, cel_abort_cmd_t first, cel_abort_cmd_t second,
                            bit same_cycle);
    int tags[$];
    int taken[$];
    int spared[$];
    longint issued_at;
    longint first_drop;
    longint last_drop;
    cel_abort_cmd_t both;
    phase = $sformatf("abort pair: %s", name);
    phase_id++;
    for (int i = 0; i < 8; i++) begin
      int tag;
      tag = new_tag();
      tags.push_back(tag);
      submit(i % 2, write_desc(tag, 0, i % NUM_CHANNELS), MODE_HANG, ST_OK);
    end
    foreach (tags[i]) while (!jobs[tags[i]].handed) @(posedge i_clk);
    wait_cycles(JOB_SLOTS + 8);
    foreach (tags[i]) begin
      if (cmd_takes(first, jobs[tags[i]]) || cmd_takes(second, jobs[tags[i]])) begin
        taken.push_back(tags[i]);
        jobs[tags[i]].abortable = 1'b1;
      end else begin
        spared.push_back(tags[i]);
      end
    end
    if (taken.size() == 0 || spared.size() == 0 && !first.flush && !second.flush) begin
      fail("abort pair: the commands do not split the jobs");
    end
    issued_at = now;
    if (same_cycle) begin
      both = first | second;
      abort_cmd(both);
    end else begin
      abort_cmd(first);
      abort_cmd(second);
    end
    wait_cycles(DROP_LATENCY + 2 * tags.size() + 8);
    first_drop = -1;
    last_drop  = -1;
    foreach (taken[i]) begin
      job_t j;
      j = jobs[taken[i]];
      if (!j.drop_seen) begin
        fail($sformatf("tag %0d: no drop", taken[i]));
      end else begin
        if (first_drop < 0 || j.drop_at < first_drop) first_drop = j.drop_at;
        if (j.drop_at > last_drop) last_drop = j.drop_at;
      end
    end
    if (first_drop != issued_at + DROP_LATENCY || last_drop != first_drop + taken.size() - 1) begin
      fail($sformatf(
           "drops %0d to %0d cycles after the first command, %0d jobs",
           first_drop - issued_at,
           last_drop - issued_at,
           taken.size()
           ));
    end
    foreach (spared[i]) begin
      if (jobs[spared[i]].drop_seen) fail($sformatf("tag %0d dropped by no command", spared[i]));
    end
    wait_cycles(200);
    foreach (taken[i]) begin
      if (!jobs[taken[i]].completed || jobs[taken[i]].cpl_status != ST_ABORTED) begin
        fail($sformatf("tag %0d not completed ABORTED", taken[i]));
      end
    end
    foreach (spared[i]) begin
      if (jobs[spared[i]].completed) fail($sformatf("tag %0d completed", spared[i]));
    end
    flush();
    wait_all();
    check_idle();
  endtask

  task automatic phase_abort_pairs();
    cel_abort_cmd_t by_tag;
    cel_abort_cmd_t by_chan;
    cel_abort_cmd_t all;
    kill_status = ST_ABORTED;
    enc_ready_pct = 100;
    by_tag = '0;
    by_tag.abort_tag = 1'b1;
    by_chan = '0;
    by_chan.abort_chan = 1'b1;
    by_chan.chan_mask = NUM_CHANNELS'(1);
    all = '0;
    all.flush = 1'b1;
    // job k of the next group is on channel k mod NUM_CHANNELS, so job 1 is outside the channel
    // mask and job 4 inside it
    by_tag.tag = 16'(next_tag + 1);
    abort_pair("tag then flush", by_tag, all, 0);
    by_tag.tag = 16'(next_tag + 1);
    abort_pair("flush then tag", all, by_tag, 0);
    by_tag.tag = 16'(next_tag + 1);
    abort_pair("tag and flush in one cycle", by_tag, all, 1);
    by_tag.tag = 16'(next_tag + 1);
    abort_pair("tag and channel in one cycle", by_tag, by_chan, 1);
    by_tag.tag = 16'(next_tag + 1);
    abort_pair("channel then tag", by_chan, by_tag, 0);
    by_tag.tag = 16'(next_tag + 1);
    abort_pair("tag then channel", by_tag, by_chan, 0);
    by_tag.tag = 16'(next_tag + 4);
    abort_pair("tag then its channel", by_tag, by_chan, 0);
    by_tag.tag = 16'(next_tag + 4);
    abort_pair("its channel then its tag", by_chan, by_tag, 0);
    by_tag.tag = 16'(next_tag + 4);
    abort_pair("its channel and tag in one cycle", by_chan, by_tag, 1);
    enc_ready_pct = 70;
  endtask

  // per-class timeouts: hung jobs time out, started ones finish
  task automatic phase_timeout();
    int p;
    int th;
    int tg;
    phase = "timeout";
    phase_id++;
    kill_status = ST_TIMEOUT;
    p = 7;
    th = 40;
    tg = 90;
    prescale_q <= 16'(p);
    t_host_q <= 16'(th);
    t_gc_q <= 16'(tg);
    @(posedge i_clk);
    for (int i = 0; i < 30; i++) begin
      int tag;
      int mode;
      bit gc;
      cel_desc_t d;
      tag = new_tag();
      gc = i % 2;
      mode = (i % 3 == 0) ? MODE_HANG : ((i % 3 == 1) ? MODE_LONG : MODE_NORMAL);
      d = (i % 5 == 4) ? read_desc(tag, 0, i % NUM_CHANNELS) : write_desc(tag, 0, i % NUM_CHANNELS);
      submit(gc, d, mode, ST_OK);
      if (mode == MODE_HANG || d.opcode == 8'd2) jobs[tag].abortable = 1'b1;
      wait_cycles($urandom_range(30));
    end
    wait_all();
    foreach (jobs[t]) begin
      if (jobs[t].phase_id != phase_id) begin
      end else if (jobs[t].cpl_status == ST_TIMEOUT) begin
        longint age;
        longint lo;
        longint hi;
        age = jobs[t].cpl_at - jobs[t].submit_at;
        lo  = longint'(((jobs[t].gc ? tg : th) - 1) * (p + 1));
        hi  = longint'((jobs[t].gc ? tg : th) * (p + 1) + JOB_SLOTS + 2500);
        if (age < lo || age > hi) begin
          fail($sformatf("tag %0d timed out after %0d cycles, window %0d to %0d", t, age, lo, hi));
        end
      end else if (jobs[t].verdict == ST_OK &&
                   (jobs[t].mode == MODE_HANG || jobs[t].d.opcode == 8'd2)) begin
        fail($sformatf("tag %0d did not time out", t));
      end
    end
    check_idle();
    // a zero timeout never fires
    t_host_q <= '0;
    t_gc_q   <= '0;
    for (int i = 0; i < 4; i++) begin
      int tag;
      tag = new_tag();
      submit(i % 2, write_desc(tag, 0, 0), MODE_HANG, ST_OK);
    end
    wait_cycles(4000);
    foreach (jobs[t]) begin
      if (!jobs[t].completed) jobs[t].abortable = 1'b1;
    end
    if (consumed != submitted - 4) fail("a job timed out with the timeout disabled");
    kill_status = ST_ABORTED;
    flush();
    wait_all();
    prescale_q <= 16'h1000;
    check_idle();
  endtask


  // a failed descriptor fetch halts its ring only; re-enabling resumes at the failed entry
  task automatic phase_fetch_error();
    int head_at_error;
    int tags[$];
    int fatal_before;
    phase = "fetch error";
    phase_id++;
    kill_status = ST_ABORTED;
    for (int i = 0; i < 6; i++) submit(0, write_desc(new_tag(), 0, 0));
    wait_all();
    head_at_error = int'(status.host_head);
    fatal_before  = irq_fatal[1];
    mem.add_err_page(host_base_q, 2'b10);
    for (int i = 0; i < 3; i++) begin
      int tag;
      tag = new_tag();
      tags.push_back(tag);
      submit(0, write_desc(tag, 0, 1));
    end
    for (int i = 0; i < 5; i++) submit(1, write_desc(new_tag(), 1, 0));
    wait_cycles(3000);
    if (irq_fatal[1] != fatal_before + 1) fail("no single host fatal event");
    if (!status.host_halted) fail("host ring not halted");
    if (status.gc_halted || status.cpl_halted) fail("another ring halted");
    if (int'(status.host_head) != head_at_error) begin
      fail($sformatf(
           "host head %0d moved past the failed entry %0d", status.host_head, head_at_error));
    end
    foreach (tags[i]) if (jobs[tags[i]].completed) fail("a job of the failed fetch completed");
    if (consumed != submitted - 3) fail("gc jobs did not complete while the host ring was halted");
    mem.clear_err_pages();
    wait_cycles(50);
    if (jobs[tags[0]].completed) fail("halted ring fetched again before re-enable");
    host_en_q <= 1'b0;
    wait_cycles(2);
    host_en_q <= 1'b1;
    wait_cycles(2);
    if (status.host_halted) fail("halted bit kept after re-enable");
    wait_all();
    if (int'(status.host_head) != int'(host_tail_q)) fail("host head short of the tail");
    // the same on the gc ring
    fatal_before = irq_fatal[2];
    // the gc ring straddles a page boundary
    mem.add_err_page(gc_base_q, 2'b11);
    mem.add_err_page(gc_base_q + 64'h1000, 2'b11);
    for (int i = 0; i < 4; i++) submit(1, write_desc(new_tag(), 0, 1));
    for (int i = 0; i < 4; i++) submit(0, write_desc(new_tag(), 0, 1));
    wait_cycles(3000);
    if (irq_fatal[2] != fatal_before + 1 || !status.gc_halted) fail("gc ring not halted");
    mem.clear_err_pages();
    gc_en_q <= 1'b0;
    wait_cycles(2);
    gc_en_q <= 1'b1;
    wait_all();
    check_idle();
  endtask

  // a failed completion write halts the ring; the entry is written again after re-enable
  task automatic phase_cpl_error();
    int fatal_before;
    int seen;
    longint unsigned pos_addr;
    phase = "completion error";
    phase_id++;
    kill_status = ST_ABORTED;
    for (int i = 0; i < 5; i++) submit(i % 2, write_desc(new_tag(), 0, 0));
    wait_all();
    fatal_before = irq_fatal[3];
    // the entry two places ahead fails, the ones around it succeed
    pos_addr = cq_base_q + longint'(((cq_consumed_lin + 2) % longint'(cq_size())) * CPL_BYTES);
    mem.add_err_beat(pos_addr, 2'b10);
    enc_start_max = 2;
    enc_run_max   = 2;
    for (int i = 0; i < 12; i++) submit(i % 2, write_desc(new_tag(), 0, 1));
    wait_cycles(3000);
    if (irq_fatal[3] != fatal_before + 1) fail("no single completion fatal event");
    if (!status.cpl_halted) fail("completion ring not halted");
    seen = consumed;
    if (consumed == submitted) fail("every completion arrived despite the error");
    mem.clear_err_pages();
    wait_cycles(200);
    if (consumed != seen) fail("completions went on while halted");
    cq_en_q <= 1'b0;
    wait_cycles(2);
    cq_en_q <= 1'b1;
    wait_all();
    if (status.cpl_halted) fail("completion ring still halted");
    enc_start_max = 60;
    enc_run_max   = 120;
    check_idle();
  endtask

  // the read-path ports, with a stand-in for the recovery sequencer
  task automatic phase_read_path(int n);
    phase = "read path";
    phase_id++;
    kill_status  = ST_ABORTED;
    rd_ready_pct = 60;
    for (int i = 0; i < n; i++) begin
      int tag;
      int mode;
      tag  = new_tag();
      mode = ($urandom_range(4) == 0) ? MODE_HANG : MODE_NORMAL;
      if ($urandom_range(2) == 0) begin
        submit($urandom_range(1), write_desc(tag, 0, $urandom_range(NUM_CHANNELS - 1)));
      end else begin
        submit($urandom_range(1), read_desc(tag, 1, $urandom_range(NUM_CHANNELS - 1)), mode);
      end
      if (mode == MODE_HANG || $urandom_range(5) == 0) begin
        wait_cycles($urandom_range(300));
        abort_tag(tag);
      end
      // results of both units pile up, then meet at the completion queue
      if (i % 15 == 14) begin
        hold_results = 1'b1;
        wait_cycles(400);
        enc_done_pct = 100;
        hold_results = 1'b0;
        wait_cycles(100);
        enc_done_pct = 70;
      end
    end
    wait_cycles(2000);
    flush_all();
    wait_all();
    rd_ready_pct = 0;
    check_idle();
  endtask

  // reset with jobs in flight, then a ring enabled and rung in the first cycle after reset
  task automatic phase_reset();
    int n0;
    phase = "reset";
    phase_id++;
    kill_status = ST_ABORTED;
    fork
      begin
        for (int i = 0; i < 40; i++) begin
          submit($urandom_range(1), write_desc(new_tag(), 0, $urandom_range(NUM_CHANNELS - 1)));
        end
      end
      begin
        wait_cycles(700);
      end
    join_any
    disable fork;
    i_rst_n <= 1'b0;
    wait_cycles(3);
    reset_bench();
    phase_id++;
    for (int i = 0; i < 3; i++) begin
      cel_desc_t d;
      logic [DESC_W-1:0] bits;
      job_t j;
      d = write_desc(new_tag(), 0, 0);
      bits = d;
      for (int b = 0; b < DESC_BYTES; b++) begin
        mem.write_byte(host_base_q + longint'(i * DESC_BYTES + b), bits[b*8+:8]);
      end
      j.tag = int'(d.tag);
      j.gc = 1'b0;
      j.d = d;
      j.verdict = expect_verdict(d);
      j.mode = MODE_NORMAL;
      j.unit_status = ST_OK;
      j.submit_at = now;
      j.handed = 1'b0;
      j.unit_done = 1'b0;
      j.unit_dropped = 1'b0;
      j.completed = 1'b0;
      j.cpl_status = ST_OK;
      j.abortable = 1'b0;
      j.slot = -1;
      j.accept_at = -1;
      j.drop_at = -1;
      j.hand_at = -1;
      j.abort_at = -1;
      j.kill_at = -1;
      j.kill_by = -1;
      j.phase_id = phase_id;
      j.ecc_fault = 0;
      jobs[j.tag] = j;
      submitted++;
    end
    host_tail_q <= 16'd3;
    host_en_q <= 1'b1;
    gc_en_q <= 1'b1;
    cq_en_q <= 1'b1;
    i_rst_n <= 1'b1;
    n0 = 0;
    @(posedge i_clk);
    while (!arvalid && n0 < 10) begin
      @(posedge i_clk);
      n0++;
    end
    if (n0 >= 10) fail("no descriptor fetch within 10 cycles of reset");
    wait_all();
    check_idle();
  endtask

  // an abort that meets the encoder's result in any cycle around it leaves the result standing
  task automatic phase_abort_meets_done();
    phase = "abort meets done";
    phase_id++;
    kill_status   = ST_ABORTED;
    enc_ready_pct = 100;
    enc_done_pct  = 100;
    for (int off = 0; off < 10; off++) begin
      int tag;
      int k;
      tag = new_tag();
      submit(0, write_desc(tag, 0, 0), MODE_HANG, ST_OK);
      while (!jobs[tag].handed) @(posedge i_clk);
      wait_cycles(5);
      k = -1;
      foreach (enc_held[i]) if (enc_held[i].tag == tag) k = i;
      if (k < 0) begin
        fail("job not held by the encoder stand-in");
      end else begin
        enc_held[k].started = 1'b1;
        enc_held[k].done_at = now + 5;
      end
      wait_cycles(off);
      if (trace) $display("%0t abort command for tag %0d", now, tag);
      abort_tag(tag);
      wait_all();
      if (jobs[tag].cpl_status != ST_OK)
        fail($sformatf("offset %0d: the abort overrode the result", off));
    end
    enc_ready_pct = 70;
    enc_done_pct  = 70;
    check_idle();
  endtask

  // timeouts that find the completion queue full are completed later, still as timeouts
  task automatic phase_timeout_congested();
    phase = "timeout congested";
    phase_id++;
    kill_status = ST_TIMEOUT;
    enc_ready_pct = 0;
    cq_pause = 1'b1;
    prescale_q <= 16'd7;
    t_host_q <= 16'd20;
    t_gc_q <= 16'd20;
    for (int i = 0; i < 16; i++) begin
      int tag;
      tag = new_tag();
      submit(i % 2, write_desc(tag, 0, 0), MODE_HANG, ST_OK);
      jobs[tag].abortable = 1'b1;
    end
    wait_cycles(4000);
    cq_pause = 1'b0;
    wait_all();
    enc_ready_pct = 70;
    t_host_q <= '0;
    t_gc_q <= '0;
    prescale_q <= 16'h1000;
    check_idle();
  endtask


  // timeouts measured from the acceptance pulse: tick length and the expiry edge
  task automatic phase_timeout_precise();
    phase = "timeout precise";
    phase_id++;
    kill_status   = ST_TIMEOUT;
    enc_ready_pct = 100;
    for (int c = 0; c < 6; c++) begin
      int p;
      int t;
      int tag;
      bit gc;
      longint lo;
      longint hi;
      longint age;
      gc = (c >= 3);
      p  = gc ? 1023 : 15;
      t  = gc ? 4 : 600;
      prescale_q <= 16'(p);
      t_host_q <= gc ? 16'd0 : 16'(t);
      t_gc_q <= gc ? 16'(t) : 16'd0;
      wait_cycles($urandom_range(p));
      tag = new_tag();
      expect_accept_tag = tag;
      submit(gc, write_desc(tag, 0, 0), MODE_HANG, ST_OK);
      jobs[tag].abortable = 1'b1;
      wait_all();
      lo  = longint'((t - 1) * (p + 1) + 1 - 2);
      hi  = longint'(t * (p + 1) + JOB_SLOTS + 4 + 2);
      age = jobs[tag].drop_at - jobs[tag].accept_at;
      if (jobs[tag].accept_at < 0 || jobs[tag].drop_at < 0) begin
        fail($sformatf("tag %0d: acceptance or drop not seen", tag));
      end else if (age < lo || age > hi) begin
        fail($sformatf(
             "tag %0d dropped %0d cycles after acceptance, window %0d to %0d", tag, age, lo, hi));
      end
    end
    t_host_q <= '0;
    t_gc_q <= '0;
    prescale_q <= 16'h1000;
    enc_ready_pct = 70;
    check_idle();
  endtask

  // every slot taken; a code disabled while its job waits for a slot is refused at acceptance
  task automatic phase_slots_full();
    int extra[$];
    int n;
    phase = "slots full";
    phase_id++;
    kill_status   = ST_ABORTED;
    enc_ready_pct = 100;
    for (int i = 0; i < JOB_SLOTS; i++) submit(i % 4 == 3, write_desc(new_tag(), 0, 0), MODE_HANG);
    n = 0;
    while (int'(status.jobs_active) != JOB_SLOTS && n < 20000) begin
      @(posedge i_clk);
      n++;
    end
    for (int i = 0; i < 6; i++) begin
      int tag;
      tag = new_tag();
      extra.push_back(tag);
      submit(0, write_desc(tag, 1, 1), MODE_NORMAL);
    end
    wait_cycles(1000);
    if (int'(status.jobs_active) != JOB_SLOTS) begin
      fail($sformatf("%0d jobs active with %0d slots", status.jobs_active, JOB_SLOTS));
    end
    code_en_q[1] <= 1'b0;
    foreach (extra[i]) jobs[extra[i]].verdict = ST_BAD_CODE;
    wait_cycles(2);
    flush();
    wait_all();
    foreach (extra[i]) begin
      if (jobs[extra[i]].cpl_status != ST_BAD_CODE) fail("job on a disabled code accepted");
    end
    code_en_q[1] <= 1'b1;
    wait_cycles(2);
    for (int i = 0; i < 10; i++) submit(i % 2, write_desc(new_tag(), 1, 1));
    wait_all();

    // with the encoder blocked on the job it is offered, aborted jobs behind it still leave
    // the queue and free their slots
    enc_ready_pct = 0;
    for (int i = 0; i < JOB_SLOTS; i++)
      submit(0, write_desc(new_tag(), 0, i == 0 ? 0 : 1), MODE_HANG);
    n = 0;
    while (int'(status.jobs_active) != JOB_SLOTS && n < 20000) begin
      @(posedge i_clk);
      n++;
    end
    abort_chan(NUM_CHANNELS'(2));
    n = 0;
    while (int'(status.jobs_active) != 1 && n < 30000) begin
      @(posedge i_clk);
      n++;
    end
    if (int'(status.jobs_active) != 1) fail("aborted jobs kept while the encoder is blocked");
    for (int i = 1; i < JOB_SLOTS; i++) submit(0, write_desc(new_tag(), 0, 1), MODE_HANG);
    n = 0;
    while (int'(status.jobs_active) != JOB_SLOTS && n < 20000) begin
      @(posedge i_clk);
      n++;
    end
    if (int'(status.jobs_active) != JOB_SLOTS) begin
      fail($sformatf("only %0d slots reused while the encoder is blocked", status.jobs_active));
    end
    flush();
    enc_ready_pct = 100;
    wait_all();
    enc_ready_pct = 70;
    check_idle();
  endtask

  // posts and allocations of every slot, for the reuse of killed jobs' slots
  longint post_at[JOB_SLOTS];
  longint alloc_at[JOB_SLOTS];
  int queue_reuses = 0;
  int stage_discards = 0;

  // cycles each slot has spent linked in a dispatch queue with its job killed
  int unlink_wait[JOB_SLOTS];
  int unlink_wait_max = 0;
  int unlinks = 0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (post_at[s]) post_at[s] = -1;
      foreach (alloc_at[s]) alloc_at[s] = -1;
      foreach (unlink_wait[s]) unlink_wait[s] = 0;
    end else begin
      if (post_valid) post_at[post_slot] = now;
      if (alloc_valid) alloc_at[alloc_slot] = now;
      if (dut.u_dispatch.enc_valid_r && dut.u_dispatch.enc_killed) stage_discards++;
      for (int s = 0; s < JOB_SLOTS; s++) begin
        if (dut.u_dispatch.linked_r[s] && dut.u_table.killed_r[s]) begin
          unlink_wait[s]++;
          if (unlink_wait[s] > unlink_wait_max) unlink_wait_max = unlink_wait[s];
          if (unlink_wait[s] == JOB_SLOTS + 2) begin
            fail($sformatf("slot %0d still linked %0d cycles after its kill", s, JOB_SLOTS + 2));
          end
        end else if (unlink_wait[s] != 0) begin
          unlinks++;
          unlink_wait[s] = 0;
        end
      end
    end
  end

  // The slot of a job killed while queued must be given out within the hold after its post,
  // however long the queue head waits. o_alloc_valid follows the acceptance by one cycle.
  task automatic expect_reuse(int slot, string what);
    int n;
    n = 0;
    while (post_at[slot] < 0 && n < 20000) begin
      @(posedge i_clk);
      n++;
    end
    if (post_at[slot] < 0) begin
      fail($sformatf("%s: slot %0d never posted", what, slot));
      return;
    end
    n = 0;
    while (alloc_at[slot] <= post_at[slot] && n < 4000) begin
      @(posedge i_clk);
      n++;
    end
    if (alloc_at[slot] <= post_at[slot]) begin
      fail($sformatf("%s: slot %0d not given out 4000 cycles after its post", what, slot));
    end else if (alloc_at[slot] - post_at[slot] > longint'(DRAIN_CYCLES + 8)) begin
      fail($sformatf("%s: slot %0d given out %0d cycles after its post, hold %0d", what, slot,
                     alloc_at[slot] - post_at[slot], DRAIN_CYCLES));
    end else begin
      queue_reuses++;
    end
  endtask

  function automatic int tag_in_slot(int slot);
    return int'(dut.u_table.tag_r[slot]);
  endfunction

  // Every slot is taken by a write job queued behind a head that the encoder never takes. Killed
  // jobs from the end and the middle of the write queue free their slots, a read and then a write
  // take the first, a write the second, and once the encoder takes jobs again the slots' new jobs
  // run once each and no killed job reaches the write stage.
  task automatic phase_queue_kill();
    int writes[$];
    int read_tag;
    int reuse_tag;
    int middle_tag;
    int middle_reuse_tag;
    int last_slot;
    int middle_slot;
    int n;
    phase = "queue kill";
    phase_id++;
    kill_status   = ST_ABORTED;
    enc_ready_pct = 0;
    rd_ready_pct  = 100;
    for (int i = 0; i < JOB_SLOTS; i++) begin
      int tag;
      tag = new_tag();
      writes.push_back(tag);
      submit(0, write_desc(tag, 0, 0));
    end
    n = 0;
    while (int'(status.jobs_active) != JOB_SLOTS && n < 20000) begin
      @(posedge i_clk);
      n++;
    end
    if (int'(status.jobs_active) != JOB_SLOTS) fail("slots not all taken by queued writes");
    wait_cycles(20);
    if (!enc_job_valid) fail("first write job not presented");
    read_tag = new_tag();
    submit(0, read_desc(read_tag, 1, 1));
    wait_cycles(400);
    if (int'(status.jobs_active) != JOB_SLOTS) fail("jobs active changed with every slot taken");

    // the last write, still queued, then the read in its slot
    last_slot = slot_of_tag(writes[JOB_SLOTS-1]);
    post_at[last_slot] = -1;
    abort_tag(writes[JOB_SLOTS-1]);
    expect_reuse(last_slot, "write killed at the queue tail");
    if (tag_in_slot(last_slot) != read_tag) fail("the freed slot went to another job");
    n = 0;
    while (!jobs[read_tag].completed && n < 4000) begin
      @(posedge i_clk);
      n++;
    end
    if (!jobs[read_tag].completed) fail("read in a freed slot never completed");

    // the same slot again, now for a write queued behind its own stale entry
    post_at[last_slot] = -1;
    reuse_tag = new_tag();
    submit(0, write_desc(reuse_tag, 0, 1));
    expect_reuse(last_slot, "slot of a completed read");
    if (tag_in_slot(last_slot) != reuse_tag) fail("the freed slot went to another job");

    // a write in the middle of the queue, and a write in its slot
    middle_tag = writes[JOB_SLOTS/2];
    middle_slot = slot_of_tag(middle_tag);
    post_at[middle_slot] = -1;
    abort_tag(middle_tag);
    middle_reuse_tag = new_tag();
    submit(0, write_desc(middle_reuse_tag, 0, 1));
    expect_reuse(middle_slot, "write killed in the middle of the queue");
    if (tag_in_slot(middle_slot) != middle_reuse_tag) fail("the freed slot went to another job");
    if (jobs[writes[0]].handed) fail("queue head handed while the encoder was stalled");

    stage_discards = 0;
    enc_ready_pct = 100;
    wait_all();
    if (stage_discards != 0) fail($sformatf("%0d killed jobs reached the write stage", stage_discards));
    foreach (writes[i]) begin
      if (i != JOB_SLOTS / 2 && i != JOB_SLOTS - 1 && jobs[writes[i]].cpl_status != ST_OK) begin
        fail($sformatf("tag %0d completed %0d", writes[i], jobs[writes[i]].cpl_status));
      end
    end
    if (!jobs[reuse_tag].handed || jobs[reuse_tag].cpl_status != ST_OK ||
        !jobs[middle_reuse_tag].handed || jobs[middle_reuse_tag].cpl_status != ST_OK) begin
      fail("a job in a reused slot did not run");
    end
    enc_ready_pct = 70;
    rd_ready_pct  = 0;
    check_idle();
  endtask

  task automatic wait_active(int count, int limit, output bit reached);
    int n;
    n = 0;
    while (int'(status.jobs_active) != count && n < limit) begin
      @(posedge i_clk);
      n++;
    end
    reached = (int'(status.jobs_active) == count);
  endtask

  task automatic wait_completed(int tags[$], int limit, output bit all_done);
    int n;
    n = 0;
    all_done = 1'b0;
    while (!all_done && n < limit) begin
      all_done = 1'b1;
      foreach (tags[i]) if (!jobs[tags[i]].completed) all_done = 1'b0;
      if (!all_done) begin
        @(posedge i_clk);
        n++;
      end
    end
  endtask

  function automatic bit tag_listed(int tags[$], int tag);
    foreach (tags[i]) if (tags[i] == tag) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void check_order(string what, int seen[$], int expected[$]);
    if (seen.size() != expected.size()) begin
      fail($sformatf("%s: %0d jobs handed, %0d expected", what, seen.size(), expected.size()));
      return;
    end
    foreach (expected[i]) begin
      if (seen[i] != expected[i]) begin
        fail($sformatf("%s: job %0d in order is tag %0d, expected %0d", what, i, seen[i],
                       expected[i]));
        return;
      end
    end
  endfunction

  // The encoder stalls on a presented write with live writes queued behind it. Rounds of writes
  // on random channels are accepted and aborted, 3 x JOB_SLOTS of them in all, and each round must
  // be accepted in full. A read on an idle channel submitted after them must reach the read path.
  // Kills at the head, in the middle and at the tail of both queues then leave the survivors in
  // acceptance order, and a flush of both queues leaves them empty and working.
  task automatic phase_stalled_aborts();
    int live[$];
    int reads[$];
    int round_tags[$];
    int killed[$];
    int expect_writes[$];
    int expect_reads[$];
    int read_tag;
    int round_size;
    int enc_mark;
    int rd_mark;
    int n;
    bit ok;
    bit stalled;
    phase = "stalled aborts";
    phase_id++;
    kill_status   = ST_ABORTED;
    enc_ready_pct = 0;
    rd_ready_pct  = 0;
    for (int i = 0; i < 8; i++) begin
      int tag;
      tag = new_tag();
      live.push_back(tag);
      submit(0, write_desc(tag, 0, 0));
    end
    wait_active(8, 4000, ok);
    if (!ok || !enc_job_valid) fail("stalled writes not accepted and presented");

    // rounds of aborted writes behind the stalled head
    round_size = JOB_SLOTS / 4;
    stalled = 1'b0;
    for (int r = 0; r < 12 && !stalled; r++) begin
      round_tags.delete();
      for (int i = 0; i < round_size; i++) begin
        int tag;
        tag = new_tag();
        round_tags.push_back(tag);
        submit(0, write_desc(tag, 1, $urandom_range(NUM_CHANNELS - 1)));
      end
      wait_active(8 + round_size, 4000, ok);
      if (!ok) begin
        fail($sformatf("round %0d: %0d jobs active, %0d expected, after %0d aborts", r,
                       status.jobs_active, 8 + round_size, r * round_size));
        stalled = 1'b1;
        continue;
      end
      abort_tags(round_tags);
      wait_completed(round_tags, 4000, ok);
      if (!ok) fail($sformatf("round %0d: aborted jobs not completed", r));
      wait_active(8, 2000, ok);
      if (!ok) fail($sformatf("round %0d: %0d jobs active after the aborts", r, status.jobs_active));
    end
    if (jobs[live[0]].handed) fail("stalled write handed");

    // a read for an idle channel behind the aborted writes
    rd_ready_pct = 100;
    read_tag = new_tag();
    submit(0, read_desc(read_tag, 1, 1));
    n = 0;
    while (!jobs[read_tag].handed && n < 2000) begin
      @(posedge i_clk);
      n++;
    end
    if (!jobs[read_tag].handed) fail("read behind aborted writes not handed to the read path");
    round_tags = '{read_tag};
    wait_completed(round_tags, 2000, ok);
    if (!ok) fail("read behind aborted writes not completed");

    // the stall is only undone by a flush, after which the rest of the phase has nothing to use
    if (stalled || !ok) begin
      flush_all();
      wait_all();
      enc_ready_pct = 70;
      rd_ready_pct  = 0;
      check_idle();
      return;
    end

    // kills at the head, in the middle and at the tail of both queues, two of them adjacent
    rd_ready_pct = 0;
    for (int i = 0; i < 8; i++) begin
      int tag;
      tag = new_tag();
      live.push_back(tag);
      submit(0, write_desc(tag, 0, $urandom_range(NUM_CHANNELS - 1)));
      tag = new_tag();
      reads.push_back(tag);
      submit(0, read_desc(tag, 1, $urandom_range(NUM_CHANNELS - 1)));
    end
    wait_active(24, 4000, ok);
    wait_cycles(20);
    if (!ok || !rd_job_valid) fail("queued writes and reads not accepted and presented");
    killed = '{live[1], live[4], live[5], live[15], reads[1], reads[4], reads[7]};
    abort_tags(killed);
    wait_completed(killed, 4000, ok);
    if (!ok) fail("jobs killed in their queues not completed");
    for (int i = 0; i < 3; i++) begin
      int tag;
      tag = new_tag();
      live.push_back(tag);
      submit(0, write_desc(tag, 0, 1));
      tag = new_tag();
      reads.push_back(tag);
      submit(0, read_desc(tag, 1, NUM_CHANNELS - 1));
    end
    wait_active(23, 4000, ok);
    if (!ok) fail($sformatf("%0d jobs active after the kills, 23 expected", status.jobs_active));
    foreach (live[i]) if (!tag_listed(killed, live[i])) expect_writes.push_back(live[i]);
    foreach (reads[i]) if (!tag_listed(killed, reads[i])) expect_reads.push_back(reads[i]);
    enc_mark = enc_order.size();
    rd_mark = rd_order.size();
    enc_ready_pct = 100;
    rd_ready_pct = 100;
    wait_all();
    check_order("writes after kills", enc_order[enc_mark:$], expect_writes);
    check_order("reads after kills", rd_order[rd_mark:$], expect_reads);
    foreach (expect_writes[i]) begin
      if (jobs[expect_writes[i]].cpl_status != ST_OK) fail($sformatf("tag %0d did not run",
                                                                      expect_writes[i]));
    end

    // a flush of both queues, then both in use again
    enc_ready_pct = 0;
    rd_ready_pct  = 0;
    for (int i = 0; i < 10; i++) begin
      submit(0, write_desc(new_tag(), 0, $urandom_range(NUM_CHANNELS - 1)));
      if (i % 2 == 0) submit(0, read_desc(new_tag(), 1, $urandom_range(NUM_CHANNELS - 1)));
    end
    wait_active(15, 4000, ok);
    if (!ok) fail("jobs before the flush not accepted");
    flush();
    wait_all();
    expect_writes.delete();
    expect_reads.delete();
    for (int i = 0; i < 6; i++) begin
      int tag;
      tag = new_tag();
      expect_writes.push_back(tag);
      submit(0, write_desc(tag, 0, i % NUM_CHANNELS));
      tag = new_tag();
      expect_reads.push_back(tag);
      submit(0, read_desc(tag, 1, i % NUM_CHANNELS));
    end
    wait_active(12, 4000, ok);
    if (!ok) fail("jobs after the flush not accepted");
    enc_mark = enc_order.size();
    rd_mark = rd_order.size();
    enc_ready_pct = 100;
    rd_ready_pct = 100;
    wait_all();
    check_order("writes after a flush", enc_order[enc_mark:$], expect_writes);
    check_order("reads after a flush", rd_order[rd_mark:$], expect_reads);

    enc_ready_pct = 70;
    rd_ready_pct  = 0;
    check_idle();
  endtask

  // acceptance order of live jobs, by tag
  int accept_index[int];
  int accepts = 0;
  int last_accept_tag = -1;

  always @(posedge i_clk) begin
    if (i_rst_n && dut.u_table.accept && dut.u_table.acc_good) begin
      accept_index[int'(dut.u_table.i_acc_desc.tag)] = accepts;
      accepts++;
      last_accept_tag = int'(dut.u_table.i_acc_desc.tag);
    end
  end

  function automatic void check_accept_order(string what, int handed[$]);
    int last;
    last = -1;
    foreach (handed[i]) begin
      if (accept_index[handed[i]] <= last) begin
        fail($sformatf("%s: tag %0d handed out of acceptance order", what, handed[i]));
        return;
      end
      last = accept_index[handed[i]];
    end
  endfunction

  // Jobs of both kinds arrive quickly while a second process aborts the head of a queue, an entry
  // a few places behind it, the tail, the job just accepted or an earlier one, so that pushes,
  // pops and unlinks of one queue meet in the same cycle. Survivors must leave in acceptance
  // order. The consumers stall in stretches, so the queues grow long, and most aborts are given
  // while the queues drain, so that their entries are unlinked between pops.
  bit stress_on;
  int stress_kill_pct;

  // same-cycle list cases met in one stress run, per queue
  bit stress_count_on;
  int stress_skip_next[2];
  int stress_tail_push[2];
  int stress_unlink_emptied[2];
  int stress_head_push[2];
  int stress_pop_unlink[2];

  task automatic stress_stalls(int ready_pct);
    while (stress_on) begin
      int stretch;
      enc_ready_pct = (enc_ready_pct == 0) ? ready_pct : 0;
      rd_ready_pct  = enc_ready_pct;
      stretch = $urandom_range(20, 80);
      for (int i = 0; i < stretch && stress_on; i++) @(posedge i_clk);
    end
  endtask

  task automatic stress_counter();
    while (stress_count_on) begin
      @(negedge i_clk);
      for (int q = 0; q < 2; q++) begin
        bit unlink_head;
        unlink_head = dut.u_dispatch.unlink[q] &&
            (dut.u_dispatch.pick_slot_r == dut.u_dispatch.head_r[q]);
        if (dut.u_dispatch.skip_next[q]) stress_skip_next[q]++;
        if (dut.u_dispatch.tail_gone[q] && dut.u_dispatch.push[q]) stress_tail_push[q]++;
        if (dut.u_dispatch.emptied[q] && !dut.u_dispatch.pop[q]) stress_unlink_emptied[q]++;
        if (unlink_head && dut.u_dispatch.push[q]) stress_head_push[q]++;
        if (dut.u_dispatch.pop[q] && dut.u_dispatch.unlink[q]) stress_pop_unlink[q]++;
      end
    end
  endtask

  localparam int STRESS_CASE_MIN = 1;

  function automatic void check_stress_case(string name, int counts[2]);
    $display("  %s: write %0d, read %0d", name, counts[0], counts[1]);
    if (counts[0] + counts[1] < STRESS_CASE_MIN) begin
      fail($sformatf("%s met %0d times, fewer than %0d", name, counts[0] + counts[1],
                     STRESS_CASE_MIN));
    end
  endfunction

  function automatic void check_stress_counts();
    $display("same-cycle list cases of the queue stress");
    check_stress_case("pop with unlink of the entry behind the head", stress_skip_next);
    check_stress_case("push with unlink of the tail", stress_tail_push);
    check_stress_case("list emptied by an unlink", stress_unlink_emptied);
    check_stress_case("push with unlink of the head", stress_head_push);
    check_stress_case("pop with unlink", stress_pop_unlink);
  endfunction

  task automatic stress_killer();
    while (stress_on) begin
      cel_abort_cmd_t cmd;
      int tag;
      int q;
      int slot;
      int kill_pct;
      cmd = '0;
      tag = -1;
      q = $urandom_range(1);
      kill_pct = (enc_ready_pct == 0) ? stress_kill_pct / 2 : stress_kill_pct;
      if ($urandom_range(99) < kill_pct) begin
        slot = int'(dut.u_dispatch.head_r[q]);
        case ($urandom_range(4))
          0: if (dut.u_dispatch.any_r[q]) tag = tag_in_slot(slot);
          1: begin
            int depth;
            depth = $urandom_range(1, 6);
            for (int k = 0; k < depth && slot != int'(dut.u_dispatch.tail_r[q]); k++) begin
              slot = int'(dut.u_dispatch.next_r[slot]);
            end
            if (dut.u_dispatch.any_r[q] && dut.u_dispatch.linked_r[slot]) tag = tag_in_slot(slot);
          end
          2: begin
            slot = int'(dut.u_dispatch.tail_r[q]);
            if (dut.u_dispatch.any_r[q]) tag = tag_in_slot(slot);
          end
          3: tag = last_accept_tag;
          default: tag = next_tag - 1 - $urandom_range(20);
        endcase
      end
      if (tag > 0 && jobs.exists(tag) && !jobs[tag].completed) begin
        cmd.abort_tag = 1'b1;
        cmd.tag = 16'(tag);
        jobs[tag].abortable = 1'b1;
      end
      abort_q <= cmd;
      @(posedge i_clk);
    end
    abort_q <= '0;
  endtask

  task automatic phase_queue_stress(int n, int ready_pct, int kill_pct);
    int enc_mark;
    int rd_mark;
    int handed[$];
    phase = "queue stress";
    phase_id++;
    kill_status   = ST_ABORTED;
    mem.lat_min   = 2;
    mem.lat_max   = 6;
    enc_ready_pct = ready_pct;
    rd_ready_pct  = ready_pct;
    stress_kill_pct = kill_pct;
    enc_start_max = 8;
    enc_run_max   = 8;
    enc_mark = enc_order.size();
    rd_mark = rd_order.size();
    foreach (stress_skip_next[q]) begin
      stress_skip_next[q] = 0;
      stress_tail_push[q] = 0;
      stress_unlink_emptied[q] = 0;
      stress_head_push[q] = 0;
      stress_pop_unlink[q] = 0;
    end
    stress_on = 1'b1;
    stress_count_on = 1'b1;
    fork
      stress_killer();
      stress_stalls(ready_pct);
      stress_counter();
    join_none
    for (int i = 0; i < n; i++) begin
      int tag;
      tag = new_tag();
      if ($urandom_range(1) == 0) begin
        submit($urandom_range(1), write_desc(tag, 0, $urandom_range(NUM_CHANNELS - 1)));
      end else begin
        submit($urandom_range(1), read_desc(tag, 1, $urandom_range(NUM_CHANNELS - 1)));
      end
    end
    wait_cycles(200);
    stress_on = 1'b0;
    wait_cycles(2);
    enc_ready_pct = 100;
    rd_ready_pct  = 100;
    wait_all();
    stress_count_on = 1'b0;
    check_stress_counts();
    handed = enc_order[enc_mark:$];
    check_accept_order("writes", handed);
    handed = rd_order[rd_mark:$];
    check_accept_order("reads", handed);
    mem.lat_min   = 100;
    mem.lat_max   = 200;
    enc_ready_pct = 70;
    rd_ready_pct  = 0;
    enc_start_max = 60;
    enc_run_max   = 120;
    check_idle();
  endtask

  // a full completion ring stalls the writer until firmware moves the head
  task automatic phase_cq_full();
    int writes0;
    int n;
    bit got;
    phase = "cq full";
    phase_id++;
    cq_pause = 1'b1;
    wait_cycles(2);
    writes0 = cq_writes;
    for (int i = 0; i < cq_size() + 3; i++) submit(i % 2, write_desc(new_tag(), 0, 0));
    wait_cycles(4000);
    if (cq_writes - writes0 != cq_size() - 1) begin
      fail($sformatf("%0d entries written into a ring of %0d", cq_writes - writes0, cq_size()));
    end
    consume_one(got);
    if (!got) fail("no entry to read in a full ring");
    cq_head_q <= 16'(cq_consumed_lin % longint'(cq_size()));
    n = 0;
    @(posedge i_clk);
    while (!awvalid && n < 50) begin
      @(posedge i_clk);
      n++;
    end
    // n counts the clock edges from the head update to the one that raises awvalid
    $display("completion address %0d cycles after the head update", n);
    if (n != 4) fail($sformatf("completion address %0d cycles after the head update", n));
    cq_pause = 1'b0;
    wait_all();
    check_idle();
  endtask

  // one job per 100 cycles or better with 100 to 200 cycles of memory latency
  task automatic phase_throughput(int n);
    longint t0;
    longint cycles;
    phase = "throughput";
    phase_id++;
    enc_ready_pct = 100;
    enc_start_max = 0;
    enc_run_max   = 0;
    host_en_q <= 1'b0;
    @(posedge i_clk);
    for (int i = 0; i < n; i++) submit(0, write_desc(new_tag(), 0, 0));
    t0 = now;
    host_en_q <= 1'b1;
    wait_all();
    cycles = now - t0;
    $display("throughput: %0d jobs in %0d cycles, %0d cycles per job", n, cycles,
             cycles / longint'(n));
    if (cycles > longint'(n) * 100) fail("below one job per 100 cycles");
    enc_ready_pct = 70;
    enc_start_max = 60;
    enc_run_max   = 120;
    check_idle();
  endtask

  initial begin
    trace = $test$plusargs("trace");
    for (int c = 0; c < NUM_CODES; c++) begin
      dims_q[c].mb = 5'd8;
      dims_q[c].nb = 8'd160;
      dims_q[c].count = 10'd600;
    end
    dims_q[1].mb = 5'd9;
    dims_q[1].nb = 8'd140;
    dims_q[2].mb = 5'd8;
    dims_q[2].nb = 8'd137;
    dims_q[4].mb = 5'd16;
    dims_q[4].nb = 8'd144;
    code_en_q = 8'b0001_0111;
    host_base_q = HSQ_BASE;
    gc_base_q = GSQ_BASE + 64'hFC0;
    cq_base_q = CQ_BASE;
    mem.log_writes = 1'b1;
    mem.lat_min = 100;
    mem.lat_max = 200;
    wait_cycles(5);

    new_config(3, 3, 3, 0);
    cq_consume_pct = 40;
    phase_basic(60);

    // the guard state starts afresh after reset
    cq_consume_pct = 100;
    new_config(6, 6, 5, 16);
    phase_guard(8, 40, 12);
    new_config(6, 6, 5, 16);
    phase_guard(3, 20, 10);
    new_config(6, 6, 5, 16);
    phase_guard(0, 10, 12);
    new_config(6, 6, 5, 16);
    phase_guard(1, 6, 20);
    guard_q <= 8'd8;

    new_config(2, 2, 2, 32);
    cq_consume_pct = 30;
    cq_head_delay  = 40;
    phase_basic(50);
    cq_head_delay  = 0;
    cq_consume_pct = 100;
    phase_cq_full();
    phase_timeout_congested();

    new_config(4, 4, 4, 0);
    phase_checks();

    new_config(5, 5, 6, 0);
    phase_abort_fixed();
    phase_abort_pairs();
    phase_abort_race(120);
    phase_abort_meets_done();
    phase_ecc();
    phase_timeout();
    phase_fetch_error();
    phase_cpl_error();
    phase_read_path(60);
    phase_reset();

    new_config(8, 4, 8, 16);
    phase_throughput(200);
    phase_timeout_precise();

    new_config(9, 9, 6, 0);
    phase_slots_full();
    phase_queue_kill();
    phase_stalled_aborts();
    phase_queue_stress(1000, 40, 30);
    phase_queue_stress(1500, 20, 70);
    phase_queue_stress(1500, 90, 90);

    if (mem.errors != 0) fail($sformatf("%0d protocol errors in the memory model", mem.errors));
    $display("jobs %0d, completion writes %0d, drops %0d (%0d late), in-use increments %0d",
             next_tag - 1, cq_writes, unit_drops, late_drops, inuse_incs);
    $display("drops timed against their command: %0d", drops_checked);
    $display("slot holds %0d, allocations checked against them %0d", drain_posts, drained_allocs);
    $display("queue entries unlinked %0d, longest wait %0d cycles", unlinks, unlink_wait_max);
    if (unlinks < 2 * JOB_SLOTS) fail("few queue entries unlinked");
    if (drain_posts < 100 || drained_allocs < 100) fail("few slot holds or allocations checked");
    if (drops_checked < 50) fail("few drops timed against their command");
    if (queue_reuses != 3) fail($sformatf("%0d of 3 slots of queued killed jobs reused", queue_reuses));
    if (errors == 0) $display("PASS: job_mgr, %0d completions checked for their end events", end_checks);
    else $display("FAIL: job_mgr: %0d errors", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

  initial begin
    #2000000;
    $display("FAIL: job_mgr: timeout in phase %s", phase);
    $fatal(1);
  end

endmodule
