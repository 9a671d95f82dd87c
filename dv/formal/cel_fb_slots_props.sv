module cel_fb_slots_props
  import cel_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic [  NUM_CHANNELS-1:0] o_bind_grant,
    input logic [FB_HARD_SLOT_W-1:0] o_bind_slot,
    input logic [    HARD_SLOTS-1:0] i_free,

    input logic [     HARD_SLOTS-1:0] free_r,
    input logic [         CHAN_W-1:0] owner_r[  HARD_SLOTS],
    input logic [FB_HARD_COUNT_W-1:0] held_r [NUM_CHANNELS]
);

  // the formal flow reads the design with this module empty, then reads it again with its
  // assertions, which the design's own SVA would keep Yosys from reading
`ifndef CEL_PROPS_BLACKBOX
  // channel that holds each slot, from its binding to its free
  logic [  HARD_SLOTS-1:0]                      bound_r;
  logic [  HARD_SLOTS-1:0][         CHAN_W-1:0] bound_channel_r;
  logic                                         binding;
  logic [      CHAN_W-1:0]                      bind_channel;
  logic [  HARD_SLOTS-1:0]                      owner_agrees;
  logic [NUM_CHANNELS-1:0]                      count_agrees;
  logic [NUM_CHANNELS-1:0][FB_HARD_COUNT_W-1:0] owned;

  assign binding = (o_bind_grant != '0);

  always_comb begin
    bind_channel = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      if (o_bind_grant[c]) begin
        bind_channel = CHAN_W'(c);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bound_r <= '0;
    end else begin
      bound_r <= bound_r & ~i_free;
      if (binding) begin
        bound_r[o_bind_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (binding) begin
      bound_channel_r[o_bind_slot] <= bind_channel;
    end
  end

  // the owner table names the holder of every bound slot, and each channel's count is the number
  // of bound slots whose owner it is
  always_comb begin
    for (int unsigned s = 0; s < HARD_SLOTS; s++) begin
      owner_agrees[s] = !bound_r[s] || (owner_r[s] == bound_channel_r[s]);
    end
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      owned[c] = '0;
      for (int unsigned s = 0; s < HARD_SLOTS; s++) begin
        if (!free_r[s] && (32'(owner_r[s]) == c)) begin
          owned[c] = owned[c] + 1'b1;
        end
      end
      count_agrees[c] = (held_r[c] == owned[c]);
    end
  end

  // Only a bound slot is freed. The inputs of a proof are bound by this, and simulation checks it
  // against the frame buffer's lanes.
`ifdef FORMAL
  cel_formal_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  m_free_bound :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) (i_free & ~bound_r) == '0);
`else
  m_free_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_free & ~bound_r) == '0);
`endif
  // slot ownership
  p_bind_one :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_bind_grant & (o_bind_grant - 1'b1)) == '0);

  p_bind_unbound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !binding || !bound_r[o_bind_slot]);

  p_free_map :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) free_r == ~bound_r);

  p_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &owner_agrees);

  p_held_count :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) &count_agrees);
`endif

endmodule
