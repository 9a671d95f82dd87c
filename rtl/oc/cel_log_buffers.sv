module cel_log_buffers
  import cel_pkg::*;
  import cel_log_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic           i_owner_valid,
    input cel_log_owner_t i_owner,

    input logic         [FB_STREAMS-1:0] i_corrected,
    input logic         [FB_STREAMS-1:0] i_uncorrectable,
    input cel_fb_slot_t [FB_STREAMS-1:0] i_buffer,

    output logic           [FB_STREAMS-1:0] o_event_valid,
    output cel_log_event_t                  o_event      [FB_STREAMS],

    input  cel_fb_slot_t              i_lookup_buffer,
    output logic         [SLOT_W-1:0] o_lookup_slot,
    output logic                      o_lookup_frame,
    output logic         [       7:0] o_lookup_rung
);

  localparam int unsigned ENTRIES = HARD_SLOTS + RECOVERY_SLOTS;
  localparam int unsigned ENTRY_W = $clog2(ENTRIES);

  logic [ SLOT_W-1:0] slot_r     [ENTRIES];
  logic [ENTRIES-1:0] frame_r;
  logic [        7:0] rung_r     [ENTRIES];
  logic [ENTRY_W-1:0] owner_entry;

  function automatic logic [ENTRY_W-1:0] entry_of(cel_fb_slot_t buffer);
    if (buffer.recovery) begin
      return ENTRY_W'(HARD_SLOTS) + ENTRY_W'(buffer.index);
    end
    return ENTRY_W'(buffer.index);
  endfunction

  // frame of each hard-read and recovery slot, from its last plane report
  assign owner_entry = entry_of(i_owner.buffer);

  always_ff @(posedge i_clk) begin
    if (i_owner_valid) begin
      slot_r[owner_entry] <= i_owner.slot;
      frame_r[owner_entry] <= i_owner.frame;
      rung_r[owner_entry] <= i_owner.rung;
    end
  end

  // The tier is the one that the stream feeds, and 0 for the precheck and the checker, which
  // read only frames that nothing has decoded.
  for (genvar s = 0; s < FB_STREAMS; s++) begin : g_stream
    logic [ENTRY_W-1:0] entry;

    assign entry = entry_of(i_buffer[s]);
    assign o_event_valid[s] = i_corrected[s] || i_uncorrectable[s];

    always_comb begin
      o_event[s] = '0;
      o_event[s].slot_valid = 1'b1;
      o_event[s].slot = slot_r[entry];
      o_event[s].entry.kind = i_uncorrectable[s] ? LOG_ECC_FAILED : LOG_ECC_CORRECTED;
      o_event[s].entry.memory = LOG_MEM_FB + LOG_MEMORY_W'(s);
      o_event[s].entry.rung = rung_r[entry];
      o_event[s].entry.page.frame = frame_r[entry];
      if (s >= FB_STREAM_T1) begin
        o_event[s].entry.tier = LOG_TIER_1;
      end else if (s == FB_STREAM_SOFT) begin
        o_event[s].entry.tier = LOG_TIER_2;
      end
    end

    a_slot_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_event_valid[s] |-> (32'(entry) < ENTRIES));
  end

  // frame of one more slot, for the precheck's code-copy events
  assign o_lookup_slot  = slot_r[entry_of(i_lookup_buffer)];
  assign o_lookup_frame = frame_r[entry_of(i_lookup_buffer)];
  assign o_lookup_rung  = rung_r[entry_of(i_lookup_buffer)];

  a_owner_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_owner_valid |-> (32'(owner_entry) < ENTRIES));

endmodule
