module cel_tb_top;

  import cel_pkg::*;
  import cel_tb_pkg::*;

  localparam longint unsigned MAX_CYCLES = 3_000_000;

  // the tracker runs read many more pages than the other tests, so they raise the limit
  longint unsigned max_cycles = MAX_CYCLES;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // apb
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic pready;
  logic [APB_DATA_W-1:0] prdata;
  logic pslverr;
  logic irq;

  // axi4
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_awlock;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_arlock;
  logic axi_rvalid;
  logic axi_rready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;

  // channels
  logic [NUM_CHANNELS-1:0] rreq_valid;
  logic [NUM_CHANNELS-1:0] rreq_ready;
  logic [NUM_CHANNELS-1:0][REQ_ID_W-1:0] rreq_id;
  logic [NUM_CHANNELS-1:0][DIE_W-1:0] rreq_die;
  logic [NUM_CHANNELS-1:0][31:0] rreq_page;
  logic [NUM_CHANNELS-1:0][OFFSET_W-1:0] rreq_offset;
  logic [NUM_CHANNELS-1:0][SOFT_W-1:0] rreq_soft;
  logic [NUM_CHANNELS-1:0] rd_tvalid;
  logic [NUM_CHANNELS-1:0] rd_tready;
  logic [NUM_CHANNELS-1:0][CHAN_DATA_W-1:0] rd_tdata;
  logic [NUM_CHANNELS-1:0] rd_tlast;
  logic [NUM_CHANNELS-1:0][REQ_ID_W-1:0] rd_tid;
  logic [NUM_CHANNELS-1:0][RD_USER_W-1:0] rd_tuser;
  logic [NUM_CHANNELS-1:0] wr_tvalid;
  logic [NUM_CHANNELS-1:0] wr_tready;
  logic [NUM_CHANNELS-1:0][CHAN_DATA_W-1:0] wr_tdata;
  logic [NUM_CHANNELS-1:0][CHAN_KEEP_W-1:0] wr_tkeep;
  logic [NUM_CHANNELS-1:0] wr_tlast;
  logic [NUM_CHANNELS-1:0][WR_USER_W-1:0] wr_tuser;

  cel_top u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .o_irq        (irq),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pstrb      (pstrb),
      .i_pprot      (pprot),
      .o_pready     (pready),
      .o_prdata     (prdata),
      .o_pslverr    (pslverr),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(axi_awready),
      .o_axi_awid   (axi_awid),
      .o_axi_awaddr (axi_awaddr),
      .o_axi_awlen  (axi_awlen),
      .o_axi_awsize (axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_awcache(axi_awcache),
      .o_axi_awprot (axi_awprot),
      .o_axi_awlock (axi_awlock),
      .o_axi_wvalid (axi_wvalid),
      .i_axi_wready (axi_wready),
      .o_axi_wdata  (axi_wdata),
      .o_axi_wstrb  (axi_wstrb),
      .o_axi_wlast  (axi_wlast),
      .i_axi_bvalid (axi_bvalid),
      .o_axi_bready (axi_bready),
      .i_axi_bid    (axi_bid),
      .i_axi_bresp  (axi_bresp),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(axi_arready),
      .o_axi_arid   (axi_arid),
      .o_axi_araddr (axi_araddr),
      .o_axi_arlen  (axi_arlen),
      .o_axi_arsize (axi_arsize),
      .o_axi_arburst(axi_arburst),
      .o_axi_arcache(axi_arcache),
      .o_axi_arprot (axi_arprot),
      .o_axi_arlock (axi_arlock),
      .i_axi_rvalid (axi_rvalid),
      .o_axi_rready (axi_rready),
      .i_axi_rid    (axi_rid),
      .i_axi_rdata  (axi_rdata),
      .i_axi_rresp  (axi_rresp),
      .i_axi_rlast  (axi_rlast),
      .o_rreq_valid (rreq_valid),
      .i_rreq_ready (rreq_ready),
      .o_rreq_id    (rreq_id),
      .o_rreq_die   (rreq_die),
      .o_rreq_page  (rreq_page),
      .o_rreq_offset(rreq_offset),
      .o_rreq_soft  (rreq_soft),
      .i_rd_tvalid  (rd_tvalid),
      .o_rd_tready  (rd_tready),
      .i_rd_tdata   (rd_tdata),
      .i_rd_tlast   (rd_tlast),
      .i_rd_tid     (rd_tid),
      .i_rd_tuser   (rd_tuser),
      .o_wr_tvalid  (wr_tvalid),
      .i_wr_tready  (wr_tready),
      .o_wr_tdata   (wr_tdata),
      .o_wr_tkeep   (wr_tkeep),
      .o_wr_tlast   (wr_tlast),
      .o_wr_tuser   (wr_tuser)
  );

  cel_tb_apb u_apb (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .o_psel   (psel),
      .o_penable(penable),
      .o_pwrite (pwrite),
      .o_paddr  (paddr),
      .o_pwdata (pwdata),
      .o_pstrb  (pstrb),
      .o_pprot  (pprot),
      .i_pready (pready),
      .i_prdata (prdata),
      .i_pslverr(pslverr)
  );

  cel_tb_axi_mem u_mem (
      .i_clk    (clk),
      .i_rst_n  (rst_n),
      .i_awvalid(axi_awvalid),
      .o_awready(axi_awready),
      .i_awid   (axi_awid),
      .i_awaddr (axi_awaddr),
      .i_awlen  (axi_awlen),
      .i_awsize (axi_awsize),
      .i_awburst(axi_awburst),
      .i_wvalid (axi_wvalid),
      .o_wready (axi_wready),
      .i_wdata  (axi_wdata),
      .i_wstrb  (axi_wstrb),
      .i_wlast  (axi_wlast),
      .o_bvalid (axi_bvalid),
      .i_bready (axi_bready),
      .o_bid    (axi_bid),
      .o_bresp  (axi_bresp),
      .i_arvalid(axi_arvalid),
      .o_arready(axi_arready),
      .i_arid   (axi_arid),
      .i_araddr (axi_araddr),
      .i_arlen  (axi_arlen),
      .i_arsize (axi_arsize),
      .i_arburst(axi_arburst),
      .o_rvalid (axi_rvalid),
      .i_rready (axi_rready),
      .o_rid    (axi_rid),
      .o_rdata  (axi_rdata),
      .o_rresp  (axi_rresp),
      .o_rlast  (axi_rlast)
  );

  cel_tb_fb_fault u_fb_fault (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  cel_tb_t2_fault u_t2_fault (
      .i_clk  (clk),
      .i_rst_n(rst_n)
  );

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : gen_chan
    cel_tb_chan_seq #(
        .CHANNEL(c)
    ) u_seq (
        .i_clk        (clk),
        .i_rst_n      (rst_n),
        .i_rreq_valid (rreq_valid[c]),
        .o_rreq_ready (rreq_ready[c]),
        .i_rreq_id    (rreq_id[c]),
        .i_rreq_die   (rreq_die[c]),
        .i_rreq_page  (rreq_page[c]),
        .i_rreq_offset(rreq_offset[c]),
        .i_rreq_soft  (rreq_soft[c]),
        .o_rd_tvalid  (rd_tvalid[c]),
        .i_rd_tready  (rd_tready[c]),
        .o_rd_tdata   (rd_tdata[c]),
        .o_rd_tlast   (rd_tlast[c]),
        .o_rd_tid     (rd_tid[c]),
        .o_rd_tuser   (rd_tuser[c]),
        .i_wr_tvalid  (wr_tvalid[c]),
        .o_wr_tready  (wr_tready[c]),
        .i_wr_tdata   (wr_tdata[c]),
        .i_wr_tkeep   (wr_tkeep[c]),
        .i_wr_tlast   (wr_tlast[c]),
        .i_wr_tuser   (wr_tuser[c])
    );
  end

  cel_tb_cov u_cov (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_irq        (irq),
      .i_psel       (psel),
      .i_penable    (penable),
      .i_pwrite     (pwrite),
      .i_paddr      (paddr),
      .i_pwdata     (pwdata),
      .i_pready     (pready),
      .i_prdata     (prdata),
      .i_pslverr    (pslverr),
      .i_arvalid    (axi_arvalid),
      .i_arready    (axi_arready),
      .i_arid       (axi_arid),
      .i_araddr     (axi_araddr),
      .i_awvalid    (axi_awvalid),
      .i_awready    (axi_awready),
      .i_awid       (axi_awid),
      .i_awaddr     (axi_awaddr),
      .i_wvalid     (axi_wvalid),
      .i_wready     (axi_wready),
      .i_rvalid     (axi_rvalid),
      .i_rready     (axi_rready),
      .i_rid        (axi_rid),
      .i_rresp      (axi_rresp),
      .i_rlast      (axi_rlast),
      .i_bvalid     (axi_bvalid),
      .i_bready     (axi_bready),
      .i_bid        (axi_bid),
      .i_bresp      (axi_bresp),
      .i_rreq_valid (rreq_valid),
      .i_rreq_ready (rreq_ready),
      .i_rreq_id    (rreq_id),
      .i_rreq_die   (rreq_die),
      .i_rreq_page  (rreq_page),
      .i_rreq_offset(rreq_offset),
      .i_rreq_soft  (rreq_soft),
      .i_rd_tvalid  (rd_tvalid),
      .i_rd_tready  (rd_tready),
      .i_rd_tlast   (rd_tlast),
      .i_rd_tid     (rd_tid),
      .i_wr_tvalid  (wr_tvalid),
      .i_wr_tready  (wr_tready)
  );

  // environment
  string test_name;
  string cases_dir;
  string enc_log;
  string nand_log;
  string job_log;
  int seed;
  bit test_done = 0;

  initial begin
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("CASES=%s", cases_dir)) cases_dir = "dv/tests/cases";
    if (!$value$plusargs("ENC_LOG=%s", enc_log)) enc_log = "";
    cfg = new;
    mem = new;
    sb  = new;
    rng = new(longint'(seed));
    for (int c = 0; c < NUM_CHANNELS; c++) flash[c] = new(c, longint'(seed));
    sb.memory = mem;
    for (int c = 0; c < NUM_CHANNELS; c++) sb.nands[c] = flash[c];
    foreach (chan_reset_cycle[c]) chan_reset_cycle[c] = 0;
    if ($value$plusargs("NAND_LOG=%s", nand_log)) begin
      automatic int fd = $fopen(nand_log, "w");
      for (int c = 0; c < NUM_CHANNELS; c++) flash[c].fd_log = fd;
    end
    if ($value$plusargs("JOB_LOG=%s", job_log)) begin
      job_fd = $fopen(job_log, "w");
      $fwrite(job_fd, "seed %0d\nbuild z %0d channels %0d frames %0d t1 %0d\ndelta %0d\n", seed, Z,
              NUM_CHANNELS, FRAMES_PER_SECTOR, NUM_T1, cfg.soft_delta);
    end
  end

  // trace of one channel and the bus for failure reports
  int trace_from = -1;
  int trace_to = -1;
  int trace_chan = 0;

  initial begin
    void'($value$plusargs("TRACE_FROM=%d", trace_from));
    void'($value$plusargs("TRACE_TO=%d", trace_to));
    void'($value$plusargs("TRACE_CHAN=%d", trace_chan));
  end

  always @(posedge clk) begin
    if (trace_from >= 0 && cycle >= trace_from && cycle <= trace_to)
      $display(
          "[%0d] rst %b ch%0d valid %b ready %b last %b keep %02x user %h data %h | ar %b%b aw %b%b w %b%b r %b%b b %b%b | apb %b%b%b %h",
          cycle,
          rst_n,
          trace_chan,
          wr_tvalid[trace_chan],
          wr_tready[trace_chan],
          wr_tlast[trace_chan],
          wr_tkeep[trace_chan],
          wr_tuser[trace_chan],
          wr_tdata[trace_chan],
          axi_arvalid,
          axi_arready,
          axi_awvalid,
          axi_awready,
          axi_wvalid,
          axi_wready,
          axi_rvalid,
          axi_rready,
          axi_bvalid,
          axi_bready,
          psel,
          penable,
          pready,
          paddr
      );
    cycle <= cycle + 1;
    if (errors >= max_errors && !test_done) begin
      test_done = 1;
      $display("FAIL: tb-%s: %0d errors, stopped", test_name, errors);
      $fatal(1);
    end
  end

  initial begin
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    repeat (max_cycles) @(posedge clk);
    $display("FAIL: tb-%s: no end after %0d cycles", test_name, max_cycles);
    $fatal(1);
  end

  // firmware state
  cel_tb_code codes[string];
  cel_tb_code slot_code[NUM_CODES];
  longint unsigned sq_base[2];
  int sq_log2[2];
  int sq_tail[2];
  int sq_head[2];
  int sq_published[2];
  longint unsigned cq_base;
  int cq_log2;
  int cq_head;
  bit cq_phase;
  bit cq_active = 0;
  bit cq_dirty = 0;
  int cq_lag = 0;
  int cq_released = 0;
  int cq_fill_max = 0;
  int unsigned next_tag = 1;
  int unsigned next_page = 1;
  int doorbells = 0;

  function automatic logic [15:0] sq_reg(int ring, logic [15:0] offset);
    return (ring == RING_HOST ? REG_HSQ_BASE : REG_GSQ_BASE) + offset;
  endfunction

  function automatic logic [15:0] code_dims_reg(int id);
    return REG_CODE_DIMS + 16'(32 * id);
  endfunction

  function automatic logic [15:0] code_ctrl_reg(int id);
    return REG_CODE_CTRL + 16'(32 * id);
  endfunction

  function automatic logic [15:0] code_entry_reg(int id, int entry);
    return REG_CODE_ENTRY + 16'(4096 * id + 4 * entry);
  endfunction

  // completion ring poller, one entry per cycle
  always @(posedge clk) begin
    if (rst_n && cq_active) begin
      automatic longint unsigned addr = cq_base + 64'(cq_head) * CPL_BYTES;
      bit [CPL_W-1:0] entry;
      for (int b = 0; b < CPL_BYTES; b++) entry[b*8+:8] = mem.read_byte(addr + b);
      if (entry[24] == cq_phase) begin
        if ((cq_head + 1) % (1 << cq_log2) == cq_released)
          tb_error($sformatf(
                   "completion written to slot %0d of a full ring, head %0d", cq_head, cq_released
                   ));
        sb.completion(entry);
        u_cov.completion(entry);
        if ((cq_head + (1 << cq_log2) - cq_released) % (1 << cq_log2) + 1 > cq_fill_max)
          cq_fill_max = (cq_head + (1 << cq_log2) - cq_released) % (1 << cq_log2) + 1;
        cq_head = (cq_head + 1) % (1 << cq_log2);
        if (cq_head == 0) cq_phase = ~cq_phase;
        cq_dirty = 1;
      end
    end
  end

  initial begin : cq_head_writer
    forever begin
      @(posedge clk);
      if (rst_n && cq_active && cq_dirty) begin
        int head;
        bit slverr;
        repeat (cq_lag) @(posedge clk);
        head = cq_head;
        cq_dirty = 0;
        if (rst_n && cq_active) begin
          u_apb.write(REG_CQ_HEAD, 32'(head), slverr);
          if (slverr && rst_n) tb_error("cq head write ended with pslverr");
          if (!slverr) cq_released = head;
        end
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  // reset for a number of cycles; the last edge releases it
  task automatic apply_reset(int count);
    rst_n <= 1'b0;
    cq_active = 0;
    cq_dirty  = 0;
    repeat (count) @(posedge clk);
    if (sb.outstanding() != 0 || sb.order.size() != 0) sb.new_epoch();
    chan_credits = 32;
    rst_n <= 1'b1;
    if (job_fd != 0) $fwrite(job_fd, "reset %0d\n", cycle);
  endtask

  task automatic fw_check_identity();
    logic [31:0] build;
    u_apb.expect_read(REG_ID, 32'hFFFF_FFFF, ID_VALUE, "ID");
    u_apb.read_ok(REG_BUILD, build);
    if (build[3:0] != Z_W || build[7:4] != NUM_T1 || build[11:8] != NUM_CHANNELS ||
        build[15:12] != $clog2(
            AXI_BEAT_BYTES
        ) || build[19:16] != FRAMES_PER_SECTOR || build[23:20] != SLOT_W)
      tb_error($sformatf("BUILD reads %08x", build));
  endtask

  task automatic fw_setup_rings(int host_log2, int gc_log2, int cpl_log2);
    sq_log2[RING_HOST] = host_log2;
    sq_log2[RING_GC] = gc_log2;
    cq_log2 = cpl_log2;
    for (int r = 0; r < 2; r++) begin
      sq_base[r] = mem.alloc(DESC_BYTES << sq_log2[r], 4096, 64 * rng.range(0, 8));
      sq_tail[r] = 0;
      sq_head[r] = 0;
      sq_published[r] = 0;
      u_apb.write_ok(sq_reg(r, SQ_BASE_LO), sq_base[r][31:0]);
      u_apb.write_ok(sq_reg(r, SQ_BASE_HI), sq_base[r][63:32]);
      u_apb.write_ok(sq_reg(r, SQ_SIZE), 32'(sq_log2[r]));
      u_apb.expect_read(sq_reg(r, SQ_HEAD), 32'hFFF, 0, "submission head");
    end
    cq_base = mem.alloc(CPL_BYTES << cq_log2, 4096, 16 * rng.range(0, 8));
    mem.clear(cq_base, CPL_BYTES << cq_log2);
    cq_head = 0;
    cq_phase = 1;
    cq_released = 0;
    u_apb.write_ok(REG_CQ_BASE_LO, cq_base[31:0]);
    u_apb.write_ok(REG_CQ_BASE_HI, cq_base[63:32]);
    u_apb.write_ok(REG_CQ_SIZE, 32'(cq_log2));
    u_apb.write_ok(REG_CQ_HEAD, 0);
    cq_active = 1;
    u_apb.write_ok(REG_CTRL, 32'b111);
  endtask

  function automatic cel_tb_code code_file(string name);
    if (!codes.exists(name)) begin
      cel_tb_code code = new;
      void'(code.load(cases_dir, name));
      codes[name] = code;
    end
    return codes[name];
  endfunction

  // writes dimensions and entries of a disabled code
  task automatic fw_write_code(int id, cel_tb_code code);
    u_apb.write_ok(code_ctrl_reg(id), 0);
    u_apb.write_ok(code_dims_reg(id), code.dims_word());
    for (int e = 0; e < code.row.size() && e < MAX_CIRC; e++)
      u_apb.write_ok(code_entry_reg(id, e), code.entry_word(e));
  endtask

  task automatic fw_wait_code(int id, output logic [31:0] ctrl);
    int polls = 0;
    do begin
      wait_cycles(16);
      u_apb.read_ok(code_ctrl_reg(id), ctrl);
      polls++;
    end while ((ctrl[1] || (!ctrl[0] && !ctrl[2])) && polls < 1000);
  endtask

  task automatic fw_load_code(int id, cel_tb_code code);
    logic [31:0] ctrl;
    fw_write_code(id, code);
    u_apb.write_ok(code_ctrl_reg(id), 1);
    slot_code[id] = code;
    if (job_fd != 0) $fwrite(job_fd, "codefile %0d %s\n", id, code.name);
    fw_wait_code(id, ctrl);
    if (!ctrl[0])
      tb_error($sformatf("code %0d (%s) not enabled, CODE_CTRL %08x", id, code.name, ctrl));
  endtask

  function automatic cel_tb_job new_write(int ring, int code_id, int channel, int die,
                                          int meta_len);
    cel_tb_job job = new;
    job.tag = next_tag++;
    job.opcode = OP_WRITE;
    job.ring = ring;
    job.code_id = code_id;
    job.channel = channel;
    job.die = die;
    job.meta_len = meta_len;
    if (slot_code[code_id] != null) begin
      job.code_file = slot_code[code_id].name;
      job.mb = slot_code[code_id].mb;
    end
    job.page = {1'b0, 3'(rng.below(8)), 2'(rng.below(3)), 10'(next_page >> 16), 16'(next_page)};
    next_page++;
    job.data_addr = mem.alloc(SECTOR_BYTES, 4096, 32 * rng.range(0, 127));
    mem.fill(job.data_addr, SECTOR_BYTES, rng);
    job.meta_addr = mem.alloc(META_MAX_BYTES, 32, 32 * rng.range(0, 3));
    mem.fill(job.meta_addr, META_MAX_BYTES, rng);
    job.soft_addr = 0;
    return job;
  endfunction

  function automatic cel_tb_job new_read_page(int ring, int code_id, int channel, int die,
                                              int meta_len, bit [31:0] page);
    cel_tb_job job = new;
    job.tag = next_tag++;
    job.opcode = OP_READ;
    job.ring = ring;
    job.code_id = code_id;
    job.channel = channel;
    job.die = die;
    job.meta_len = meta_len;
    job.page = page;
    if (slot_code[code_id] != null) begin
      job.code_file = slot_code[code_id].name;
      job.mb = slot_code[code_id].mb;
    end
    job.data_addr = mem.alloc(SECTOR_BYTES, 4096, 32 * rng.range(0, 127));
    mem.set(job.data_addr, SECTOR_BYTES, UNTOUCHED);
    job.meta_addr = mem.alloc(META_MAX_BYTES, 32, 32 * rng.range(0, 3));
    mem.set(job.meta_addr, META_MAX_BYTES, UNTOUCHED);
    job.soft_addr = mem.alloc(job.soft_bytes(), 4096, 32 * rng.range(0, 7));

    // an unprogrammed page is sensed at the length its reader expects
    for (int f = 0; f < FRAMES_PER_SECTOR; f++)
      flash[channel].blank_bits[flash[channel].page_key(die, job.frame_page(f))] =
          job.frame_tx_bits();
    return job;
  endfunction

  // read of a page written by an earlier write job, expected to return its data
  function automatic cel_tb_job new_read(int ring, cel_tb_job source);
    cel_tb_job job = new_read_page(
        ring, source.code_id, source.channel, source.die, source.meta_len, source.page
    );
    for (int b = 0; b < SECTOR_BYTES; b++) job.expect_bytes.push_back(mem.read_byte(source.data_addr + b));
    for (int b = 0; b < source.meta_len; b++)
      job.expect_bytes.push_back(mem.read_byte(source.meta_addr + b));
    job.has_expect = 1;
    return job;
  endfunction

  // llr of a plane pattern: unanimous reads are firm, split reads follow plane 0 weakly
  function automatic logic [31:0] llr_word(bit saturated);
    logic [31:0] word;
    for (int i = 0; i < 8; i++) begin
      bit firm = (i == 0 || i == 1 || i == 7);
      logic [3:0] value;
      if (saturated) value = i[0] ? 4'h8 : 4'h7;
      else if (i[0]) value = firm ? 4'hA : 4'hE;
      else value = firm ? 4'h6 : 4'h2;
      word[4*i+:4] = value;
    end
    return word;
  endfunction

  // llr tables, retry offsets and ladder for reads
  task automatic fw_read_tables(int saturated_channels = 0);
    int retry[8] = '{-2, -4, -6, -8, 2, 4, -10, 6};
    for (int c = 0; c < NUM_CHANNELS; c++)
      for (int d = 0; d < DIES_PER_CHANNEL; d++)
        u_apb.write_ok(16'h400 + 16'(4 * (8 * c + d)), llr_word(saturated_channels[c]));
    for (int i = 0; i < 16; i++) u_apb.write_ok(16'h500 + 16'(4 * i), 32'(8'(retry[i%8])));
  endtask

  // writes pages and waits for them to be programmed
  task automatic fw_write_pages(int count, int code_ids[$], int die_low, int die_high,
                                ref cel_tb_job written[$]);
    for (int i = 0; i < count; i++) begin
      int code_id = code_ids[i%code_ids.size()];
      cel_tb_job job = new_write(
          rng.chance(25) ? RING_GC : RING_HOST,
          code_id,
          i % NUM_CHANNELS,
          rng.range(die_low, die_high),
          8 * rng.range(0, 8)
      );
      written.push_back(job);
      fw_place(job);
      if (i % 8 == 7 || i == count - 1) begin
        fw_doorbells();
      end
    end
    fw_drain(400_000);
  endtask

  // places reads and rings both doorbells every few descriptors
  task automatic fw_submit_reads(cel_tb_job reads[$], int batch = 6);
    foreach (reads[i]) begin
      fw_place(reads[i]);
      if (i % batch == batch - 1 || i == reads.size() - 1) begin
        fw_doorbells();
        wait_cycles(rng.range(0, 200));
      end
    end
  endtask

  function automatic void write_descriptor(longint unsigned addr, cel_tb_job job);
    mem.clear(addr, DESC_BYTES);
    mem.write_le(addr + 0, job.opcode, 1);
    mem.write_le(addr + 1, job.code_id, 1);
    mem.write_le(addr + 2, job.channel, 1);
    mem.write_le(addr + 3, job.die, 1);
    mem.write_le(addr + 4, job.tag, 2);
    mem.write_le(addr + 6, job.meta_len, 1);
    mem.write_le(addr + 7, job.flags, 1);
    mem.write_le(addr + 8, job.page, 4);
    mem.write_le(addr + 16, job.data_addr, 8);
    mem.write_le(addr + 24, job.meta_addr, 8);
    mem.write_le(addr + 32, job.soft_addr, 8);
  endfunction

  // places a descriptor in its ring, waiting for room
  task automatic fw_place(cel_tb_job job);
    int size = 1 << sq_log2[job.ring];
    while ((sq_tail[job.ring] + 1) % size == sq_head[job.ring]) begin
      logic [31:0] head;
      if (sq_published[job.ring] != sq_tail[job.ring]) fw_doorbell(job.ring);
      u_apb.read_ok(sq_reg(job.ring, SQ_HEAD), head);
      sq_head[job.ring] = int'(head[11:0]);
      if ((sq_tail[job.ring] + 1) % size == sq_head[job.ring]) wait_cycles(32);
    end
    job.desc_addr   = sq_base[job.ring] + 64'(sq_tail[job.ring]) * DESC_BYTES;
    job.place_cycle = cycle;
    write_descriptor(job.desc_addr, job);
    sq_tail[job.ring] = (sq_tail[job.ring] + 1) % size;
    sb.add_job(job);
  endtask

  // rings the doorbell of each ring that has descriptors placed since its last one
  task automatic fw_doorbells();
    if (sq_published[RING_HOST] != sq_tail[RING_HOST]) fw_doorbell(RING_HOST);
    if (sq_published[RING_GC] != sq_tail[RING_GC]) fw_doorbell(RING_GC);
  endtask

  task automatic fw_doorbell(int ring);
    sq_published[ring] = sq_tail[ring];
    u_apb.write_ok(sq_reg(ring, SQ_TAIL), 32'(sq_tail[ring]));
    doorbells++;
    foreach (sb.order[i])
      if (sb.order[i].ring == ring && sb.order[i].doorbell_cycle == 0) begin
        sb.order[i].doorbell_cycle = cycle;
        log_job(sb.order[i]);
      end
  endtask

  function automatic void log_job(cel_tb_job job);
    if (job_fd == 0) return;
    $fwrite(job_fd,
            "job tag %0d op %0d ring %0d code %0d ch %0d die %0d page %08x meta %0d cycle %0d z %0d\n",
            job.tag, job.opcode, job.ring, job.code_id, job.channel, job.die, job.page, job.meta_len,
            cycle, Z);
    if (job.opcode != 2 || !job.has_expect) return;
    $fwrite(job_fd, "expect %0d ", job.tag);
    foreach (job.expect_bytes[b]) $fwrite(job_fd, "%02x", job.expect_bytes[b]);
    $fwrite(job_fd, "\n");
  endfunction

  // cycle at which the descriptor of a job was first requested, or -1
  function automatic longint fetched_at(cel_tb_job job);
    return mem.first_read(job.desc_addr, job.place_cycle);
  endfunction

  task automatic fw_submit(cel_tb_job job);
    fw_place(job);
    fw_doorbell(job.ring);
  endtask

  task automatic fw_drain(int max_cycles);
    int waited = 0;
    while (sb.outstanding() != 0 && waited < max_cycles) begin
      wait_cycles(64);
      waited += 64;
    end
    if (sb.outstanding() != 0)
      tb_error($sformatf("%0d jobs still outstanding after %0d cycles", sb.outstanding(), max_cycles
               ));
  endtask

  // frame-buffer storage fault on the next count hard-read planes of a channel, of one job and
  // frame if given
  task automatic fb_fault_arm(int channel, int bits, int count = 1, int tag = -1, int frame = -1);
    u_fb_fault.arm(channel, bits, count, tag, frame);
  endtask

  function automatic int fb_fault_left(int channel);
    return u_fb_fault.left(channel);
  endfunction

  function automatic int fb_fault_hits();
    return u_fb_fault.hits;
  endfunction

  // tier-2 memory fault in a word of a part of a memory bank, placed once the next load of a frame
  // in the given mode has started and the word is written (the first word written when word < 0)
  task automatic t2_fault_arm(string memory, int bank, int part, int word, int bits, int tag,
                              int frame, bit relaxed);
    u_t2_fault.arm(memory, bank, part, word, bits, tag, frame, relaxed);
  endtask

  function automatic int t2_fault_left();
    return u_t2_fault.left();
  endfunction

  // exactly-once check, idle check, encoder log and verdict
  task automatic finish_test();
    logic [31:0] status;
    int logged;
    fw_drain(400_000);
    wait_cycles(2000);
    u_apb.read_ok(REG_STATUS, status);
    if (!status[STATUS_IDLE] || status[24:16] != 0)
      tb_error($sformatf("STATUS %08x after every job completed, expected idle", status));
    sb.final_check();
    u_fb_fault.check_applied();
    u_t2_fault.check_applied();
    if (enc_log != "") begin
      logged = sb.write_log(enc_log, mem);
      $display("encoder log %s: %0d codewords", enc_log, logged);
    end
    test_done = 1;
    if (errors == 0) begin
      $display("PASS: tb-%s", test_name);
      $finish;
    end else begin
      $display("FAIL: tb-%s: %0d errors", test_name, errors);
      $fatal(1);
    end
  endtask

  // page count of a long test, lowered by +SECTORS for its short run
  function automatic int sectors(int full);
    int count;
    if ($value$plusargs("SECTORS=%d", count) && count > 0 && count < full) return count;
    return full;
  endfunction

  // common start: reset from random state, identity, rings
  task automatic start_test(int host_log2 = 4, int gc_log2 = 3, int cpl_log2 = 5);
    apply_reset(20);
    @(posedge clk);
    fw_check_identity();
    fw_setup_rings(host_log2, gc_log2, cpl_log2);
  endtask

  `include "tests/tb_write_all.sv"
  `include "tests/tb_write_buserr.sv"
  `include "tests/tb_bad_desc.sv"
  `include "tests/tb_code_rewrite.sv"
  `include "tests/tb_code_enable_race.sv"
  `include "tests/tb_abort.sv"
  `include "tests/tb_reset.sv"
  `include "tests/tb_enc_throughput.sv"
  `include "tests/tb_irq.sv"
  `include "tests/tb_nand_model.sv"
  `include "tests/tb_gc_guard.sv"
  `include "tests/tb_fatal.sv"
  `include "tests/tb_read_all.sv"
  `include "tests/tb_read_special.sv"
  `include "tests/tb_read_abort.sv"
  `include "tests/tb_read_dead.sv"
  `include "tests/tb_read_reset.sv"
  `include "tests/tb_read_codes.sv"
  `include "tests/tb_read_buserr.sv"
  `include "tests/tb_read_ecc.sv"
  `include "tests/tb_read_throughput.sv"
  `include "tests/tb_regs.sv"
  `include "tests/tb_read_ladder.sv"
  `include "tests/tb_read_weak_die.sv"
  `include "tests/tb_read_ladder_abort.sv"
  `include "tests/tb_rl_tracker.sv"
  `include "tests/tb_err_log.sv"
  `include "tests/tb_read_ladder_ecc.sv"
  `include "tests/tb_ram_fault.sv"
  `include "tests/tb_ram_ecc.sv"
  `include "tests/tb_err_attribution.sv"
  `include "tests/tb_trk_freeze.sv"
  `include "tests/tb_ladder_attribution.sv"
  `include "tests/tb_kill_waiting.sv"
  `include "tests/tb_kill_stalled_plane.sv"
  `include "tests/tb_kill_queue_room.sv"
  `include "tests/tb_log_queued_kill.sv"
  `include "tests/tb_t1_ctrl.sv"
  `include "tests/tb_meta_zero.sv"
  `include "tests/tb_t2_full_code.sv"
  `include "tests/tb_axi_ready_wait.sv"

  // One process per test, so that each test and the tasks inlined into it compile to a function
  // of their own. In one process they formed a single function too large for the C++ compiler.
  bit test_started = 0;

  function automatic bit selected(string name);
    string chosen;
    if (!$value$plusargs("TEST=%s", chosen)) chosen = "none";
    return chosen == name;
  endfunction

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    repeat (2) @(posedge clk);
    if (!test_started) begin
      $display("FAIL: tb-%s: unknown test", test_name);
      $fatal(1);
    end
  end

  initial
    if (selected("write-all")) begin
      test_started = 1;
      @(posedge clk);
      test_write_all();
      finish_test();
    end

  initial
    if (selected("write-buserr")) begin
      test_started = 1;
      @(posedge clk);
      test_write_buserr();
      finish_test();
    end

  initial
    if (selected("bad-desc")) begin
      test_started = 1;
      @(posedge clk);
      test_bad_desc();
      finish_test();
    end

  initial
    if (selected("code-rewrite")) begin
      test_started = 1;
      @(posedge clk);
      test_code_rewrite();
      finish_test();
    end

  initial
    if (selected("code-enable-race")) begin
      test_started = 1;
      @(posedge clk);
      test_code_enable_race();
      finish_test();
    end

  initial
    if (selected("abort")) begin
      test_started = 1;
      @(posedge clk);
      test_abort();
      finish_test();
    end

  initial
    if (selected("reset")) begin
      test_started = 1;
      @(posedge clk);
      test_reset();
      finish_test();
    end

  initial
    if (selected("enc-throughput")) begin
      test_started = 1;
      @(posedge clk);
      test_enc_throughput();
      finish_test();
    end

  initial
    if (selected("irq")) begin
      test_started = 1;
      @(posedge clk);
      test_irq();
      finish_test();
    end

  initial
    if (selected("nand-model")) begin
      test_started = 1;
      @(posedge clk);
      test_nand_model();
      finish_test();
    end

  initial
    if (selected("gc-guard")) begin
      test_started = 1;
      @(posedge clk);
      test_gc_guard();
      finish_test();
    end

  initial
    if (selected("fatal")) begin
      test_started = 1;
      @(posedge clk);
      test_fatal();
      finish_test();
    end

  initial
    if (selected("read-all")) begin
      test_started = 1;
      @(posedge clk);
      test_read_all();
      finish_test();
    end

  initial
    if (selected("read-special")) begin
      test_started = 1;
      @(posedge clk);
      test_read_special();
      finish_test();
    end

  initial
    if (selected("read-abort")) begin
      test_started = 1;
      @(posedge clk);
      test_read_abort();
      finish_test();
    end

  initial
    if (selected("read-dead")) begin
      test_started = 1;
      @(posedge clk);
      test_read_dead();
      finish_test();
    end

  initial
    if (selected("read-reset")) begin
      test_started = 1;
      @(posedge clk);
      test_read_reset();
      finish_test();
    end

  initial
    if (selected("read-codes")) begin
      test_started = 1;
      @(posedge clk);
      test_read_codes();
      finish_test();
    end

  initial
    if (selected("read-buserr")) begin
      test_started = 1;
      @(posedge clk);
      test_read_buserr();
      finish_test();
    end

  initial
    if (selected("read-ecc")) begin
      test_started = 1;
      @(posedge clk);
      test_read_ecc();
      finish_test();
    end

  initial
    if (selected("ram-fault")) begin
      test_started = 1;
      @(posedge clk);
      test_ram_fault();
      finish_test();
    end

  initial
    if (selected("read-throughput")) begin
      test_started = 1;
      @(posedge clk);
      test_read_throughput();
      finish_test();
    end

  initial
    if (selected("regs")) begin
      test_started = 1;
      @(posedge clk);
      test_regs();
      finish_test();
    end

  initial
    if (selected("read-ladder")) begin
      test_started = 1;
      @(posedge clk);
      test_read_ladder();
      finish_test();
    end

  initial
    if (selected("read-weak-die")) begin
      test_started = 1;
      @(posedge clk);
      test_read_weak_die();
      finish_test();
    end

  initial
    if (selected("read-ladder-abort")) begin
      test_started = 1;
      @(posedge clk);
      test_read_ladder_abort();
      finish_test();
    end

  initial
    if (selected("read-ladder-ecc")) begin
      test_started = 1;
      @(posedge clk);
      test_read_ladder_ecc();
      finish_test();
    end

  initial
    if (selected("rl-tracker")) begin
      test_started = 1;
      @(posedge clk);
      test_rl_tracker();
      finish_test();
    end

  initial
    if (selected("rl-tracker-ladder")) begin
      test_started = 1;
      @(posedge clk);
      test_rl_tracker_ladder();
      finish_test();
    end

  initial
    if (selected("err-log")) begin
      test_started = 1;
      @(posedge clk);
      test_err_log();
      finish_test();
    end

  initial
    if (selected("log-stats")) begin
      test_started = 1;
      @(posedge clk);
      test_log_stats();
      finish_test();
    end

  initial
    if (selected("ram-ecc")) begin
      test_started = 1;
      @(posedge clk);
      test_ram_ecc();
      finish_test();
    end

  initial
    if (selected("ram-ecc-sweep")) begin
      test_started = 1;
      @(posedge clk);
      test_ram_ecc_sweep();
      finish_test();
    end

  initial
    if (selected("err-attribution")) begin
      test_started = 1;
      @(posedge clk);
      test_err_attribution();
      finish_test();
    end

  initial
    if (selected("trk-freeze")) begin
      test_started = 1;
      @(posedge clk);
      test_trk_freeze();
      finish_test();
    end

  initial
    if (selected("ladder-attribution")) begin
      test_started = 1;
      @(posedge clk);
      test_ladder_attribution();
      finish_test();
    end

  initial
    if (selected("kill-waiting")) begin
      test_started = 1;
      @(posedge clk);
      test_kill_waiting();
      finish_test();
    end

  initial
    if (selected("kill-stalled-plane")) begin
      test_started = 1;
      @(posedge clk);
      test_kill_stalled_plane();
      finish_test();
    end

  initial
    if (selected("kill-queue-room")) begin
      test_started = 1;
      @(posedge clk);
      test_kill_queue_room();
      finish_test();
    end

  initial
    if (selected("log-queued-kill")) begin
      test_started = 1;
      @(posedge clk);
      test_log_queued_kill();
      finish_test();
    end

  initial
    if (selected("t1-ctrl")) begin
      test_started = 1;
      @(posedge clk);
      test_t1_ctrl();
      finish_test();
    end

  initial
    if (selected("meta-zero")) begin
      test_started = 1;
      @(posedge clk);
      test_meta_zero();
      finish_test();
    end

  initial
    if (selected("t2-full-code")) begin
      test_started = 1;
      @(posedge clk);
      test_t2_full_code();
      finish_test();
    end

  initial
    if (selected("axi-ready-wait")) begin
      test_started = 1;
      @(posedge clk);
      test_axi_ready_wait();
      finish_test();
    end

  // protocol checks on the ports of the block
  default clocking cb @(posedge clk);
  endclocking

  // ready outputs are low in every reset cycle; valid outputs and o_irq are registers with a
  // synchronous reset, so they are undefined until the first rising edge in reset
  bit reset_edge_seen = 1'b0;

  always @(posedge clk) reset_edge_seen <= !rst_n;

  assert property (!rst_n |-> !pready && !axi_rready && !axi_bready && rd_tready == '0)
  else
    tb_error($sformatf(
             "ready while reset is asserted: pready %b rready %b bready %b rd_tready %b",
             pready,
             axi_rready,
             axi_bready,
             rd_tready
             ));

  assert property (!rst_n && reset_edge_seen |-> !axi_awvalid && !axi_wvalid && !axi_arvalid &&
                   rreq_valid == '0 && wr_tvalid == '0 && !irq)
  else
    tb_error($sformatf(
             "valid after the first clock edge in reset: awvalid %b wvalid %b arvalid %b rreq_valid %b wr_tvalid %b irq %b",
             axi_awvalid,
             axi_wvalid,
             axi_arvalid,
             rreq_valid,
             wr_tvalid,
             irq
             ));

  assert property (disable iff (!rst_n) psel && penable && !$past(penable) |-> !pready)
  else tb_error("apb: pready in the first cycle of the access phase");

  assert property (disable iff (!rst_n) psel && penable && $past(psel && penable) |-> pready)
  else tb_error("apb: no pready in the second cycle of the access phase");

  assert property (disable iff (!rst_n) pready |-> psel && penable)
  else tb_error("apb: pready outside an access phase");

  assert property (disable iff (!rst_n) psel && !penable |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ))
  else tb_error("apb: setup phase not followed by its access phase");

  assert property (disable iff (!rst_n) axi_arvalid && !axi_arready |=> axi_arvalid && $stable(
      axi_arid
  ) && $stable(
      axi_araddr
  ) && $stable(
      axi_arlen
  ) && $stable(
      axi_arsize
  ) && $stable(
      axi_arburst
  ))
  else tb_error("axi: read address dropped or changed while stalled");

  assert property (disable iff (!rst_n) axi_awvalid && !axi_awready |=> axi_awvalid && $stable(
      axi_awid
  ) && $stable(
      axi_awaddr
  ) && $stable(
      axi_awlen
  ) && $stable(
      axi_awsize
  ) && $stable(
      axi_awburst
  ))
  else tb_error("axi: write address dropped or changed while stalled");

  assert property (disable iff (!rst_n) axi_wvalid && !axi_wready |=> axi_wvalid && $stable(
      axi_wdata
  ) && $stable(
      axi_wstrb
  ) && $stable(
      axi_wlast
  ))
  else tb_error("axi: write data dropped or changed while stalled");

  assert property (disable iff (!rst_n) axi_arvalid |-> axi_arcache == 4'b0011 &&
                   axi_arprot == 3'b000 && !axi_arlock && axi_arburst == 2'b01)
  else tb_error("axi: read address attributes");

  assert property (disable iff (!rst_n) axi_awvalid |-> axi_awcache == 4'b0011 &&
                   axi_awprot == 3'b000 && !axi_awlock && axi_awburst == 2'b01)
  else tb_error("axi: write address attributes");

  assert property (disable iff (!rst_n) axi_rvalid && !axi_rready |=> axi_rvalid && $stable(
      axi_rid
  ) && $stable(
      axi_rdata
  ) && $stable(
      axi_rresp
  ) && $stable(
      axi_rlast
  ))
  else tb_error("memory model: read data changed while stalled");

  assert property (disable iff (!rst_n) axi_bvalid && !axi_bready |=> axi_bvalid && $stable(
      axi_bid
  ) && $stable(
      axi_bresp
  ))
  else tb_error("memory model: write response changed while stalled");

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : gen_chan_assert
    assert property (disable iff (!rst_n) wr_tvalid[c] && !wr_tready[c] |=> wr_tvalid[c] && $stable(
        wr_tdata[c]
    ) && $stable(
        wr_tkeep[c]
    ) && $stable(
        wr_tlast[c]
    ) && $stable(
        wr_tuser[c]
    ))
    else tb_error($sformatf("channel %0d: encoded beat dropped or changed while stalled", c));

    assert property (disable iff (!rst_n) rreq_valid[c] && !rreq_ready[c] |=> rreq_valid[c] &&
                     $stable(
        rreq_id[c]
    ) && $stable(
        rreq_die[c]
    ) && $stable(
        rreq_page[c]
    ) && $stable(
        rreq_offset[c]
    ) && $stable(
        rreq_soft[c]
    ))
    else tb_error($sformatf("channel %0d: read request dropped or changed while stalled", c));

    assert property (disable iff (!rst_n) rd_tvalid[c] && !rd_tready[c] |=> rd_tvalid[c] && $stable(
        rd_tdata[c]
    ) && $stable(
        rd_tlast[c]
    ) && $stable(
        rd_tid[c]
    ) && $stable(
        rd_tuser[c]
    ))
    else tb_error($sformatf("channel %0d: sequencer beat changed while stalled", c));
  end

endmodule
