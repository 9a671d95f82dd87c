package tb_t2_fault_pkg;

  // a request flips bit 0 (and bit 1 for a double error) of every word of every RAM of the
  // given depth, and of the given stored width unless it is 0; the flip stays until the word is
  // written again
  int unsigned depth = 0;
  int unsigned width = 0;
  int unsigned request = 0;
  bit double_bit = 1'b0;
  int unsigned placed = 0;
  int unsigned read_faulty = 0;

endpackage
