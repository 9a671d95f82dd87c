module tb_err_log;
  import cel_pkg::*;
  import cel_log_pkg::*;

  localparam int unsigned SOURCES = 4;
  localparam int unsigned COPY_SOURCE = SOURCES + 1;
  localparam int unsigned MERGED = COPY_SOURCE + LOG_COPIES;
  localparam int unsigned HOLD_EPOCH = log_hold_epoch(MERGED);
`ifdef CEL_SMALL
  localparam string TEST_NAME = "unit-log-small";
`else
  localparam string TEST_NAME = "unit-log-large";
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic reg_valid = 1'b0;
  logic reg_write = 1'b0;
  logic [APB_ADDR_W-1:0] reg_addr = '0;
  logic [APB_DATA_W-1:0] reg_wdata = '0;
  logic reg_ready;
  logic [APB_DATA_W-1:0] reg_rdata;
  logic reg_err;

  logic read_job_valid = 1'b0;
  logic read_job_ready = 1'b1;
  logic [SLOT_W-1:0] read_job_slot = '0;
  logic [CHAN_W-1:0] read_job_channel = '0;
  logic [DIE_W-1:0] read_job_die = '0;
  cel_page_t read_job_page = '0;
  logic write_job_valid = 1'b0;
  logic [SLOT_W-1:0] write_job_slot = '0;
  logic [CHAN_W-1:0] write_job_channel = '0;
  logic [DIE_W-1:0] write_job_die = '0;
  cel_page_t write_job_page = '0;
  logic [SLOT_W-1:0] tag_slot;
  logic [15:0] tag;
  logic post_valid = 1'b0;
  logic [SLOT_W-1:0] post_slot = '0;
  logic alloc_valid = 1'b0;
  logic [SLOT_W-1:0] alloc_slot = '0;
  logic [JOB_SLOTS-1:0] slot_draining;
  logic [NUM_CODES-1:0] copy_bad[LOG_COPIES];
  cel_log_event_t copy_job[LOG_COPIES];

  logic result_valid = 1'b0;
  logic result_ready_out;
  cel_log_result_t result_in = '0;
  logic result_valid_out;
  logic result_ready = 1'b1;
  cel_result_t result_out;

  logic [SOURCES-1:0] event_valid = '0;
  cel_log_event_t events[SOURCES];
  logic [1:0] irq_events;

  // reference state: the job record of each slot and the tags the job manager would give
  int unsigned location[JOB_SLOTS];
  bit [31:0] pages[JOB_SLOTS];
  bit written_job[JOB_SLOTS];
  bit recorded[JOB_SLOTS];
  bit [15:0] tags[JOB_SLOTS];
  bit posted[JOB_SLOTS];
  cel_log_entry_t sent[MERGED][$];
  longint unsigned hist_expected[LOG_TIERS][LOG_BINS];
  longint unsigned rungs_expected[LOG_RUNGS];
  longint unsigned hints_expected[LOG_DIES];
  int refresh_corrected = 0;
  int refresh_rung = 0;
  int overflow_pulses = 0;
  int errors = 0;
  int checks = 0;
  int logged = 0;
  int ecc_checks = 0;
  bit late_events = 1'b0;
  int late_raised = 0;

  always #5 clk = ~clk;

  longint unsigned cycle = 0;

  always @(posedge clk) cycle++;

  cel_err_log #(
      .SOURCES(SOURCES)
  ) dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_reg_valid   (reg_valid),
      .i_reg_write   (reg_write),
      .i_reg_addr    (reg_addr),
      .i_reg_wdata   (reg_wdata),
      .o_reg_ready   (reg_ready),
      .o_reg_rdata   (reg_rdata),
      .o_reg_err     (reg_err),
      .i_read_job_valid   (read_job_valid),
      .i_read_job_ready   (read_job_ready),
      .i_read_job_slot    (read_job_slot),
      .i_read_job_channel (read_job_channel),
      .i_read_job_die     (read_job_die),
      .i_read_job_page    (read_job_page),
      .i_write_job_valid  (write_job_valid),
      .i_write_job_ready  (1'b1),
      .i_write_job_slot   (write_job_slot),
      .i_write_job_channel(write_job_channel),
      .i_write_job_die    (write_job_die),
      .i_write_job_page   (write_job_page),
      .i_write_done_valid (1'b0),
      .i_write_done_ready (1'b1),
      .i_write_done       ('0),
      .o_tag_slot         (tag_slot),
      .i_tag              (tag),
      .i_post_valid       (post_valid),
      .i_post_slot        (post_slot),
      .i_alloc_valid      (alloc_valid),
      .i_alloc_slot       (alloc_slot),
      .o_slot_draining    (slot_draining),
      .i_result_valid(result_valid),
      .o_result_ready(result_ready_out),
      .i_result      (result_in),
      .o_result_valid(result_valid_out),
      .i_result_ready(result_ready),
      .o_result      (result_out),
      .i_event_valid (event_valid),
      .i_event       (events),
      .i_copy_bad    (copy_bad),
      .i_copy_job    (copy_job),
      .o_irq_events  (irq_events)
  );

  // the job manager's tag lookup, combinational
  assign tag = tags[tag_slot];

  always @(posedge clk) begin
    if (rst_n && irq_events[1]) overflow_pulses++;
  end

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      errors++;
      if (errors < 20) $display("ERROR %0t: %s", $time, what);
    end
  endtask

  task automatic reg_access(input bit write, input logic [15:0] addr, input logic [31:0] data,
                            output logic [31:0] rdata, output logic err);
    @(negedge clk);
    reg_valid = 1'b1;
    reg_write = write;
    reg_addr  = addr;
    reg_wdata = data;
    do @(posedge clk); while (!reg_ready);
    rdata = reg_rdata;
    err   = reg_err;
    #1 reg_valid = 1'b0;
  endtask

  task automatic reg_wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err = 0);
    logic [31:0] rdata;
    logic err;
    reg_access(1'b1, addr, data, rdata, err);
    check(err == expect_err, $sformatf("write %h: error %0b", addr, err));
  endtask

  task automatic reg_rd(input logic [15:0] addr, output logic [31:0] data);
    logic err;
    reg_access(1'b0, addr, '0, data, err);
    check(!err, $sformatf("read %h refused", addr));
  endtask

  function automatic cel_log_entry_t random_entry(int source);
    cel_log_entry_t e;
    e = cel_log_entry_t'({$urandom(), $urandom(), $urandom()});
    e.kind = cel_log_kind_e'(4'($urandom_range(1, 12)));
    e.tier = cel_log_tier_e'(2'($urandom_range(0, 2)));
    e.detail = 4'(source);
    return e;
  endfunction

  // a read job on one slot and, with write_slot >= 0, a write job on another in the same cycle;
  // a read job held back by a stalled sequencer is recorded only when taken
  task automatic new_job(int slot, int write_slot = -1, bit stall = 0, bit keep_tag = 0);
    @(negedge clk);
    if (!keep_tag) tags[slot] = 16'($urandom());
    read_job_valid = 1'b1;
    read_job_slot = SLOT_W'(slot);
    read_job_channel = CHAN_W'($urandom_range(0, NUM_CHANNELS - 1));
    read_job_die = DIE_W'($urandom_range(0, DIES_PER_CHANNEL - 1));
    read_job_page = cel_page_t'($urandom());
    location[slot] = {read_job_channel, read_job_die};
    pages[slot] = read_job_page;
    written_job[slot] = 1'b0;
    recorded[slot] = 1'b1;
    if (write_slot >= 0) begin
      tags[write_slot] = 16'($urandom());
      write_job_valid = 1'b1;
      write_job_slot = SLOT_W'(write_slot);
      write_job_channel = CHAN_W'($urandom_range(0, NUM_CHANNELS - 1));
      write_job_die = DIE_W'($urandom_range(0, DIES_PER_CHANNEL - 1));
      write_job_page = cel_page_t'($urandom());
      location[write_slot] = {write_job_channel, write_job_die};
      pages[write_slot] = write_job_page;
      written_job[write_slot] = 1'b1;
      recorded[write_slot] = 1'b1;
    end
    if (stall) begin
      read_job_ready = 1'b0;
      @(negedge clk);
      write_job_valid = 1'b0;
      read_job_ready = 1'b1;
    end
    @(negedge clk);
    read_job_valid  = 1'b0;
    write_job_valid = 1'b0;
  endtask

  task automatic new_write_job(int slot);
    @(negedge clk);
    tags[slot] = 16'($urandom());
    write_job_valid = 1'b1;
    write_job_slot = SLOT_W'(slot);
    write_job_channel = CHAN_W'($urandom_range(0, NUM_CHANNELS - 1));
    write_job_die = DIE_W'($urandom_range(0, DIES_PER_CHANNEL - 1));
    write_job_page = cel_page_t'($urandom());
    location[slot] = {write_job_channel, write_job_die};
    pages[slot] = write_job_page;
    written_job[slot] = 1'b1;
    recorded[slot] = 1'b1;
    @(negedge clk);
    write_job_valid = 1'b0;
  endtask

  // the fields the log fills in for an event of a slot; the page keeps the source's frame, and
  // an end keeps the job type it carries in the detail for kinds 6 to 8 only
  function automatic cel_log_entry_t located(cel_log_entry_t e, int slot, bit job_end);
    logic frame = e.page.frame;
    {e.channel, e.die} = recorded[slot] ? 6'(location[slot]) : 6'd0;
    e.tag = posted[slot] ? 16'd0 : tags[slot];
    e.page = recorded[slot] ? pages[slot] : 32'd0;
    if (recorded[slot]) e.page.frame = frame;
    if (job_end && !(e.kind inside {LOG_BUS_ERROR, LOG_TIMEOUT, LOG_ABORT})) e.detail = 4'd0;
    return e;
  endfunction

  // an event on each source set in the mask, all in one cycle, and the slot's post with them
  task automatic report(logic [SOURCES-1:0] mask, bit with_slot = 0, int slot = -1,
                        bit with_post = 0);
    @(negedge clk);
    for (int s = 0; s < SOURCES; s++) begin
      cel_log_entry_t e = random_entry(s + 1);
      events[s].entry = e;
      events[s].slot_valid = with_slot;
      events[s].job_end = 1'b0;
      events[s].slot = SLOT_W'(slot >= 0 ? slot : $urandom_range(0, JOB_SLOTS / 2 - 1));
      if (with_slot) e = located(e, int'(events[s].slot), 0);
      if (mask[s]) sent[s+1].push_back(e);
      ecc_checks++;
      check(log_ecc_causes(mask[s], e.kind
            ) == {mask[s] && e.kind == 4'd4, mask[s] && e.kind == 4'd3}, $sformatf(
            "ecc causes of kind %0d", e.kind));
    end
    event_valid = mask;
    if (with_post) begin
      post_valid = 1'b1;
      post_slot = SLOT_W'(slot);
      posted[slot] = 1'b1;
    end
    @(negedge clk);
    event_valid = '0;
    if (with_post) begin
      post_valid = 1'b0;
      check(slot_draining[slot], $sformatf("slot %0d not held after its post", slot));
    end
  endtask

  function automatic int bin_of(int corrected);
    int b = 0;
    while (b < LOG_BINS - 1 && corrected >= (1 << b)) b++;
    return b;
  endfunction

  // a result through the pass, with the hint rule of the specification
  task automatic send_result(int slot, cel_status_e status, int c01, int c10, int rung,
                             cel_log_tier_e tier, bit hint_in = 0);
    bit ok = (status == ST_OK);
    int corrected = c01 + c10;
    bit hint = ok && ((refresh_corrected != 0 && corrected >= refresh_corrected)
                      || (refresh_rung != 0 && rung >= refresh_rung));
    @(negedge clk);
    result_in = '0;
    result_in.result.slot = SLOT_W'(slot);
    result_in.result.status = status;
    result_in.result.corrected_0to1 = 16'(c01);
    result_in.result.corrected_1to0 = 16'(c10);
    result_in.result.rung = 8'(rung);
    result_in.result.refresh_hint = hint_in;
    result_in.tier = tier;
    result_valid = 1'b1;
    result_ready = 1'b0;
    #1;
    check(result_valid_out && !result_ready_out, "valid or ready not passed through");
    check(result_out.refresh_hint == (hint || hint_in), $sformatf(
          "hint %0b for %0d corrected at rung %0d, thresholds %0d %0d",
          result_out.refresh_hint,
          corrected,
          rung,
          refresh_corrected,
          refresh_rung
          ));
    check(
        result_out.slot == SLOT_W'(slot) && result_out.corrected_0to1 == 16'(c01)
          && result_out.rung == 8'(rung) && result_out.status == status,
        "result changed");
    @(negedge clk);
    result_ready = 1'b1;
    @(negedge clk);
    result_valid = 1'b0;
    if (ok && tier != LOG_TIER_NONE) hist_expected[tier==LOG_TIER_2][bin_of(corrected)]++;
    rungs_expected[rung<LOG_RUNGS?rung : LOG_RUNGS-1]++;
    if (hint) hints_expected[location[slot]]++;
    // a dropped job (ABORTED) is logged by the job manager's end event, not here
    if (status inside {ST_UNCORRECTABLE, ST_BUS_ERROR, ST_ECC_ERROR}) begin
      cel_log_entry_t e = '0;
      e.kind = status == ST_UNCORRECTABLE ? LOG_UNCORRECTABLE : status == ST_BUS_ERROR
          ? LOG_BUS_ERROR : LOG_ECC_ERROR;
      e.tier = tier;
      e.rung = 8'(rung);
      sent[0].push_back(located(e, slot, 1));
    end
    // every result but a dropped one ends its job's record
    if (status != ST_ABORTED) recorded[slot] = 1'b0;
  endtask

  // a job manager end event of a slot on source 0 of the top's list, with the job type
  task automatic report_end(int slot, cel_log_kind_e kind, bit write);
    cel_log_entry_t e = '0;
    @(negedge clk);
    e.kind = kind;
    e.detail = write ? LOG_JOB_WRITE : 4'd0;
    events[0] = '0;
    events[0].entry = e;
    events[0].slot_valid = 1'b1;
    events[0].job_end = 1'b1;
    events[0].slot = SLOT_W'(slot);
    sent[1].push_back(located(e, slot, 1));
    recorded[slot] = 1'b0;
    event_valid = SOURCES'(1);
    @(negedge clk);
    event_valid = '0;
  endtask

  // pops every entry and matches it against the oldest unmatched event of its source; with
  // tail_optional the last event of a source may be missing, and those are counted in tails
  int tails;

  task automatic drain(input int expected_count, input bit tail_optional = 0);
    logic [31:0] status;
    logic [31:0] word[3];
    int count = 0;
    // let the queues and the merge settle first
    repeat (2 * MERGED + 4) @(negedge clk);
    reg_rd(LOG_A_STATUS, status);
    if (expected_count >= 0)
      check(int'(status[15:0]) == expected_count, $sformatf(
            "log holds %0d entries, expected %0d", status[15:0], expected_count));
    else expected_count = int'(status[15:0]);
    forever begin
      cel_log_entry_t got;
      int source;
      for (int i = 0; i < 3; i++) reg_rd(LOG_A_HEAD + 16'(4 * i), word[i]);
      if (!word[0][31]) break;
      got = '0;
      {got.rung, got.die, got.channel, got.tier, got.detail, got.kind} = word[0][23:0];
      got.memory = word[0][29:24];
      check(word[0][30] == 1'b0, "reserved bit 30 of LOG_HEAD0 set");
      got.tag  = word[1][15:0];
      got.page = word[2];
      source   = -1;
      for (int q = 0; q < MERGED; q++) begin
        if (source < 0 && sent[q].size() != 0 && got == sent[q][0]) source = q;
      end
      if (source < 0) begin
        check(1'b0, $sformatf("entry %h is no source's oldest waiting event", got));
        for (int q = 0; q < MERGED; q++)
          if (sent[q].size() != 0 && errors < 20) $display("  source %0d waits with %h", q, sent[q][0]);
      end else begin
        void'(sent[source].pop_front());
      end
      reg_wr(LOG_A_CTRL, 32'h1);
      count++;
      logged++;
    end
    check(count == expected_count, $sformatf("popped %0d, expected %0d", count, expected_count));
    tails = 0;
    for (int s = 0; s < MERGED; s++) begin
      if (tail_optional && sent[s].size() == 1) begin
        void'(sent[s].pop_front());
        tails++;
      end
      check(sent[s].size() == 0, $sformatf("%0d events of source %0d lost", sent[s].size(), s));
      sent[s].delete();
    end
  endtask

  task automatic check_counters();
    logic [31:0] data;
    for (int t = 0; t < LOG_TIERS; t++) begin
      for (int b = 0; b < LOG_BINS; b++) begin
        reg_rd(LOG_A_HIST + 16'(4 * (LOG_BINS * t + b)), data);
        check(data == 32'(hist_expected[t][b]), $sformatf(
              "tier %0d bin %0d: %0d, expected %0d", t + 1, b, data, hist_expected[t][b]));
      end
    end
    for (int r = 0; r < LOG_RUNGS; r++) begin
      reg_rd(LOG_A_RUNG + 16'(4 * r), data);
      check(data == 32'(rungs_expected[r]), $sformatf(
            "rung %0d: %0d, expected %0d", r, data, rungs_expected[r]));
    end
    for (int d = 0; d < LOG_DIES; d++) begin
      reg_rd(LOG_A_HINTS + 16'(4 * d), data);
      check(data == 32'(hints_expected[d]), $sformatf(
            "hints of die %0d: %0d, expected %0d", d, data, hints_expected[d]));
    end
  endtask

  task automatic test_simultaneous();
    // every source in one cycle, twice in a row: each queue holds two
    report('1);
    report('1);
    repeat (3 * MERGED) @(negedge clk);
    check(irq_events[0], "not-empty cause low with entries held");
    check(overflow_pulses == 0, "overflow with every event kept");
    drain(2 * SOURCES);
    @(negedge clk);
    check(!irq_events[0], "not-empty cause high after draining");
  endtask

  // every source on every cycle of a burst: round robin keeps the sources within one event, and
  // each source's kept events are in order with its refused ones missing
  task automatic test_fairness();
    logic [31:0] word[3];
    int count[MERGED];
    int low;
    int high;
    foreach (count[q]) count[q] = 0;
    for (int i = 0; i < 5 * SOURCES; i++) begin
      @(negedge clk);
      for (int s = 0; s < SOURCES; s++) begin
        cel_log_entry_t e = random_entry(s + 1);
        events[s].entry = e;
        events[s].slot_valid = 1'b0;
        events[s].job_end = 1'b0;
        sent[s+1].push_back(e);
      end
      event_valid = '1;
    end
    @(negedge clk);
    event_valid = '0;
    repeat (2 * MERGED + 4) @(negedge clk);
    forever begin
      cel_log_entry_t got;
      int source;
      int at;
      for (int i = 0; i < 3; i++) reg_rd(LOG_A_HEAD + 16'(4 * i), word[i]);
      if (!word[0][31]) break;
      got = '0;
      {got.rung, got.die, got.channel, got.tier, got.detail, got.kind} = word[0][23:0];
      got.memory = word[0][29:24];
      got.tag = word[1][15:0];
      got.page = word[2];
      source = int'(got.detail);
      at = -1;
      if (source >= 1 && source <= SOURCES) begin
        foreach (sent[source][k]) if (at < 0 && sent[source][k] == got) at = k;
      end
      check(at >= 0, $sformatf("burst entry %h is no later event of its source", got));
      if (at >= 0) begin
        repeat (at + 1) void'(sent[source].pop_front());
        count[source]++;
        logged++;
      end
      reg_wr(LOG_A_CTRL, 32'h1);
    end
    for (int q = 0; q < MERGED; q++) sent[q].delete();
    low = count[1];
    high = count[1];
    for (int q = 2; q <= SOURCES; q++) begin
      low = count[q] < low ? count[q] : low;
      high = count[q] > high ? count[q] : high;
    end
    check(high - low <= 1 && low >= 5, $sformatf("burst served %0d to %0d events per source", low,
                                                 high));
    reg_wr(LOG_A_CTRL, 32'h2);
    overflow_pulses = 0;
  endtask

  task automatic test_overflow();
    logic [31:0] data;
    int extra = 7;
    for (int i = 0; i < LOG_DEPTH + extra; i++) begin
      logic [SOURCES-1:0] mask = SOURCES'(1) << (i % SOURCES);
      report(mask);
      if (i >= LOG_DEPTH) void'(sent[i%SOURCES+1].pop_back());
      repeat (2) @(negedge clk);
    end
    repeat (4) @(negedge clk);
    reg_rd(LOG_A_DROPPED, data);
    check(data == 32'(extra), $sformatf("dropped %0d, expected %0d", data, extra));
    check(overflow_pulses == extra, $sformatf("%0d overflow pulses", overflow_pulses));
    reg_rd(LOG_A_STATUS, data);
    check(data[16] && data[15:0] == LOG_DEPTH, $sformatf("status %h when full", data));
    drain(LOG_DEPTH);
    reg_wr(LOG_A_CTRL, 32'h2);
    reg_rd(LOG_A_DROPPED, data);
    check(data == 0, "dropped count not cleared");
    reg_rd(LOG_A_STATUS, data);
    check(data == 0, $sformatf("status %h after clearing", data));
    overflow_pulses = 0;

    // a source reporting in three cycles in a row while the others keep the merge busy
    report('1);
    report('1);
    report('1);
    repeat (3 * MERGED) @(negedge clk);
    reg_rd(LOG_A_STATUS, data);
    begin
      logic [31:0] dropped;
      reg_rd(LOG_A_DROPPED, dropped);
      check(dropped != 0 && int'(data[15:0]) + int'(dropped) == 3 * SOURCES, $sformatf(
            "%0d logged and %0d dropped of %0d", data[15:0], dropped, 3 * SOURCES));
      check(overflow_pulses != 0, "no overflow cause for a refused event");
      drain(int'(data[15:0]), 1'b1);
      check(tails == int'(dropped), $sformatf(
            "%0d third events missing, %0d counted as dropped", tails, dropped));
    end
    reg_wr(LOG_A_CTRL, 32'h2);
    overflow_pulses = 0;
  endtask

  // clear in the cycle before, in and after the cycle that counts a sector
  task automatic test_clear_race();
    logic [31:0] data;
    for (int when = -1; when <= 1; when++) begin
      fork
        send_result(3, ST_OK, 2, 1, 5, LOG_TIER_1);
        begin
          // the result is taken at the end of the second cycle of send_result and counted at the
          // end of the third
          repeat (3 + when) @(negedge clk);
          reg_valid = 1'b1;
          reg_write = 1'b1;
          reg_addr  = LOG_A_HIST_CLEAR;
          reg_wdata = 32'h7;
          do @(posedge clk); while (!reg_ready);
          #1 reg_valid = 1'b0;
        end
      join
      repeat (2) @(negedge clk);
      foreach (hist_expected[t, b]) hist_expected[t][b] = 0;
      foreach (rungs_expected[r]) rungs_expected[r] = 0;
      foreach (hints_expected[d]) hints_expected[d] = 0;
      if (when <= 0) begin
        hist_expected[0][bin_of(3)] = 1;
        rungs_expected[5] = 1;
      end
      reg_rd(LOG_A_HIST + 16'(4 * bin_of(3)), data);
      check(data == 32'(hist_expected[0][bin_of(3)]), $sformatf(
            "clear %0d cycles from the increment: count %0d", when, data));
      check_counters();
    end
  endtask

  // ends of read and write jobs, the second end of a slot finding no record
  task automatic test_job_ends();
    cel_log_kind_e kinds[4] = '{LOG_BUS_ERROR, LOG_TIMEOUT, LOG_ABORT, LOG_ECC_ERROR};
    for (int i = 0; i < 40; i++) begin
      int slot = $urandom_range(JOB_SLOTS / 2, JOB_SLOTS - 1);
      int other = (slot + 1 + $urandom_range(0, JOB_SLOTS / 2 - 2)) % (JOB_SLOTS / 2) + JOB_SLOTS / 2;
      case (i % 4)
        0: new_job(slot);
        1: new_write_job(slot);
        2: new_job(slot, other);
        default: new_job(slot, other, 1);
      endcase
      report_end(slot, kinds[$urandom_range(0, 3)], written_job[slot]);
      if (i % 4 >= 2) report_end(other, kinds[$urandom_range(0, 3)], written_job[other]);
      if (i % 5 == 0) report_end(slot, kinds[$urandom_range(0, 3)], written_job[slot]);
      send_result(slot ^ 1, ST_UNCORRECTABLE, 0, 0, 3, LOG_TIER_2);
      send_result(slot ^ 1, ST_ABORTED, 0, 0, 3, LOG_TIER_2);
      if (i % 8 == 7) drain(-1);
    end
    drain(-1);
  endtask

  // Jobs that the job manager ends before handing them on have no record. Their ends give
  // channel, die and page 0, and the detail of kinds 6 to 8 is the job type that the end carries.
  task automatic test_unhandled_ends();
    cel_log_kind_e kinds[4] = '{LOG_BUS_ERROR, LOG_TIMEOUT, LOG_ABORT, LOG_ECC_ERROR};
    int ended = 0;
    int writes = 0;
    bit used[JOB_SLOTS];
    for (int i = 0; i < 4000 && ended < 16; i++) begin
      int slot = $urandom_range(JOB_SLOTS / 2, JOB_SLOTS - 1);
      // one end per slot, so that no tag changes while an end waits in the merge
      if (!recorded[slot] && !posted[slot] && !used[slot]) begin
        used[slot] = 1'b1;
        tags[slot] = 16'($urandom());
        written_job[slot] = (ended % 3 != 0);
        report_end(slot, kinds[ended%4], written_job[slot]);
        if (written_job[slot] && kinds[ended%4] != LOG_ECC_ERROR) writes++;
        ended++;
      end
    end
    check(ended == 16 && writes == 8, $sformatf("%0d ends of unhandled jobs, %0d of writes", ended,
                                                writes));
    drain(-1);
  endtask

  // copies marked bad, several in one cycle, cleared by a broadcast and marked again
  task automatic test_copies();
    logic [31:0] data;
    for (int round = 0; round < 3 * NUM_CODES; round++) begin
      @(negedge clk);
      for (int c = 0; c < LOG_COPIES; c++) begin
        if ($urandom_range(0, 2) == 0) begin
          int code = $urandom_range(0, NUM_CODES - 1);
          if (!copy_bad[c][code]) begin
            cel_log_entry_t e;
            // the job fields of the word, with a slot or without; kind, code and memory are the
            // log's own
            copy_job[c] = '0;
            copy_job[c].entry = random_entry(0);
            copy_job[c].slot_valid = 1'($urandom_range(0, 1));
            copy_job[c].job_end = 1'($urandom_range(0, 1));
            copy_job[c].slot = SLOT_W'($urandom_range(0, JOB_SLOTS / 2 - 1));
            e = copy_job[c].entry;
            e.kind = LOG_COPY_BAD;
            e.memory = c >= LOG_COPY_T1 ? 6'(24 + c - LOG_COPY_T1) : 6'(16 + c);
            e.detail = 4'(code);
            if (copy_job[c].slot_valid) e = located(e, int'(copy_job[c].slot), 0);
            sent[COPY_SOURCE+c].push_back(e);
            copy_bad[c][code] = 1'b1;
          end
        end else if ($urandom_range(0, 3) == 0) begin
          copy_bad[c] = copy_bad[c] & NUM_CODES'($urandom());
        end
      end
      @(negedge clk);
      foreach (copy_job[c]) copy_job[c] = '0;
      reg_rd(LOG_A_COPY_BAD0, data);
      check(data == {copy_bad[3], copy_bad[2], copy_bad[1], copy_bad[0]}, $sformatf(
            "COPY_BAD0 %h", data));
      reg_rd(LOG_A_COPY_BAD1, data);
      for (int e = 0; e < 4; e++)
        check(data[8*e+:8] == (e < NUM_T1 ? copy_bad[LOG_COPY_T1+e] : 8'h00), $sformatf(
              "COPY_BAD1 %h", data));
      if (round % 6 == 5) drain(-1);
    end
    drain(-1);
    reg_wr(LOG_A_COPY_BAD0, 0, 1);
  endtask

  task automatic test_results(int count);
    cel_status_e statuses[7] = '{ST_OK, ST_OK, ST_OK, ST_ERASED, ST_UNCORRECTABLE, ST_BUS_ERROR,
                                 ST_ABORTED};
    for (int i = 0; i < count; i++) begin
      int slot = $urandom_range(0, JOB_SLOTS - 1);
      int c01 = $urandom_range(0, 3) == 0 ? $urandom_range(0, 65535) : $urandom_range(0, 40);
      int c10 = $urandom_range(0, 40);
      if (i % 50 == 0) begin
        refresh_corrected = $urandom_range(0, 3) == 0 ? 0 : $urandom_range(1, 60);
        refresh_rung = $urandom_range(0, 2) == 0 ? 0 : $urandom_range(1, 17);
        reg_wr(LOG_A_REFRESH, 32'(refresh_rung << 16 | refresh_corrected) | 32'hAB00_0000);
        begin
          logic [31:0] data;
          reg_rd(LOG_A_REFRESH, data);
          check(data == 32'(refresh_rung << 16 | refresh_corrected), "REFRESH read back");
        end
      end
      // slots of the lower half keep their jobs while their events wait in the merge, and a slot
      // of the upper half is handed to a new job only once an earlier result of it has left
      if (i % 7 == 0 && slot >= JOB_SLOTS / 2) begin
        repeat (2 * MERGED) @(negedge clk);
        new_job(slot);
      end
      send_result(slot, statuses[$urandom_range(0, 6)], c01, c10, $urandom_range(0, 20),
                  cel_log_tier_e'(2'($urandom_range(0, 2))), $urandom_range(0, 9) == 0);
      if (i % 3 == 0) report(SOURCES'($urandom()), $urandom_range(0, 1));
      if (i % 20 == 19) drain(-1);
    end
  endtask

  // The job manager's side of a slot's reuse: the next job takes the slot and its new tag at
  // acceptance, reported to the log a cycle later. Events raised from the cycle after the post
  // until the next acceptance name no job.
  task automatic allocate(int slot);
    bit [15:0] old = tags[slot];
    @(negedge clk);
    do tags[slot] = 16'($urandom()); while (tags[slot] == old);
    @(negedge clk);
    alloc_valid = 1'b1;
    alloc_slot = SLOT_W'(slot);
    posted[slot] = 1'b0;
    @(negedge clk);
    alloc_valid = 1'b0;
  endtask

  // A job ends with its events still in the merge, its completion is posted at once together with
  // more events of the job, and the next job is accepted on the slot in the first cycle that the
  // hold allows and handed on. Every entry is matched against the tag and page of the job that
  // raised it. Slots are released at the end of an epoch, so each release gives the epoch's phase,
  // and round r is started so that its post comes r cycles (modulo the epoch) before the end of an
  // epoch. With +LATE_EVENTS the job also raises events after its post, which breaks the sources'
  // rule, so a_event_before_post must fire once for each of them.
  task automatic test_slot_reuse();
    longint unsigned epoch_end = 0;
    longint unsigned lead = 0;
    for (int round = 0; round < 2 * HOLD_EPOCH; round++) begin
      int slot = JOB_SLOTS / 2 + round % (JOB_SLOTS / 2);
      int held = 0;
      longint unsigned start;
      longint unsigned posted_at;
      @(negedge clk);
      if (round > 0) begin
        while ((cycle + lead + longint'(round % HOLD_EPOCH) - epoch_end) % HOLD_EPOCH != 0)
          @(negedge clk);
      end
      start = cycle;
      allocate(slot);
      repeat (2) @(negedge clk);
      new_job(slot, -1, 0, 1);
      report('1, 1, slot);
      report('1, 1, slot);
      send_result(slot, ST_UNCORRECTABLE, 0, 0, 4, LOG_TIER_2);
      posted_at = cycle + 1;
      lead = posted_at - start;
      report('1, 1, slot, 1);

      // the next job at once, after late events of the ended job with +LATE_EVENTS
      fork
        if (late_events) begin
          repeat (MERGED) @(negedge clk);
          report('1, 1, slot);
          late_raised += SOURCES;
        end
        begin
          while (slot_draining[slot] && held < 4 * HOLD_EPOCH) begin
            @(negedge clk);
            held++;
          end
          epoch_end = cycle - 1;
          allocate(slot);
        end
      join
      check(epoch_end - posted_at >= HOLD_EPOCH && epoch_end - posted_at < 2 * HOLD_EPOCH,
            $sformatf("slot %0d released %0d cycles after its post, epoch %0d", slot,
                      epoch_end + 1 - posted_at, HOLD_EPOCH));
      if (round > 0) begin
        check((epoch_end - posted_at) % HOLD_EPOCH == longint'(round % HOLD_EPOCH), $sformatf(
              "post of round %0d %0d cycles before the end of an epoch", round,
              (epoch_end - posted_at) % HOLD_EPOCH));
      end
      repeat (2) @(negedge clk);
      new_job(slot, -1, 0, 1);
      report('1, 1, slot);
      send_result(slot, ST_BUS_ERROR, 0, 0, 1, LOG_TIER_1);
      drain((late_events ? 5 : 4) * SOURCES + 2);
    end
  endtask

  task automatic test_registers();
    logic [31:0] data;
    reg_wr(LOG_A_STATUS, 0, 1);
    reg_wr(LOG_A_HEAD, 0, 1);
    reg_wr(LOG_A_RUNG, 0, 1);
    reg_wr(16'h071C, 0, 1);
    reg_wr(LOG_A_HINTS + 16'(4 * LOG_DIES), 0, 1);
    reg_wr(16'h0702, 0, 1);
    reg_rd(LOG_A_CTRL, data);
    check(data == 0, "LOG_CTRL reads zero");
    reg_rd(LOG_A_HEAD, data);
    check(data == 0, "head of an empty log");
    reg_wr(LOG_A_CTRL, 1);
    reg_rd(LOG_A_STATUS, data);
    check(data == 0, "pop of an empty log");
  endtask

  initial begin
    foreach (location[i]) location[i] = 0;
    foreach (posted[i]) posted[i] = 1'b0;
    foreach (events[s]) events[s] = '0;
    foreach (copy_bad[c]) copy_bad[c] = '0;
    foreach (copy_job[c]) copy_job[c] = '0;
    late_events = $test$plusargs("LATE_EVENTS");
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int slot = 0; slot < JOB_SLOTS; slot += 2) new_job(slot, slot + 1, slot % 8 == 2);
    test_registers();
    test_copies();
    test_job_ends();
    test_unhandled_ends();
    test_simultaneous();
    test_overflow();
    test_fairness();
    test_clear_race();
    test_slot_reuse();
    test_results(600);
    drain(-1);
    check_counters();
    if (checks < 1000 || logged < 100) begin
      $display("FAIL: %s: only %0d checks and %0d entries", TEST_NAME, checks, logged);
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL: %s: %0d of %0d checks", TEST_NAME, errors, checks);
      $fatal(1);
    end
    if (late_events) $display("late events raised: %0d", late_raised);
    $display("PASS: %s: %0d checks, %0d entries, %0d events with their ECC causes", TEST_NAME,
             checks, logged, ecc_checks);
    $finish;
  end

endmodule
