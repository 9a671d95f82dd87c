module cel_seq_recovery_props
  import cel_pkg::*;
  import cel_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input logic                                        i_wait_push,
    input logic                                        wait_in_ready,
    input logic                                        o_grant_valid,
    input cel_seq_slot_wait_t                          o_grant_entry,
    input logic                                        o_grant_reserve,
    input logic               [FB_RECOVERY_SLOT_W-1:0] o_grant_slot,
    input logic                                        i_grant_take,
    input logic                                        i_free,
    input logic               [FB_RECOVERY_SLOT_W-1:0] i_free_slot,
    input logic               [            CHAN_W-1:0] i_free_channel,

    input logic [  RECOVERY_SLOTS-1:0]                       busy_r,
    input logic [RECOVERY_COUNT_W-1:0]                       used_r,
    input logic [    NUM_CHANNELS-1:0][RECOVERY_COUNT_W-1:0] chan_used_r
);

  // the formal flow reads the design with this module empty, then reads it again with its
  // assertions, which the design's own SVA would keep Yosys from reading
`ifndef CEL_PROPS_BLACKBOX
  // owner of each slot, from its grant to its free
  logic [  RECOVERY_SLOTS-1:0]                       held_r;
  logic [  RECOVERY_SLOTS-1:0][          CHAN_W-1:0] owner_channel_r;
  logic                                              grant;
  logic [    NUM_CHANNELS-1:0][RECOVERY_COUNT_W-1:0] owned;
  logic [RECOVERY_COUNT_W-1:0]                       held_count;

  assign grant = i_grant_take && o_grant_reserve;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      if (i_free) begin
        held_r[i_free_slot] <= 1'b0;
      end
      if (grant) begin
        held_r[o_grant_slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (grant) begin
      owner_channel_r[o_grant_slot] <= o_grant_entry.channel;
    end
  end

  // slots held per channel
  always_comb begin
    held_count = '0;
    for (int unsigned c = 0; c < NUM_CHANNELS; c++) begin
      owned[c] = '0;
    end
    for (int unsigned s = 0; s < RECOVERY_SLOTS; s++) begin
      if (held_r[s]) begin
        held_count = held_count + 1'b1;
        owned[owner_channel_r[s]] = owned[owner_channel_r[s]] + 1'b1;
      end
    end
  end

  // The sequencer takes only a granted head, pushes only with room, and frees only the slots
  // that its frames hold, each with the channel that it was charged to. These bound the inputs
  // of a proof and are checked against the real sequencer in simulation.
`ifdef FORMAL
  cel_formal_start u_start (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  m_take_granted :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_grant_take || o_grant_valid);

  m_push_room :
  assume property (@(posedge i_clk) disable iff (!i_rst_n) !i_wait_push || wait_in_ready);

  m_free_held :
  assume property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_free || (held_r[i_free_slot] && (owner_channel_r[i_free_slot] == i_free_channel)));
`else
  m_free_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !i_free || (held_r[i_free_slot] && (owner_channel_r[i_free_slot] == i_free_channel)));
`endif
  // slot ownership
  p_grant_unheld :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !grant || !held_r[o_grant_slot]);

  p_busy_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r == held_r);

  p_used_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) used_r == held_count);

  p_channel_owned :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) chan_used_r == owned);
`endif

endmodule
