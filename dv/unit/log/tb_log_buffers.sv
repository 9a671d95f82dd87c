module tb_log_buffers;
  import cel_pkg::*;
  import cel_log_pkg::*;

  localparam int unsigned ENTRIES = HARD_SLOTS + RECOVERY_SLOTS;
  localparam int unsigned CYCLES = 4000;
`ifdef CEL_SMALL
  localparam string TEST_NAME = "unit-log-buffers-small";
`else
  localparam string TEST_NAME = "unit-log-buffers";
`endif

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic owner_valid = 1'b0;
  cel_log_owner_t owner = '0;
  logic [FB_STREAMS-1:0] corrected = '0;
  logic [FB_STREAMS-1:0] uncorrectable = '0;
  cel_fb_slot_t [FB_STREAMS-1:0] buffer = '0;
  logic [FB_STREAMS-1:0] event_valid;
  cel_log_event_t events[FB_STREAMS];
  cel_fb_slot_t lookup_buffer = '0;
  logic [SLOT_W-1:0] lookup_slot;
  logic lookup_frame;
  logic [7:0] lookup_rung;

  // reference table, by hard-read slot and then recovery slot
  bit known[ENTRIES];
  bit [SLOT_W-1:0] slot_of[ENTRIES];
  bit frame_of[ENTRIES];
  bit [7:0] rung_of[ENTRIES];

  int errors = 0;
  int checks = 0;
  int events_checked = 0;
  int owner_writes = 0;

  always #5 clk = ~clk;

  cel_log_buffers dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_owner_valid  (owner_valid),
      .i_owner        (owner),
      .i_corrected    (corrected),
      .i_uncorrectable(uncorrectable),
      .i_buffer       (buffer),
      .o_event_valid  (event_valid),
      .o_event        (events),
      .i_lookup_buffer(lookup_buffer),
      .o_lookup_slot  (lookup_slot),
      .o_lookup_frame (lookup_frame),
      .o_lookup_rung  (lookup_rung)
  );

  function automatic void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("ERROR %0t: %s", $time, what);
    end
  endfunction

  function automatic cel_fb_slot_t slot_at(int entry);
    cel_fb_slot_t slot;
    slot = '0;
    slot.recovery = (entry >= HARD_SLOTS);
    slot.index = FB_SLOT_W'(slot.recovery ? entry - HARD_SLOTS : entry);
    return slot;
  endfunction

  // memory 0 + i for read stream i, tier 1 for an engine, 2 for the soft stream, 0 otherwise
  function automatic cel_log_tier_e tier_of(int stream);
    if (stream >= FB_STREAM_T1) return LOG_TIER_1;
    if (stream == FB_STREAM_SOFT) return LOG_TIER_2;
    return LOG_TIER_NONE;
  endfunction

  function automatic void check_event(int s, int entry, bit failed);
    string where;
    where = $sformatf("stream %0d entry %0d", s, entry);
    events_checked++;
    check(event_valid[s], {where, ": no event"});
    check(events[s].slot_valid && !events[s].job_end, {where, ": not an event of a job slot"});
    check(events[s].slot == slot_of[entry], $sformatf("%s: slot %0d, expected %0d", where,
                                                      events[s].slot, slot_of[entry]));
    check(events[s].entry.page.frame == frame_of[entry],
          $sformatf("%s: frame %0d, expected %0d", where, events[s].entry.page.frame,
                    frame_of[entry]));
    check(events[s].entry.rung == rung_of[entry],
          $sformatf("%s: rung %0d, expected %0d", where, events[s].entry.rung, rung_of[entry]));
    check(events[s].entry.kind == (failed ? LOG_ECC_FAILED : LOG_ECC_CORRECTED),
          $sformatf("%s: kind %0d", where, events[s].entry.kind));
    check(events[s].entry.memory == LOG_MEMORY_W'(s),
          $sformatf("%s: memory %0d", where, events[s].entry.memory));
    check(events[s].entry.tier == tier_of(s),
          $sformatf("%s: tier %0d", where, events[s].entry.tier));
  endfunction

  // one cycle: an owner report, a flag on some streams and a lookup, checked before the edge
  task automatic cycle(int flag_pct);
    int write_entry;
    int event_entry[FB_STREAMS];
    bit event_failed[FB_STREAMS];
    int lookup_entry;

    @(negedge clk);
    owner_valid = 1'b0;
    write_entry = -1;
    if ($urandom_range(99) < 40) begin
      write_entry = $urandom_range(ENTRIES - 1);
      owner_valid = 1'b1;
      owner.buffer = slot_at(write_entry);
      owner.slot = SLOT_W'($urandom);
      owner.frame = 1'($urandom);
      owner.rung = 8'($urandom_range(17));
    end

    // a read of a slot follows its report, so no flag names the entry being written
    corrected = '0;
    uncorrectable = '0;
    for (int s = 0; s < FB_STREAMS; s++) begin
      event_entry[s] = -1;
      event_failed[s] = 1'b0;
      buffer[s] = slot_at($urandom_range(ENTRIES - 1));
      if ($urandom_range(99) < flag_pct) begin
        event_entry[s] = $urandom_range(ENTRIES - 1);
        if (!known[event_entry[s]] || event_entry[s] == write_entry) begin
          event_entry[s] = -1;
        end else begin
          buffer[s] = slot_at(event_entry[s]);
          event_failed[s] = 1'($urandom_range(1));
          corrected[s] = !event_failed[s];
          uncorrectable[s] = event_failed[s];
        end
      end
    end

    lookup_entry = $urandom_range(ENTRIES - 1);
    lookup_buffer = slot_at(lookup_entry);

    #1;
    for (int s = 0; s < FB_STREAMS; s++) begin
      if (event_entry[s] >= 0) begin
        check_event(s, event_entry[s], event_failed[s]);
      end else begin
        check(!event_valid[s], $sformatf("stream %0d: event without a flag", s));
      end
    end
    if (known[lookup_entry] && lookup_entry != write_entry) begin
      check(lookup_slot == slot_of[lookup_entry] && lookup_frame == frame_of[lookup_entry] &&
            lookup_rung == rung_of[lookup_entry],
            $sformatf("lookup of entry %0d: slot %0d frame %0d rung %0d, expected %0d %0d %0d",
                      lookup_entry, lookup_slot, lookup_frame, lookup_rung,
                      slot_of[lookup_entry], frame_of[lookup_entry], rung_of[lookup_entry]));
    end

    @(posedge clk);
    if (write_entry >= 0) begin
      known[write_entry] = 1'b1;
      slot_of[write_entry] = owner.slot;
      frame_of[write_entry] = owner.frame;
      rung_of[write_entry] = owner.rung;
      owner_writes++;
    end
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // every entry once, then reports and flags at random
    for (int e = 0; e < ENTRIES; e++) begin
      @(negedge clk);
      owner_valid = 1'b1;
      owner.buffer = slot_at(e);
      owner.slot = SLOT_W'(e * 3 + 1);
      owner.frame = 1'(e);
      owner.rung = 8'(e % 18);
      @(posedge clk);
      known[e] = 1'b1;
      slot_of[e] = owner.slot;
      frame_of[e] = owner.frame;
      rung_of[e] = owner.rung;
    end
    for (int i = 0; i < CYCLES; i++) cycle(i < CYCLES / 2 ? 30 : 90);
    @(negedge clk);
    owner_valid = 1'b0;
    corrected = '0;
    uncorrectable = '0;

    if (events_checked < CYCLES || owner_writes < CYCLES / 4) begin
      $display("FAIL: %s: only %0d events and %0d owner reports", TEST_NAME, events_checked,
               owner_writes);
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL: %s: %0d of %0d checks", TEST_NAME, errors, checks);
      $fatal(1);
    end
    $display("PASS: %s: %0d checks, %0d events, %0d owner reports", TEST_NAME, checks,
             events_checked, owner_writes);
    $finish;
  end

endmodule
