module tb_cel_regs;
  import cel_pkg::*;

  // build values from the interface specification
`ifdef CEL_SMALL
  localparam string TEST_NAME = "unit-regs-small";
  localparam logic [31:0] BUILD_EXPECTED = 32'h1252_4217;
  localparam int unsigned WAIT_MAX = 4;
  localparam int unsigned SHARE_MAX = 4;
`else
  localparam string TEST_NAME = "unit-regs-large";
  localparam logic [31:0] BUILD_EXPECTED = 32'h3481_5448;
  localparam int unsigned WAIT_MAX = 16;
  localparam int unsigned SHARE_MAX = 16;
`endif

  typedef enum int {
    RW,
    RO,
    WO,
    W1C
  } access_e;

  typedef struct {
    string           name;
    logic [15:0]     addr;
    access_e access;
    bit              has_reset;
    logic [31:0]     reset;
    logic [31:0]     mask;
  } reg_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  logic ct_valid;
  logic ct_write;
  logic [15:0] ct_addr;
  logic [31:0] ct_wdata;
  logic ct_ready = 1'b0;
  logic [31:0] ct_rdata = '0;
  logic ct_err = 1'b0;

  cel_job_cfg_t job_cfg;
  cel_job_status_t job_status;
  logic axi_busy = 1'b0;
  cel_abort_cmd_t abort;
  logic [NUM_CHANNELS-1:0] chan_reset;
  logic [5:0] chan_credits;
  logic [2:0] t1_k;
  logic [1:0] t1_beta;
  logic [2:0] t1_alpha;
  logic [7:0] t1_iter_cap;
  logic [31:0] t1_seed;
  logic [15:0] t2_ctrl;
  logic [15:0] erased_threshold;
  logic [15:0] skip_threshold;
  logic [4:0] t2_wait_limit;
  logic [15:0] ladder;
  logic [FB_HARD_COUNT_W-1:0] hard_share;
  cel_trk_pkg::cel_trk_cfg_t tracker;
  logic [31:0] llr_table[NUM_CHANNELS][8];
  logic [7:0] retry_table[16];
  logic [7:0] rl_offset[NUM_CHANNELS][8];
  logic rl_write_valid;
  logic [CHAN_W-1:0] rl_write_channel;
  logic [DIE_W-1:0] rl_write_die;
  logic [7:0] rl_write_offset;
  logic log_valid;
  logic log_write;
  logic [15:0] log_addr;
  logic [31:0] log_wdata;
  logic log_ready = 1'b0;
  logic [31:0] log_rdata = '0;
  logic log_err = 1'b0;
  logic [9:0] irq_events = '0;
  logic irq;

  int errors = 0;
  int checks = 0;
  int ct_requests = 0;
  int log_requests = 0;
  int rl_writes = 0;
  reg_t regs[$];

  always #5 clk = ~clk;

  cel_regs dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .i_pstrb           (pstrb),
      .i_pprot           (pprot),
      .o_pready          (pready),
      .o_prdata          (prdata),
      .o_pslverr         (pslverr),
      .o_ct_valid        (ct_valid),
      .o_ct_write        (ct_write),
      .o_ct_addr         (ct_addr),
      .o_ct_wdata        (ct_wdata),
      .i_ct_ready        (ct_ready),
      .i_ct_rdata        (ct_rdata),
      .i_ct_err          (ct_err),
      .o_log_valid       (log_valid),
      .o_log_write       (log_write),
      .o_log_addr        (log_addr),
      .o_log_wdata       (log_wdata),
      .i_log_ready       (log_ready),
      .i_log_rdata       (log_rdata),
      .i_log_err         (log_err),
      .o_job_cfg         (job_cfg),
      .i_job_status      (job_status),
      .i_axi_busy        (axi_busy),
      .o_abort           (abort),
      .o_chan_reset      (chan_reset),
      .o_chan_credits    (chan_credits),
      .o_t1_k            (t1_k),
      .o_t1_beta         (t1_beta),
      .o_t1_alpha        (t1_alpha),
      .o_t1_iter_cap     (t1_iter_cap),
      .o_t1_seed         (t1_seed),
      .o_t2_ctrl         (t2_ctrl),
      .o_erased_threshold(erased_threshold),
      .o_skip_threshold  (skip_threshold),
      .o_t2_wait_limit   (t2_wait_limit),
      .o_ladder          (ladder),
      .o_hard_share      (hard_share),
      .o_tracker         (tracker),
      .o_llr_table       (llr_table),
      .o_retry_table     (retry_table),
      .i_rl_offset       (rl_offset),
      .o_rl_write_valid  (rl_write_valid),
      .o_rl_write_channel(rl_write_channel),
      .o_rl_write_die    (rl_write_die),
      .o_rl_write_offset (rl_write_offset),
      .i_irq_events      (irq_events),
      .o_irq             (irq)
  );

  // code table stand-in: answers one cycle after the request
  logic [15:0] ct_last_addr;
  logic [31:0] ct_last_wdata;
  logic ct_last_write;

  always @(posedge clk) begin
    ct_ready <= 1'b0;
    ct_rdata <= '0;
    ct_err   <= 1'b0;
    if (ct_valid && !ct_ready) begin
      ct_ready <= 1'b1;
      ct_rdata <= (ct_write || (ct_addr[3:2] == 2'b11)) ? 32'h0 : {16'hC7AB, ct_addr};
      ct_err <= (ct_addr[3:2] == 2'b11);
      ct_last_addr <= ct_addr;
      ct_last_wdata <= ct_wdata;
      ct_last_write <= ct_write;
      ct_requests <= ct_requests + 1;
    end
  end

  // error log stand-in: answers one cycle after the request, refuses offsets ending in 0xC
  logic [15:0] log_last_addr;
  logic [31:0] log_last_wdata;
  logic log_last_write;

  always @(posedge clk) begin
    log_ready <= 1'b0;
    log_rdata <= '0;
    log_err   <= 1'b0;
    if (log_valid && !log_ready) begin
      log_ready <= 1'b1;
      log_rdata <= (log_write || (log_addr[3:2] == 2'b11)) ? 32'h0 : {16'h106C, log_addr};
      log_err <= (log_addr[3:2] == 2'b11);
      log_last_addr <= log_addr;
      log_last_wdata <= log_wdata;
      log_last_write <= log_write;
      log_requests <= log_requests + 1;
    end
  end

  // tracker stand-in: holds the offsets that the register file writes
  always @(posedge clk) begin
    if (!rst_n) begin
      foreach (rl_offset[c, d]) rl_offset[c][d] <= '0;
    end else if (rl_write_valid) begin
      rl_offset[rl_write_channel][rl_write_die] <= rl_write_offset;
      rl_writes <= rl_writes + 1;
    end
  end

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  // apb access with the timing check: pready exactly in the second access cycle
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? strb : 4'h0;
    check(!pready, $sformatf("pready in setup phase, addr %h", addr));
    @(negedge clk);
    penable = 1'b1;
    check(!pready, $sformatf("no wait state, addr %h", addr));
    @(negedge clk);
    check(pready, $sformatf("pready missing in second access cycle, addr %h", addr));
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    check(!pready, $sformatf("pready longer than a cycle, addr %h", addr));
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, 4'hF, rdata, err);
    check(err == expect_err, $sformatf(
          "write %h = %h: pslverr %0b, expected %0b", addr, data, err, expect_err));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data, input bit expect_err);
    logic err;
    apb(1'b0, addr, '0, 4'h0, data, err);
    check(err == expect_err, $sformatf("read %h: pslverr %0b, expected %0b", addr, err, expect_err
          ));
  endtask

  task automatic rd_check(input logic [15:0] addr, input logic [31:0] expected);
    logic [31:0] data;
    rd(addr, data, 1'b0);
    check(data == expected, $sformatf("read %h = %h, expected %h", addr, data, expected));
  endtask

  function automatic void add(input string name, input logic [15:0] addr, input access_e access,
                              input bit has_reset, input logic [31:0] reset,
                              input logic [31:0] mask);
    reg_t r;
    r.name = name;
    r.addr = addr;
    r.access = access;
    r.has_reset = has_reset;
    r.reset = reset;
    r.mask = mask;
    regs.push_back(r);
  endfunction

  function automatic logic [31:0] ladder_reset();
    int flight = (RECOVERY_SLOTS < 4) ? RECOVERY_SLOTS : 4;
    return 32'h2004 | (32'(flight) << 8) | (32'h2 << 4);
  endfunction

  // register map from the interface specification
  function automatic void build_map();
    add("ID", 16'h000, RO, 1, 32'h4345_4C31, '0);
    add("BUILD", 16'h004, RO, 1, BUILD_EXPECTED, '0);
    add("CTRL", 16'h008, RW, 1, 0, 32'h7);
    add("STATUS", 16'h00C, RO, 1, 32'h8, '0);
    add("IRQ_STATUS", 16'h010, W1C, 1, 0, 32'h3FF);
    add("IRQ_ENABLE", 16'h014, RW, 1, 0, 32'h3FF);
    add("ABORT_TAG", 16'h018, WO, 1, 0, '0);
    add("ABORT_CHAN", 16'h01C, WO, 1, 0, '0);
    add("FLUSH", 16'h020, WO, 1, 0, '0);
    add("CHAN_RESET", 16'h024, WO, 1, 0, '0);
    add("TIMEOUT_PRESCALE", 16'h028, RW, 1, 32'h1000, 32'hFFFF);
    add("TIMEOUT_HOST", 16'h02C, RW, 1, 0, 32'hFFFF);
    add("TIMEOUT_GC", 16'h030, RW, 1, 0, 32'hFFFF);
    add("GC_GUARD", 16'h034, RW, 1, 8, 32'hFF);
    add("CHAN_CREDITS", 16'h038, RW, 1, 32, 32'h3F);
    for (int q = 0; q < 2; q++) begin
      logic [15:0] base = 16'h100 + 16'(q * 32'h20);
      add($sformatf("SQ%0d_BASE_LO", q), base, RW, 1, 0, 32'hFFFF_FFC0);
      add($sformatf("SQ%0d_BASE_HI", q), base + 4, RW, 1, 0, 32'hFFFF_FFFF);
      add($sformatf("SQ%0d_SIZE", q), base + 8, RW, 1, 2, 32'hF);
      add($sformatf("SQ%0d_TAIL", q), base + 12, RW, 1, 0, 32'hFFF);
      add($sformatf("SQ%0d_HEAD", q), base + 16, RO, 1, 0, '0);
    end
    add("CQ_BASE_LO", 16'h140, RW, 1, 0, 32'hFFFF_FFF0);
    add("CQ_BASE_HI", 16'h144, RW, 1, 0, 32'hFFFF_FFFF);
    add("CQ_SIZE", 16'h148, RW, 1, 2, 32'hF);
    add("CQ_HEAD", 16'h14C, RW, 1, 0, 32'hFFF);
    add("CQ_TAIL", 16'h150, RO, 1, 0, '0);
    add("T1_CTRL", 16'h200, RW, 1, 32'h504, 32'h737);
    add("T1_ITER_CAP", 16'h204, RW, 1, 16, 32'hFF);
    add("T1_SEED", 16'h208, RW, 1, 1, 32'hFFFF_FFFF);
    add("T2_CTRL", 16'h20C, RW, 1, 32'h4114, 32'hF3FF);
    add("ERASED_THRESHOLD", 16'h210, RW, 1, 0, 32'hFFFF);
    add("SKIP_THRESHOLD", 16'h214, RW, 1, 32'h2_0000, 32'h1F_FFFF);
    add("LADDER", 16'h218, RW, 1, ladder_reset(), 32'hFF3F);
    add("TRACKER", 16'h21C, RW, 1, 32'h0F44_0040, 32'h0FFF_FFFF);
    add("TRACKER_STEP0", 16'h220, RW, 1, 32'h0100_0080, 32'hFFFF_FFFF);
    add("TRACKER_STEP1", 16'h224, RW, 1, 32'h0400_0200, 32'hFFFF_FFFF);
    add("TRACKER_STEP2", 16'h228, RW, 1, 32'h1000_0800, 32'hFFFF_FFFF);
    add("HARD_SHARE", 16'h22C, RW, 1, SHARE_MAX, 32'h1F);
    for (int i = 0; i < NUM_CHANNELS * 8; i++) begin
      add($sformatf("LLR_TABLE[%0d]", i), 16'h400 + 16'(4 * i), RW, 0, 0, 32'hFFFF_FFFF);
      add($sformatf("RL_OFFSET[%0d]", i), 16'h600 + 16'(4 * i), RW, 1, 0, 32'hFF);
    end
    for (int i = 0; i < 16; i++) begin
      add($sformatf("RETRY_TABLE[%0d]", i), 16'h500 + 16'(4 * i), RW, 0, 0, 32'hFF);
    end
  endfunction

  // a random value that every ranged field accepts
  function automatic logic [31:0] legal_value(input reg_t r, input int size_log2);
    logic [31:0] v = $urandom();
    unique case (r.name)
      "CHAN_CREDITS": v[5:0] = 6'($urandom_range(1, 63));
      "T1_CTRL": v[2:0] = 3'($urandom_range(1, 4));
      "T1_ITER_CAP": v[7:0] = 8'($urandom_range(1, 255));
      "T2_CTRL": v[9:8] = 2'($urandom_range(1, 3));
      "SKIP_THRESHOLD": v[20:16] = 5'($urandom_range(1, WAIT_MAX));
      "HARD_SHARE": v[4:0] = 5'($urandom_range(1, SHARE_MAX));
      "LADDER": begin
        v[5:4]   = 2'($urandom_range(1, 2));
        v[11:8]  = 4'($urandom_range(1, RECOVERY_SLOTS));
        v[15:12] = 4'($urandom_range(1, RECOVERY_SLOTS));
      end
      "SQ0_SIZE", "SQ1_SIZE", "CQ_SIZE": v[3:0] = 4'($urandom_range(2, 12));
      "SQ0_TAIL", "SQ1_TAIL", "CQ_HEAD": v[11:0] = 12'($urandom_range(0, (1 << size_log2) - 1));
      default: ;
    endcase
    return v;
  endfunction

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic test_reset_values();
    logic [31:0] data;
    foreach (regs[i]) begin
      if (regs[i].has_reset) begin
        rd(regs[i].addr, data, 1'b0);
        check(data == regs[i].reset, $sformatf(
              "%s reset %h, expected %h", regs[i].name, data, regs[i].reset));
      end
    end
  endtask

  // decode settings seen on the ports after reset
  task automatic test_reset_outputs();
    check(t1_k == 3'd4 && t1_beta == 2'd0 && t1_alpha == 3'd5, $sformatf(
          "t1 k %0d beta %0d alpha %0d after reset, expected 4 0 5", t1_k, t1_beta, t1_alpha));
    check(skip_threshold == 16'h0 && t2_wait_limit == 5'd2, $sformatf(
          "skip threshold %h wait limit %0d after reset", skip_threshold, t2_wait_limit));
    check(32'(hard_share) == SHARE_MAX, $sformatf("hard-read share %0d after reset", hard_share));
  endtask

  task automatic test_access_types();
    logic [31:0] data;
    logic [31:0] value;
    logic [31:0] prior;
    logic err;
    int size_log2[3] = '{2, 2, 2};
    foreach (regs[i]) begin
      unique case (regs[i].access)
        RW: begin
          value = legal_value(regs[i], size_log2[regs[i].addr[6:5]]);
          wr(regs[i].addr, value, 1'b0);
          rd(regs[i].addr, data, 1'b0);
          check(data == (value & regs[i].mask), $sformatf(
                "%s wrote %h read %h, expected %h", regs[i].name, value, data, value & regs[i].mask
                ));
          if (regs[i].name inside {"SQ0_SIZE", "SQ1_SIZE", "CQ_SIZE"}) begin
            size_log2[regs[i].addr[6:5]] = int'(value[3:0]);
          end
          // a partial strobe is refused and changes nothing
          apb(1'b1, regs[i].addr, ~value, 4'h7, prior, err);
          check(err, $sformatf("%s partial strobe accepted", regs[i].name));
          rd(regs[i].addr, prior, 1'b0);
          check(prior == data, $sformatf("%s changed by a refused write", regs[i].name));
          if (regs[i].name == "CTRL") begin
            wr(regs[i].addr, 32'h0, 1'b0);
          end
        end
        RO: begin
          rd(regs[i].addr, prior, 1'b0);
          wr(regs[i].addr, ~prior, 1'b1);
          rd(regs[i].addr, data, 1'b0);
          check(data == prior, $sformatf("%s read-only changed to %h", regs[i].name, data));
        end
        WO: begin
          rd_check(regs[i].addr, 32'h0);
        end
        W1C: ;
        default: ;
      endcase
    end
  endtask

  // every k, beta and alpha value read back and driven as written, starting with the reset value
  task automatic test_t1_fields();
    logic [31:0] value;
    wr(16'h200, 32'h0000_0504, 1'b0);
    rd_check(16'h200, 32'h0000_0504);
    check(t1_k == 3'd4 && t1_beta == 2'd0 && t1_alpha == 3'd5, $sformatf(
          "t1 k %0d beta %0d alpha %0d after writing 0x504", t1_k, t1_beta, t1_alpha));
    for (int k = 1; k <= 4; k++) begin
      for (int beta = 0; beta < 4; beta++) begin
        for (int alpha = 0; alpha < 8; alpha++) begin
          value = 32'(k) | (32'(beta) << 4) | (32'(alpha) << 8) | 32'hFFFF_F8C8;
          wr(16'h200, value, 1'b0);
          rd_check(16'h200, 32'(k) | (32'(beta) << 4) | (32'(alpha) << 8));
          check(t1_k == 3'(k) && t1_beta == 2'(beta) && t1_alpha == 3'(alpha), $sformatf(
                "t1 k %0d beta %0d alpha %0d, wrote %h", t1_k, t1_beta, t1_alpha, value));
        end
      end
    end
    wr(16'h200, 32'h0000_0504, 1'b0);
  endtask

  task automatic test_errors();
    logic [31:0] data;
    logic [31:0] prior;
    logic [15:0] unmapped[] = '{
        16'h03C,
        16'h0FC,
        16'h114,
        16'h118,
        16'h11C,
        16'h134,
        16'h154,
        16'h160,
        16'h1FC,
        16'h230,
        16'h300,
        16'h3FC,
        16'h400 + 16'(32 * NUM_CHANNELS),
        16'h4FC,
        16'h540,
        16'h5FC,
        16'h600 + 16'(32 * NUM_CHANNELS),
        16'h6FC,
        16'h900,
        16'h9FC,
        16'h0FFC,
        16'h1100,
        16'h4000,
        16'h7FFC
    };
    foreach (unmapped[i]) begin
      rd(unmapped[i], data, 1'b1);
      check(data == 0, $sformatf("unmapped read %h returned %h", unmapped[i], data));
      wr(unmapped[i], 32'hFFFF_FFFF, 1'b1);
    end

    // misaligned
    rd(16'h009, data, 1'b1);
    wr(16'h015, 32'hFF, 1'b1);
    rd_check(16'h014, 32'h0);

    // ranged fields
    rd(16'h038, prior, 1'b0);
    wr(16'h038, 32'h0, 1'b1);
    rd_check(16'h038, prior);
    wr(16'h108, 32'h1, 1'b1);
    wr(16'h108, 32'hD, 1'b1);
    wr(16'h128, 32'hF, 1'b1);
    wr(16'h148, 32'h0, 1'b1);
    wr(16'h200, 32'h210, 1'b1);
    wr(16'h200, 32'h215, 1'b1);
    wr(16'h204, 32'h100, 1'b1);
    wr(16'h20C, 32'h14, 1'b1);
    wr(16'h218, 32'h2404, 1'b1);
    wr(16'h218, 32'h2434, 1'b1);
    wr(16'h218, 32'h2024, 1'b1);
    wr(16'h218, 32'h0424, 1'b1);
    wr(16'h218, 32'h0024 | ((RECOVERY_SLOTS + 1) << 8) | 32'h1000, 1'b1);
    wr(16'h218, 32'h0124 | ((RECOVERY_SLOTS + 1) << 12), 1'b1);
    rd_check(16'h218, ladder_reset());
    test_wait_limit();
    test_hard_share();

    // ring indices against the ring size
    wr(16'h108, 32'h3, 1'b0);
    wr(16'h10C, 32'h7, 1'b0);
    wr(16'h10C, 32'h8, 1'b1);
    rd_check(16'h10C, 32'h7);
    wr(16'h148, 32'hC, 1'b0);
    wr(16'h14C, 32'hFFF, 1'b0);
    wr(16'h128, 32'h2, 1'b0);
    wr(16'h12C, 32'h4, 1'b1);
    wr(16'h12C, 32'h3, 1'b0);

    // base and size of an enabled ring
    for (int q = 0; q < 3; q++) begin
      logic [15:0] base = 16'h100 + 16'(q * 32'h20);
      logic [31:0] hi;
      rd(base + 4, hi, 1'b0);
      wr(16'h008, 32'(1 << q), 1'b0);
      wr(base, 32'h1000, 1'b1);
      wr(base + 4, ~hi, 1'b1);
      wr(base + 12, 32'h1, 1'b0);
      wr(base + 8, 32'h4, 1'b1);
      rd_check(base + 8, (q == 0) ? 32'h3 : ((q == 1) ? 32'h2 : 32'hC));
      for (int other = 0; other < 3; other++) begin
        if (other != q) begin
          wr(16'h100 + 16'(other * 32'h20) + 4, 32'(other + 1), 1'b0);
        end
      end
      rd_check(base + 4, hi);
      wr(16'h008, 32'h0, 1'b0);
      wr(base + 4, 32'h0, 1'b0);
    end
  endtask

  // every value of the wait-limit field, refused ones leave both fields alone
  task automatic test_wait_limit();
    logic [31:0] expected = 32'h2_0000;
    rd_check(16'h214, expected);
    for (int v = 0; v < 32; v++) begin
      bit bad = (v == 0) || (v > int'(WAIT_MAX));
      logic [31:0] value = 32'hA000_0000 | (32'(v) << 16) | 32'(16'h1357 + 16'(v));
      wr(16'h214, value, bad);
      if (!bad) begin
        expected = value & 32'h1F_FFFF;
      end
      rd_check(16'h214, expected);
      check(
          t2_wait_limit == expected[20:16] && skip_threshold == expected[15:0], $sformatf(
          "wait limit %0d, skip threshold %h after writing %h", t2_wait_limit, skip_threshold, value
          ));
    end
    wr(16'h214, 32'h0001_0000, 1'b0);
    check(t2_wait_limit == 5'd1 && skip_threshold == 16'h0, "wait limit 1, threshold 0");
    wr(16'h214, 32'(WAIT_MAX) << 16, 1'b0);
    check(32'(t2_wait_limit) == WAIT_MAX, "wait limit at the slot count");
    wr(16'h214, 32'h0000_FFFF, 1'b1);
    rd_check(16'h214, 32'(WAIT_MAX) << 16);
  endtask

  // every value of the hard-read share, refused ones leave the field alone
  task automatic test_hard_share();
    logic [31:0] expected = 32'(SHARE_MAX);
    rd_check(16'h22C, expected);
    for (int v = 0; v < 32; v++) begin
      bit bad = (v == 0) || (v > int'(SHARE_MAX));
      logic [31:0] value = 32'h5A5A_5A40 | 32'(v);
      wr(16'h22C, value, bad);
      if (!bad) begin
        expected = 32'(v);
      end
      rd_check(16'h22C, expected);
      check(32'(hard_share) == expected, $sformatf("hard-read share %0d after writing %h",
                                                   hard_share, value));
    end
    wr(16'h22C, 32'(SHARE_MAX), 1'b0);
    check(32'(hard_share) == SHARE_MAX, "hard-read share back at the slot count");
  endtask

  // a size that would leave the firmware index or the block's index outside the ring
  task automatic set_status_index(input int q, input logic [15:0] index);
    unique case (q)
      0: job_status.host_head = index;
      1: job_status.gc_head = index;
      default: job_status.cpl_tail = index;
    endcase
  endtask

  task automatic test_size_against_indices();
    job_status = '0;
    for (int q = 0; q < 3; q++) begin
      logic [15:0] base = 16'h100 + 16'(q * 32'h20);
      logic [31:0] data;
      for (int n = 2; n < 12; n++) begin
        // firmware index 2^n
        wr(base + 8, 32'd12, 1'b0);
        wr(base + 12, 32'(1 << n), 1'b0);
        wr(base + 8, 32'(n), 1'b1);
        rd_check(base + 8, 32'd12);
        rd_check(base + 12, 32'(1 << n));
        wr(base + 8, 32'(n + 1), 1'b0);
        rd_check(base + 8, 32'(n + 1));
        wr(base + 12, 32'((1 << n) - 1), 1'b0);
        wr(base + 8, 32'(n), 1'b0);
        rd_check(base + 8, 32'(n));
        wr(base + 12, 32'h0, 1'b0);

        // block index 2^n
        wr(base + 8, 32'd12, 1'b0);
        set_status_index(q, 16'(1 << n));
        rd_check(base + 16, 32'(1 << n));
        wr(base + 8, 32'(n), 1'b1);
        rd_check(base + 8, 32'd12);
        wr(base + 8, 32'(n + 1), 1'b0);
        rd_check(base + 8, 32'(n + 1));
        set_status_index(q, 16'((1 << n) - 1));
        wr(base + 8, 32'(n), 1'b0);
        rd_check(base + 8, 32'(n));
        set_status_index(q, 16'h0);
      end

      // both indices at 4095 allow only the largest ring
      wr(base + 8, 32'd12, 1'b0);
      wr(base + 12, 32'hFFF, 1'b0);
      set_status_index(q, 16'hFFF);
      for (int n = 2; n < 12; n++) begin
        wr(base + 8, 32'(n), 1'b1);
      end
      rd_check(base + 8, 32'd12);

      // the other rings are not limited by this ring's indices
      for (int other = 0; other < 3; other++) begin
        if (other != q) begin
          wr(16'h100 + 16'(other * 32'h20) + 8, 32'd2, 1'b0);
          rd_check(16'h100 + 16'(other * 32'h20) + 8, 32'd2);
        end
      end

      // one index alone is enough to refuse
      set_status_index(q, 16'h0);
      wr(base + 8, 32'd11, 1'b1);
      wr(base + 12, 32'h0, 1'b0);
      set_status_index(q, 16'h800);
      wr(base + 8, 32'd11, 1'b1);
      rd(base + 8, data, 1'b0);
      check(data == 32'd12, $sformatf("ring %0d size %h after refused writes", q, data));
      set_status_index(q, 16'h0);
      wr(base + 8, 32'd2, 1'b0);
    end
    check(job_cfg.host.size_log2 == 2 && job_cfg.gc.size_log2 == 2 && job_cfg.cpl.size_log2 == 2,
          "ring sizes on the job configuration");
  endtask

  task automatic test_irq();
    // events set bits, write-one-to-clear, an event beats a clear
    @(negedge clk);
    irq_events = 10'h2A5;
    @(negedge clk);
    irq_events = 10'h000;
    rd_check(16'h010, 32'h2A5);
    check(!irq, "irq with IRQ_ENABLE zero");
    wr(16'h014, 32'h04, 1'b0);
    @(negedge clk);
    check(irq, "irq low with status and enable bit 2");
    wr(16'h010, 32'h24, 1'b0);
    rd_check(16'h010, 32'h281);
    @(negedge clk);
    check(!irq, "irq high after the clear");
    wr(16'h010, 32'h00, 1'b0);
    rd_check(16'h010, 32'h281);

    // clear and event of the same bit in one cycle
    fork
      wr(16'h010, 32'h01, 1'b0);
      begin
        // the write takes effect at the end of the first access cycle
        @(negedge clk);
        @(negedge clk);
        irq_events = 10'h001;
        @(negedge clk);
        irq_events = 10'h000;
      end
    join
    rd_check(16'h010, 32'h281);
    wr(16'h010, 32'h3FF, 1'b0);
    rd_check(16'h010, 32'h00);
    wr(16'h014, 32'h3FF, 1'b0);
    for (int b = 0; b < 10; b++) begin
      @(negedge clk);
      irq_events = 10'(1 << b);
      @(negedge clk);
      irq_events = 10'h000;
      check(irq, $sformatf("irq low after event %0d", b));
      wr(16'h010, 32'(1 << b), 1'b0);
      @(negedge clk);
      check(!irq, $sformatf("irq high after clearing %0d", b));
    end
    wr(16'h014, 32'h00, 1'b0);
  endtask

  // command registers give one-cycle pulses with their fields
  int pulse_tag;
  int pulse_chan;
  int pulse_flush;
  int pulse_reset;
  logic [15:0] seen_tag;
  logic [NUM_CHANNELS-1:0] seen_mask;
  logic [NUM_CHANNELS-1:0] seen_reset;

  always @(posedge clk) begin
    if (rst_n) begin
      if (abort.abort_tag) begin
        pulse_tag <= pulse_tag + 1;
        seen_tag  <= abort.tag;
      end
      if (abort.abort_chan) begin
        pulse_chan <= pulse_chan + 1;
        seen_mask  <= abort.chan_mask;
      end
      if (abort.flush) begin
        pulse_flush <= pulse_flush + 1;
      end
      if (chan_reset != '0) begin
        pulse_reset <= pulse_reset + 1;
        seen_reset  <= chan_reset;
      end
    end
  end

  task automatic test_commands();
    logic [NUM_CHANNELS-1:0] mask = NUM_CHANNELS'(32'h5);
    pulse_tag   = 0;
    pulse_chan  = 0;
    pulse_flush = 0;
    pulse_reset = 0;
    wr(16'h018, 32'hDEAD_BEEF, 1'b0);
    check(pulse_tag == 1 && seen_tag == 16'hBEEF, $sformatf(
          "abort tag: %0d pulses, tag %h", pulse_tag, seen_tag));
    wr(16'h01C, 32'hFFFF_FFF0 | 32'(mask), 1'b0);
    check(pulse_chan == 1 && seen_mask == mask, "abort chan pulse or mask");
    wr(16'h020, 32'h0, 1'b0);
    check(pulse_flush == 0, "flush pulse on a write of 0");
    wr(16'h020, 32'h1, 1'b0);
    check(pulse_flush == 1, "flush pulse missing");
    wr(16'h024, 32'(mask), 1'b0);
    check(pulse_reset == 1 && seen_reset == mask, "chan reset pulse or mask");
    wr(16'h024, 32'h0, 1'b0);
    check(pulse_reset == 1, "chan reset pulse on a write of 0");
    wr(16'h018, 32'h1234, 1'b0);
    wr(16'h018, 32'h5678, 1'b0);
    check(pulse_tag == 3 && seen_tag == 16'h5678, "second abort tag");
  endtask

  task automatic test_outputs();
    wr(16'h100, 32'h1234_5678, 1'b0);
    wr(16'h104, 32'h9ABC_DEF0, 1'b0);
    wr(16'h108, 32'h5, 1'b0);
    wr(16'h10C, 32'h1F, 1'b0);
    wr(16'h120, 32'h0000_1040, 1'b0);
    wr(16'h124, 32'h0000_0002, 1'b0);
    wr(16'h128, 32'hC, 1'b0);
    wr(16'h12C, 32'hABC, 1'b0);
    wr(16'h140, 32'hFFFF_FFFF, 1'b0);
    wr(16'h144, 32'h0000_0003, 1'b0);
    wr(16'h148, 32'h4, 1'b0);
    wr(16'h14C, 32'h9, 1'b0);
    wr(16'h008, 32'h5, 1'b0);
    wr(16'h028, 32'h0000_00FF, 1'b0);
    wr(16'h02C, 32'h0000_0101, 1'b0);
    wr(16'h030, 32'h0000_0202, 1'b0);
    wr(16'h034, 32'h0000_0000, 1'b0);
    wr(16'h038, 32'h0000_003F, 1'b0);
    wr(16'h200, 32'h0000_0523, 1'b0);
    wr(16'h204, 32'h0000_00FF, 1'b0);
    wr(16'h208, 32'hCAFE_F00D, 1'b0);
    wr(16'h20C, 32'h0000_A3C8, 1'b0);
    wr(16'h210, 32'h0000_7777, 1'b0);
    wr(16'h214, 32'h0003_8888, 1'b0);
    wr(16'h218, 32'h0000_1117, 1'b0);
    wr(16'h21C, 32'hFFAB_4321, 1'b0);
    wr(16'h224, 32'h1234_5678, 1'b0);
    check(job_cfg.host.base == 64'h9ABC_DEF0_1234_5640, "host base");
    check(job_cfg.host.size_log2 == 5 && job_cfg.host.tail == 16'h1F && job_cfg.host.enable,
          "host size, tail or enable");
    check(job_cfg.gc.base == 64'h2_0000_1040 && job_cfg.gc.size_log2 == 12, "gc base or size");
    check(job_cfg.gc.tail == 16'hABC && !job_cfg.gc.enable, "gc tail or enable");
    check(job_cfg.cpl.base == 64'h3_FFFF_FFF0 && job_cfg.cpl.size_log2 == 4, "cq base or size");
    check(job_cfg.cpl.head == 16'h9 && job_cfg.cpl.enable, "cq head or enable");
    check(
        job_cfg.timeout_prescale == 16'hFF && job_cfg.timeout_host == 16'h101
              && job_cfg.timeout_gc == 16'h202 && job_cfg.gc_guard == 8'h0,
        "timeouts or guard");
    check(chan_credits == 6'd63, "credits");
    check(t1_k == 3'd3 && t1_beta == 2'd2 && t1_alpha == 3'd5, "t1 k, beta or alpha");
    check(t1_iter_cap == 8'hFF && t1_seed == 32'hCAFE_F00D, "t1 cap or seed");
    check(t2_ctrl == 16'hA3C8 && erased_threshold == 16'h7777 && skip_threshold == 16'h8888,
          "t2 ctrl or thresholds");
    check(t2_wait_limit == 4'd3, "t2 wait limit");
    check(ladder == 16'h1117, "ladder");
    check(
        tracker.threshold == 16'h4321 && tracker.enable && tracker.corrected_shift == 3'd5
          && tracker.ones_shift == 4'hA && tracker.ones_enable && tracker.max_step == 3'd7
          && tracker.step_threshold[2] == 16'h5678 && tracker.step_threshold[3] == 16'h1234,
        "tracker fields");
    rl_writes = 0;
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int d = 0; d < 8; d++) begin
        wr(16'h400 + 16'(4 * (8 * c + d)), 32'h1000_0000 * c + 32'h0101_0101 * d, 1'b0);
        wr(16'h600 + 16'(4 * (8 * c + d)), 32'(8 * c + d + 100), 1'b0);
      end
    end
    for (int i = 0; i < 16; i++) begin
      wr(16'h500 + 16'(4 * i), 32'(i * 7 + 3), 1'b0);
    end
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int d = 0; d < 8; d++) begin
        check(llr_table[c][d] == 32'h1000_0000 * c + 32'h0101_0101 * d, $sformatf(
              "llr table %0d %0d", c, d));
        check(rl_offset[c][d] == 8'(8 * c + d + 100), $sformatf("rl offset %0d %0d", c, d));
        rd_check(16'h600 + 16'(4 * (8 * c + d)), 32'(8 * c + d + 100));
      end
    end
    for (int i = 0; i < 16; i++) begin
      check(retry_table[i] == 8'(i * 7 + 3), $sformatf("retry table %0d", i));
    end
    check(rl_writes == NUM_CHANNELS * 8, $sformatf("%0d offset writes passed on", rl_writes));

    // an offset that the tracker moves is read back from it
    rl_offset[NUM_CHANNELS-1][7] = 8'hC3;
    rd_check(16'h600 + 16'(4 * (8 * NUM_CHANNELS - 1)), 32'hC3);
    wr(16'h008, 32'h0, 1'b0);
  endtask

  task automatic test_status();
    job_status = '0;
    job_status.host_head = 16'h0123;
    job_status.gc_head = 16'h0456;
    job_status.cpl_tail = 16'h0789;
    job_status.host_halted = 1'b1;
    job_status.cpl_halted = 1'b1;
    job_status.jobs_active = (SLOT_W + 1)'(JOB_SLOTS);
    rd_check(16'h00C, 32'h5 | (32'(JOB_SLOTS) << 16));
    rd_check(16'h110, 32'h123);
    rd_check(16'h130, 32'h456);
    rd_check(16'h150, 32'h789);
    job_status = '0;
    job_status.gc_halted = 1'b1;
    rd_check(16'h00C, 32'hA);
    axi_busy = 1'b1;
    rd_check(16'h00C, 32'h2);
    axi_busy   = 1'b0;
    job_status = '0;
    rd_check(16'h00C, 32'h8);
  endtask

  task automatic test_table_window();
    logic [31:0] data;
    logic err;
    int prior;
    logic [15:0] addrs[] = '{16'h1000, 16'h1004, 16'h10E4, 16'h10FC, 16'h8000, 16'h8AFC, 16'hFFFC};
    foreach (addrs[i]) begin
      prior = ct_requests;
      rd(addrs[i], data, addrs[i][3:2] == 2'b11);
      check(ct_requests == prior + 1 && ct_last_addr == addrs[i] && !ct_last_write, $sformatf(
            "table read %h not forwarded", addrs[i]));
      check(data == (addrs[i][3:2] == 2'b11 ? 32'h0 : {16'hC7AB, addrs[i]}), $sformatf(
            "table read %h data %h", addrs[i], data));
      wr(addrs[i], 32'h5A5A_0000 | 32'(i), addrs[i][3:2] == 2'b11);
      check(
          ct_requests == prior + 2 && ct_last_addr == addrs[i] && ct_last_write
                && ct_last_wdata == (32'h5A5A_0000 | 32'(i)),
          $sformatf("table write %h not forwarded", addrs[i]));
    end

    // the error log window goes to its own port
    begin
      logic [15:0] log_addrs[] = '{16'h0700, 16'h0720, 16'h074C, 16'h07F0, 16'h0800, 16'h08FC};
      foreach (log_addrs[i]) begin
        int prior_log = log_requests;
        prior = ct_requests;
        rd(log_addrs[i], data, log_addrs[i][3:2] == 2'b11);
        check(log_requests == prior_log + 1 && ct_requests == prior && log_last_addr == log_addrs[i]
              && !log_last_write, $sformatf("log read %h not forwarded", log_addrs[i]));
        check(data == (log_addrs[i][3:2] == 2'b11 ? 32'h0 : {16'h106C, log_addrs[i]}),
              $sformatf("log read %h data %h", log_addrs[i], data));
        wr(log_addrs[i], 32'h0F0F_0000 | 32'(i), log_addrs[i][3:2] == 2'b11);
        check(log_requests == prior_log + 2 && log_last_write
              && log_last_wdata == (32'h0F0F_0000 | 32'(i)), $sformatf(
              "log write %h not forwarded", log_addrs[i]));
      end
      prior = log_requests;
      rd(16'h0702, data, 1'b1);
      apb(1'b1, 16'h0708, 32'h1, 4'h1, data, err);
      check(err && log_requests == prior, "refused log access forwarded");
    end

    // refused here, never forwarded
    prior = ct_requests;
    apb(1'b1, 16'h8004, 32'h1, 4'h3, data, err);
    check(err, "partial strobe in the table window accepted");
    rd(16'h8002, data, 1'b1);
    wr(16'h1001, 32'h0, 1'b1);
    check(ct_requests == prior, "refused table access forwarded");
  endtask

  task automatic test_back_to_back();
    // setup directly after the previous access, no idle cycle
    logic [31:0] seen[4];
    @(negedge clk);
    for (int i = 0; i < 4; i++) begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = (i < 2);
      paddr = (i % 2 == 0) ? 16'h02C : 16'h030;
      pwdata = 32'h100 + 32'(i);
      pstrb = pwrite ? 4'hF : 4'h0;
      @(negedge clk);
      penable = 1'b1;
      check(!pready, "back to back: no wait state");
      @(negedge clk);
      check(pready && !pslverr, "back to back: pready");
      seen[i] = prdata;
      @(negedge clk);
    end
    psel = 1'b0;
    penable = 1'b0;
    check(seen[2] == 32'h100 && seen[3] == 32'h101, $sformatf(
          "back to back reads %h %h", seen[2], seen[3]));
  endtask

  task automatic test_reset_in_traffic();
    // reset in the middle of an access, then an access in the first cycle after reset
    wr(16'h014, 32'h01, 1'b0);
    @(negedge clk);
    irq_events = 10'h001;
    @(negedge clk);
    irq_events = 10'h000;
    check(irq, "irq prior reset");
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = 16'h014;
    pwdata = 32'hFF;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    @(negedge clk);
    check(pready, "pready before reset");
    rst_n = 1'b0;
    #1;
    check(!pready, "pready in the first cycle of reset");
    @(negedge clk);
    check(!pready && !irq, "pready or irq during reset");
    @(negedge clk);
    check(!pready, "pready during reset");
    psel = 1'b0;
    penable = 1'b0;
    rst_n = 1'b1;
    check(!pready, "pready at reset release");
    begin
      logic [31:0] data;
      logic err;
      // the setup phase is in the first cycle after reset
      psel   = 1'b1;
      pwrite = 1'b0;
      paddr  = 16'h014;
      pstrb  = 4'h0;
      @(negedge clk);
      penable = 1'b1;
      check(!pready, "first access after reset: wait state");
      @(negedge clk);
      check(pready, "first access after reset: pready");
      data = prdata;
      err  = pslverr;
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      check(!err && data == 32'h0, $sformatf("IRQ_ENABLE after reset in traffic %h", data));
    end
  endtask

  initial begin
    job_status = '0;
    build_map();
    reset_dut(4);
    test_reset_values();
    test_reset_outputs();
    test_access_types();
    test_t1_fields();
    reset_dut(2);
    test_errors();
    test_size_against_indices();
    test_irq();
    test_commands();
    test_outputs();
    test_status();
    test_table_window();
    test_back_to_back();
    test_reset_in_traffic();
    reset_dut(3);
    test_reset_values();
    test_reset_outputs();
    if (errors == 0 && checks > 500) begin
      $display("PASS: %s (%0d checks)", TEST_NAME, checks);
      $finish;
    end else begin
      $display("FAIL: %s: %0d of %0d checks failed", TEST_NAME, errors, checks);
      $fatal(1);
    end
  end

  initial begin
    #5_000_000;
    $display("FAIL: %s: timeout", TEST_NAME);
    $fatal(1);
  end

endmodule
