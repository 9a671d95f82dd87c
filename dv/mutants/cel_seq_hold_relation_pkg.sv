package cel_seq_hold_relation_pkg;
  import cel_pkg::*;
  import cel_seq_pkg::*;

  // Two runs are related when their words agree in every field but skip_held of the frames that
  // have ended. A vary function gives the second run's copy of a word, with free values in those
  // bits, and a match function checks that two words are related.

  function automatic cel_seq_state_t state_vary(cel_seq_state_t value,
                                                logic [FRAMES_PER_SECTOR-1:0] free);
    for (int unsigned f = 0; f < FRAMES_PER_SECTOR; f++) begin
      if (value.frame[f].hold.state == FS_DONE) begin
        value.frame[f].hold.skip_held = free[f];
      end
    end
    return value;
  endfunction

  function automatic logic state_match(cel_seq_state_t gold, cel_seq_state_t gate);
    return state_vary(gold, '0) == state_vary(gate, '0);
  endfunction

  // the bypass holds two state words side by side
  localparam int unsigned STATE_BITS = $bits(cel_seq_state_t);

  function automatic logic [2*STATE_BITS-1:0] state_pair_vary(
      logic [2*STATE_BITS-1:0] value, logic [2*FRAMES_PER_SECTOR-1:0] free);
    for (int unsigned w = 0; w < 2; w++) begin
      value[w*STATE_BITS+:STATE_BITS] = state_vary(
          value[w*STATE_BITS+:STATE_BITS], free[w*FRAMES_PER_SECTOR+:FRAMES_PER_SECTOR]);
    end
    return value;
  endfunction

  function automatic logic state_pair_match(logic [2*STATE_BITS-1:0] gold,
                                            logic [2*STATE_BITS-1:0] gate);
    return state_pair_vary(gold, '0) == state_pair_vary(gate, '0);
  endfunction

  function automatic cel_seq_hold_t hold_vary(cel_seq_hold_t value,
                                              logic [FRAMES_PER_SECTOR-1:0] free);
    for (int unsigned f = 0; f < FRAMES_PER_SECTOR; f++) begin
      if (value.frame[f].state == FS_DONE) begin
        value.frame[f].skip_held = free[f];
      end
    end
    return value;
  endfunction

  function automatic logic hold_match(cel_seq_hold_t gold, cel_seq_hold_t gate);
    return hold_vary(gold, '0) == hold_vary(gate, '0);
  endfunction

endpackage
