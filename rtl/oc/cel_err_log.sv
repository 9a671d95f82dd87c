module cel_err_log
  import cel_pkg::*;
  import cel_log_pkg::*;
#(
    parameter int unsigned SOURCES = 1
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                  i_reg_valid,
    input  logic                  i_reg_write,
    input  logic [APB_ADDR_W-1:0] i_reg_addr,
    input  logic [APB_DATA_W-1:0] i_reg_wdata,
    output logic                  o_reg_ready,
    output logic [APB_DATA_W-1:0] o_reg_rdata,
    output logic                  o_reg_err,

    input logic              i_read_job_valid,
    input logic              i_read_job_ready,
    input logic [SLOT_W-1:0] i_read_job_slot,
    input logic [CHAN_W-1:0] i_read_job_channel,
    input logic [ DIE_W-1:0] i_read_job_die,
    input cel_page_t         i_read_job_page,

    input logic              i_write_job_valid,
    input logic              i_write_job_ready,
    input logic [SLOT_W-1:0] i_write_job_slot,
    input logic [CHAN_W-1:0] i_write_job_channel,
    input logic [ DIE_W-1:0] i_write_job_die,
    input cel_page_t         i_write_job_page,

    input logic          i_write_done_valid,
    input logic          i_write_done_ready,
    input cel_enc_done_t i_write_done,

    output logic [SLOT_W-1:0] o_tag_slot,
    input  logic [      15:0] i_tag,

    input  logic                 i_post_valid,
    input  logic [   SLOT_W-1:0] i_post_slot,
    input  logic                 i_alloc_valid,
    input  logic [   SLOT_W-1:0] i_alloc_slot,
    output logic [JOB_SLOTS-1:0] o_slot_draining,

    input  logic            i_result_valid,
    output logic            o_result_ready,
    input  cel_log_result_t i_result,
    output logic            o_result_valid,
    input  logic            i_result_ready,
    output cel_result_t     o_result,

    input logic           [SOURCES-1:0] i_event_valid,
    input cel_log_event_t               i_event      [SOURCES],

    input logic           [NUM_CODES-1:0] i_copy_bad[LOG_COPIES],
    input cel_log_event_t                 i_copy_job[LOG_COPIES],

    output logic [1:0] o_irq_events
);

  localparam int unsigned COPY_SOURCE = SOURCES + 1;
  localparam int unsigned MERGED = COPY_SOURCE + LOG_COPIES;
  localparam int unsigned PAGE_W = $bits(cel_page_t);
  localparam int unsigned DROP_W = $clog2(MERGED + 1);
  localparam int unsigned LOC_W = CHAN_W + DIE_W;
  localparam int unsigned CORRECTED_W = 17;
  localparam int unsigned HOLD_EPOCH = log_hold_epoch(MERGED);

  // registers
  logic           [             15:0] refresh_corrected_r;
  logic           [             15:0] refresh_corrected_nxt;
  logic           [              7:0] refresh_rung_r;
  logic           [              7:0] refresh_rung_nxt;
  logic           [LOG_COUNTER_W-1:0] dropped_r;
  logic           [LOG_COUNTER_W-1:0] dropped_nxt;
  logic                               overflow_r;
  logic                               overflow_nxt;
  logic                               reg_ready_r;
  logic           [   APB_DATA_W-1:0] reg_rdata_r;
  logic           [   APB_DATA_W-1:0] reg_rdata_nxt;
  logic                               reg_err_r;
  logic                               reg_err_nxt;
  logic                               reg_access;
  logic                               reg_hit;
  logic                               reg_read_only;
  logic                               reg_wr;
  logic                               pop;
  logic                               clear_dropped;
  logic                               clear_hist;
  logic                               clear_rungs;
  logic                               clear_hints;

  // slot table
  logic           [        LOC_W-1:0] location_r            [JOB_SLOTS];
  logic           [    JOB_SLOTS-1:0] recorded_r;
  logic                               page_we;
  logic           [       SLOT_W-1:0] page_waddr;
  cel_page_t                          page_wdata;
  logic                               pending_r;
  logic           [       SLOT_W-1:0] pending_slot_r;
  cel_page_t                          pending_page_r;
  cel_page_t                          page_rdata;
  logic                               read_taken;
  logic                               write_taken;
  logic           [       MERGED-1:0] ended;
  logic                               read_finished;
  logic                               write_finished;
  logic           [    JOB_SLOTS-1:0] draining;
  logic           [    JOB_SLOTS-1:0] posted;

  // code copies
  logic           [    NUM_CODES-1:0] copy_bad_r            [LOG_COPIES];
  logic           [    NUM_CODES-1:0] copy_marked           [LOG_COPIES];

  // results
  logic           [  CORRECTED_W-1:0] corrected;
  logic                               result_ok;
  logic                               hint;
  logic                               result_taken;
  logic                               result_event_valid;
  cel_log_event_t                     result_event;
  logic                               stats_valid_r;
  logic                               stats_decoded_r;
  logic                               stats_tier2_r;
  logic           [    LOG_BIN_W-1:0] stats_bin_r;
  logic           [   LOG_RUNG_W-1:0] stats_rung_r;
  logic                               stats_hint_r;
  logic           [        LOC_W-1:0] stats_location_r;
  logic           [        LOC_W-1:0] result_location;
  logic           [    LOG_BIN_W-1:0] bin;

  // events
  logic           [       MERGED-1:0] merge_valid;
  cel_log_event_t                     merge_event           [   MERGED];
  cel_log_queued_t                    queued_event          [   MERGED];
  logic                               merged_valid;
  cel_log_queued_t                    merged_event;
  logic           [       DROP_W-1:0] merge_dropped;
  logic                               push_valid_r;
  cel_log_entry_t                     push_entry_r;
  cel_log_entry_t                     push_entry;
  logic                               push_page_r;
  cel_log_entry_t                     log_entry;
  logic                               log_ready;
  logic                               log_valid;
  cel_log_entry_t                     head;
  logic           [  LOG_COUNT_W-1:0] log_count;
  logic                               log_refused;

  // statistics
  logic           [LOG_COUNTER_W-1:0] hist                  [LOG_TIERS] [LOG_BINS];
  logic           [LOG_COUNTER_W-1:0] rungs                 [LOG_RUNGS];
  logic           [LOG_COUNTER_W-1:0] hints                 [ LOG_DIES];

  logic                               unused_inputs;

  assign unused_inputs = ^i_reg_wdata[31:24];

  // channel, die, kind and page of every job slot, written when the job is handed on
  assign read_taken  = i_read_job_valid && i_read_job_ready;
  assign write_taken = i_write_job_valid && i_write_job_ready;

  // A job that ends without a log event empties its record as well, so that a later job of the
  // slot that ends before it is handed on finds none. A dropped read or a failed write is ended
  // by the job manager's event instead.
  assign read_finished = result_taken && (i_result.result.status != ST_ABORTED);
  assign write_finished = i_write_done_valid && i_write_done_ready &&
      (i_write_done.status == ST_OK) && !i_write_done.dropped;

  always_ff @(posedge i_clk) begin
    if (read_taken) begin
      location_r[i_read_job_slot] <= {i_read_job_channel, i_read_job_die};
    end
    if (write_taken) begin
      location_r[i_write_job_slot] <= {i_write_job_channel, i_write_job_die};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      recorded_r <= '0;
    end else begin
      if (read_finished) begin
        recorded_r[i_result.result.slot] <= 1'b0;
      end
      if (write_finished) begin
        recorded_r[i_write_done.slot] <= 1'b0;
      end
      for (int s = 0; s < MERGED; s++) begin
        if (ended[s]) begin
          recorded_r[merge_event[s].slot] <= 1'b0;
        end
      end
      if (read_taken) begin
        recorded_r[i_read_job_slot] <= 1'b1;
      end
      if (write_taken) begin
        recorded_r[i_write_job_slot] <= 1'b1;
      end
    end
  end

  // The page table has one write port, so a write job handed on in the same cycle as a read job
  // waits one cycle. The job manager presents each kind at most every other cycle.
  always_comb begin
    page_we = 1'b1;
    page_waddr = i_read_job_slot;
    page_wdata = i_read_job_page;
    if (!read_taken) begin
      if (pending_r) begin
        page_waddr = pending_slot_r;
        page_wdata = pending_page_r;
      end else if (write_taken) begin
        page_waddr = i_write_job_slot;
        page_wdata = i_write_job_page;
      end else begin
        page_we = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= 1'b0;
    end else begin
      pending_r <= read_taken ? (pending_r || write_taken) : (pending_r && write_taken);
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_taken) begin
      pending_slot_r <= i_write_job_slot;
      pending_page_r <= i_write_job_page;
    end
  end

  cel_sram_1r1w #(
      .WIDTH(PAGE_W),
      .DEPTH(JOB_SLOTS)
  ) u_pages (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_we   (page_we),
      .i_waddr(page_waddr),
      .i_wdata(page_wdata),
      .i_re   (merged_valid && merged_event.page_lookup),
      .i_raddr(merged_event.slot),
      .o_rdata(page_rdata)
  );

  // refresh hint on the way to the job manager
  assign corrected = CORRECTED_W'(i_result.result.corrected_0to1)
      + CORRECTED_W'(i_result.result.corrected_1to0);
  assign result_ok = (i_result.result.status == ST_OK);
  assign hint = result_ok
      && (((refresh_corrected_r != '0) && (corrected >= CORRECTED_W'(refresh_corrected_r)))
      || ((refresh_rung_r != '0) && (i_result.result.rung >= refresh_rung_r)));

  always_comb begin
    o_result = i_result.result;
    o_result.refresh_hint = i_result.result.refresh_hint || hint;
  end

  assign o_result_valid = i_result_valid;
  assign o_result_ready = i_result_ready;
  assign result_taken   = i_result_valid && i_result_ready;

  // corrected-bit bin: 0, then one bin per power of two, the last one open
  always_comb begin
    bin = '0;
    for (int b = 1; b < LOG_BINS; b++) begin
      if (corrected >= CORRECTED_W'(1 << (b - 1))) begin
        bin = LOG_BIN_W'(b);
      end
    end
  end

  // die of the refresh count
  assign result_location = location_r[i_result.result.slot];

  // A dropped job comes back ABORTED, and the job manager reports its own outcome of it
  // (timeout, abort or table ECC error), so it is not logged here.
  always_comb begin
    result_event = '0;
    result_event.slot_valid = 1'b1;
    result_event.job_end = 1'b1;
    result_event.slot = i_result.result.slot;
    result_event.entry.tier = i_result.tier;
    result_event.entry.rung = i_result.result.rung;
    result_event_valid = result_taken;
    unique case (i_result.result.status)
      ST_UNCORRECTABLE: result_event.entry.kind = LOG_UNCORRECTABLE;
      ST_BUS_ERROR: result_event.entry.kind = LOG_BUS_ERROR;
      ST_ECC_ERROR: result_event.entry.kind = LOG_ECC_ERROR;
      default: result_event_valid = 1'b0;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stats_valid_r <= 1'b0;
    end else begin
      stats_valid_r <= result_taken;
    end
  end

  always_ff @(posedge i_clk) begin
    stats_decoded_r <= result_ok && (i_result.tier != LOG_TIER_NONE);
    stats_tier2_r <= (i_result.tier == LOG_TIER_2);
    stats_bin_r <= bin;
    stats_rung_r <= (32'(i_result.result.rung) >= LOG_RUNGS) ? LOG_RUNG_W'(LOG_RUNGS - 1)
                                                             : LOG_RUNG_W'(i_result.result.rung);
    stats_hint_r <= hint;
    stats_location_r <= result_location;
  end

  cel_log_stats u_stats (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_valid      (stats_valid_r),
      .i_decoded    (stats_decoded_r),
      .i_tier2      (stats_tier2_r),
      .i_bin        (stats_bin_r),
      .i_rung       (stats_rung_r),
      .i_hint       (stats_hint_r),
      .i_die        (LOG_DIE_W'(stats_location_r)),
      .i_clear_hist (clear_hist),
      .i_clear_rungs(clear_rungs),
      .i_clear_hints(clear_hints),
      .o_hist       (hist),
      .o_rungs      (rungs),
      .o_hints      (hints)
  );

  // a code copy marked bad, one code a cycle at most since a copy reads one word a cycle
  for (genvar c = 0; c < LOG_COPIES; c++) begin : g_copy
    assign copy_marked[c] = i_copy_bad[c] & ~copy_bad_r[c];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        copy_bad_r[c] <= '0;
      end else begin
        copy_bad_r[c] <= i_copy_bad[c];
      end
    end

    // the copy gives the job fields of the word, which the kind, code and memory complete
    always_comb begin
      merge_event[COPY_SOURCE+c] = i_copy_job[c];
      merge_event[COPY_SOURCE+c].job_end = 1'b0;
      merge_event[COPY_SOURCE+c].entry.kind = LOG_COPY_BAD;
      merge_event[COPY_SOURCE+c].entry.detail = '0;
      merge_event[COPY_SOURCE+c].entry.memory = log_copy_memory(c);
      for (int code = NUM_CODES - 1; code >= 0; code--) begin
        if (copy_marked[c][code]) begin
          merge_event[COPY_SOURCE+c].entry.detail = 4'(code);
        end
      end
    end

    assign merge_valid[COPY_SOURCE+c] = (copy_marked[c] != '0);

    a_one_code_marked :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(copy_marked[c]));
  end

  // event merge, the result outcomes first
  assign merge_valid[SOURCES:0] = {i_event_valid, result_event_valid};
  assign merge_event[0] = result_event;
  for (genvar s = 0; s < SOURCES; s++) begin : g_source
    assign merge_event[s+1] = i_event[s];
  end

  // Channel and die are taken from the record as an event enters the merge, and an ending event
  // empties the record there, so neither the order of the sources nor a job handed on while an
  // event waits changes them. An event of a slot whose completion has been posted and which has
  // not been allocated again is late, and it is given no tag, so it cannot take the next job's.
  for (genvar m = 0; m < MERGED; m++) begin : g_record
    logic recorded;
    logic live;

    assign recorded = merge_event[m].slot_valid && recorded_r[merge_event[m].slot];
    assign live = merge_event[m].slot_valid && !posted[merge_event[m].slot];
    assign ended[m] = merge_valid[m] && merge_event[m].slot_valid && merge_event[m].job_end;

    always_comb begin
      queued_event[m].entry = merge_event[m].entry;
      queued_event[m].tag_lookup = live;
      queued_event[m].page_lookup = recorded;
      queued_event[m].slot = merge_event[m].slot;
      if (merge_event[m].slot_valid) begin
        {queued_event[m].entry.channel, queued_event[m].entry.die} =
            recorded ? 6'(location_r[merge_event[m].slot]) : '0;
        if (!recorded) begin
          queued_event[m].entry.page = '0;
        end
        if (!live) begin
          queued_event[m].entry.tag = '0;
        end
      end
      // An end carries its job type in the detail, since a job ended before it was handed on
      // has no record. Only kinds 6 to 8 keep it.
      if (merge_event[m].job_end &&
          !(merge_event[m].entry.kind inside {LOG_BUS_ERROR, LOG_TIMEOUT, LOG_ABORT})) begin
        queued_event[m].entry.detail = '0;
      end
    end

    // results and job manager ends come before the post that frees their slot
    a_end_of_live_job :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) ended[m] |-> live);
  end

  cel_log_merge #(
      .SOURCES(MERGED)
  ) u_merge (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_valid  (merge_valid),
      .i_event  (queued_event),
      .o_valid  (merged_valid),
      .o_event  (merged_event),
      .o_dropped(merge_dropped)
  );

  // slots held after their post until every event of the job has left the merge
  cel_log_drain #(
      .EPOCH(HOLD_EPOCH)
  ) u_drain (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_post_valid (i_post_valid),
      .i_post_slot  (i_post_slot),
      .i_alloc_valid(i_alloc_valid),
      .i_alloc_slot (i_alloc_slot),
      .o_draining   (draining),
      .o_posted     (posted)
  );

  assign o_slot_draining = draining;

  // the slot's job has not changed since the event entered the merge
  assign o_tag_slot = merged_event.slot;

  always_comb begin
    push_entry = merged_event.entry;
    if (merged_event.tag_lookup) begin
      push_entry.tag = i_tag;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_valid_r <= 1'b0;
    end else begin
      push_valid_r <= merged_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    push_entry_r <= push_entry;
    push_page_r <= merged_event.page_lookup;
  end

  // the page arrives from the page table one cycle after the lookup, with the source's frame
  always_comb begin
    log_entry = push_entry_r;
    if (push_page_r) begin
      log_entry.page = page_rdata;
      log_entry.page.frame = push_entry_r.page.frame;
    end
  end

  cel_fifo #(
      .WIDTH(LOG_ENTRY_W),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(push_valid_r),
      .o_ready(log_ready),
      .i_data (log_entry),
      .o_valid(log_valid),
      .i_ready(pop),
      .o_data (head),
      .o_count(log_count)
  );

  // a full log keeps its oldest entries
  assign log_refused = push_valid_r && !log_ready;

  always_comb begin
    dropped_nxt  = clear_dropped ? '0 : dropped_r;
    overflow_nxt = overflow_r && !clear_dropped;
    if ((merge_dropped != '0) || log_refused) begin
      overflow_nxt = 1'b1;
      if (dropped_nxt <= ~LOG_COUNTER_W'(MERGED + 1)) begin
        dropped_nxt = dropped_nxt + LOG_COUNTER_W'(merge_dropped) + LOG_COUNTER_W'(log_refused);
      end else begin
        dropped_nxt = '1;
      end
    end
  end

  assign o_irq_events[0] = log_valid;
  assign o_irq_events[1] = (merge_dropped != '0) || log_refused;

  // register window, answered one cycle after the request
  assign reg_access = i_reg_valid && !reg_ready_r;

  always_comb begin
    reg_rdata_nxt = '0;
    reg_hit = 1'b1;
    reg_read_only = 1'b1;
    if (i_reg_addr[1:0] != 2'b00) begin
      reg_hit = 1'b0;
    end else if ((i_reg_addr >= LOG_A_RUNG) && (i_reg_addr < LOG_A_RUNG + 16'(4 * LOG_RUNGS))) begin
      reg_rdata_nxt = rungs[LOG_RUNG_W'((i_reg_addr-LOG_A_RUNG)>>2)];
    end else if ((i_reg_addr >= LOG_A_HIST)
        && (i_reg_addr < LOG_A_HIST + 16'(4 * LOG_TIERS * LOG_BINS))) begin
      reg_rdata_nxt = hist[i_reg_addr[2+LOG_BIN_W]][i_reg_addr[2+:LOG_BIN_W]];
    end else if ((i_reg_addr >= LOG_A_HINTS) && (i_reg_addr < LOG_A_HINTS + 16'(4 * LOG_DIES))) begin
      reg_rdata_nxt = hints[i_reg_addr[2+:LOG_DIE_W]];
    end else begin
      unique case (i_reg_addr)
        LOG_A_STATUS: reg_rdata_nxt = {15'h0, overflow_r, 16'(log_count)};
        LOG_A_DROPPED: reg_rdata_nxt = dropped_r;
        LOG_A_CTRL, LOG_A_HIST_CLEAR: reg_read_only = 1'b0;
        LOG_A_COPY_BAD0: begin
          for (int c = 0; c < LOG_COPY_T1; c++) begin
            reg_rdata_nxt[8*c+:NUM_CODES] = i_copy_bad[c];
          end
        end
        LOG_A_COPY_BAD1: begin
          for (int e = 0; e < NUM_T1; e++) begin
            reg_rdata_nxt[8*e+:NUM_CODES] = i_copy_bad[LOG_COPY_T1+e];
          end
        end
        LOG_A_REFRESH: begin
          reg_rdata_nxt = {8'h00, refresh_rung_r, refresh_corrected_r};
          reg_read_only = 1'b0;
        end
        LOG_A_HEAD: begin
          reg_rdata_nxt = {
            log_valid,
            1'b0,
            head.memory,
            head.rung,
            head.die,
            head.channel,
            head.tier,
            head.detail,
            head.kind
          };
        end
        LOG_A_HEAD + 16'h4: reg_rdata_nxt = {16'h0000, head.tag};
        LOG_A_HEAD + 16'h8: reg_rdata_nxt = head.page;
        default: reg_hit = 1'b0;
      endcase
    end
    if (!log_valid && (i_reg_addr >= LOG_A_HEAD) && (i_reg_addr < LOG_A_HEAD + 16'hC)) begin
      reg_rdata_nxt = '0;
    end
  end

  assign reg_err_nxt = !reg_hit || (i_reg_write && reg_read_only);
  assign reg_wr = reg_access && i_reg_write && !reg_err_nxt;
  assign pop = reg_wr && (i_reg_addr == LOG_A_CTRL) && i_reg_wdata[0] && log_valid;
  assign clear_dropped = reg_wr && (i_reg_addr == LOG_A_CTRL) && i_reg_wdata[1];
  assign clear_hist = reg_wr && (i_reg_addr == LOG_A_HIST_CLEAR) && i_reg_wdata[0];
  assign clear_rungs = reg_wr && (i_reg_addr == LOG_A_HIST_CLEAR) && i_reg_wdata[1];
  assign clear_hints = reg_wr && (i_reg_addr == LOG_A_HIST_CLEAR) && i_reg_wdata[2];

  always_comb begin
    refresh_corrected_nxt = refresh_corrected_r;
    refresh_rung_nxt = refresh_rung_r;
    if (reg_wr && (i_reg_addr == LOG_A_REFRESH)) begin
      refresh_corrected_nxt = i_reg_wdata[15:0];
      refresh_rung_nxt = i_reg_wdata[23:16];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      refresh_corrected_r <= '0;
      refresh_rung_r <= '0;
      dropped_r <= '0;
      overflow_r <= 1'b0;
      reg_ready_r <= 1'b0;
      reg_rdata_r <= '0;
      reg_err_r <= 1'b0;
    end else begin
      refresh_corrected_r <= refresh_corrected_nxt;
      refresh_rung_r <= refresh_rung_nxt;
      dropped_r <= dropped_nxt;
      overflow_r <= overflow_nxt;
      reg_ready_r <= reg_access;
      reg_rdata_r <= (reg_access && !i_reg_write && !reg_err_nxt) ? reg_rdata_nxt : '0;
      reg_err_r <= reg_access && reg_err_nxt;
    end
  end

  assign o_reg_ready = reg_ready_r;
  assign o_reg_rdata = reg_rdata_r;
  assign o_reg_err   = reg_err_r;

  a_reg_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(i_reg_valid) |=> o_reg_ready);

  a_ready_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_reg_ready |-> i_reg_valid);

  a_result_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result_valid && !i_result_ready |=> i_result_valid && $stable(
      i_result
  ));

  a_page_pending_free :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) pending_r && read_taken |-> !write_taken);

  a_read_job_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_taken |-> !draining[i_read_job_slot] && !posted[i_read_job_slot]);

  a_write_job_released :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      write_taken |-> !draining[i_write_job_slot] && !posted[i_write_job_slot]);

  a_overflow_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (merge_dropped != '0) || log_refused |=> overflow_r);

  // Every unit raises the events of a job before it lets go of the job, because the slot hold
  // covers only events that enter the merge before the job's completion is posted.
  for (genvar m = 0; m < MERGED; m++) begin : g_before_post
    a_event_before_post :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        merge_valid[m] && merge_event[m].slot_valid |-> !posted[merge_event[m].slot])
    else
      $error(
          "cel_err_log: event of posted slot %0d from merge input %0d, memory %0d, kind %0d, at %0t",
          merge_event[m].slot,
          m,
          merge_event[m].entry.memory,
          merge_event[m].entry.kind,
          $time
      );
  end

endmodule
