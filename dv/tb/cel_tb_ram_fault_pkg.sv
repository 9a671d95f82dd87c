package cel_tb_ram_fault_pkg;

  import cel_tb_pkg::*;

  // registry and queue in C, shared by the bench and every hierarchical block
  import "DPI-C" function int cel_ram_fault_register(
    input string name,
    input int    width,
    input int    depth
  );
  import "DPI-C" function void cel_ram_fault_set_cycle(input longint cycle);
  import "DPI-C" function string cel_ram_fault_message();
  import "DPI-C" function int cel_ram_fault_place(
    input string  name,
    input int     word,
    input int     bit_a,
    input int     bit_b,
    input int     on_read,
    input longint due
  );
  import "DPI-C" function int cel_ram_fault_open();
  import "DPI-C" function int cel_ram_fault_flips();
  import "DPI-C" function int cel_ram_fault_take(
    input  int     ram,
    input  int     read,
    input  int     raddr,
    output int     word,
    output int     bit_a,
    output int     bit_b,
    output longint at_cycle
  );
  import "DPI-C" function int cel_ram_fault_count();
  import "DPI-C" function int cel_ram_fault_done(input int index);
  import "DPI-C" function string cel_ram_fault_describe(input int index);
  import "DPI-C" function int cel_ram_fault_rams();
  import "DPI-C" function string cel_ram_fault_name(input int ram);
  import "DPI-C" function int cel_ram_fault_width(input int ram);
  import "DPI-C" function int cel_ram_fault_depth(input int ram);
  import "DPI-C" function longint cel_ram_fault_done_at(input int index);

  function automatic int register_ram(string name, int width, int depth);
    return cel_ram_fault_register(name, width, depth);
  endfunction

  function automatic bit place(string name, int word, int bit_a, int bit_b, bit on_read,
                               longint unsigned due);
    if (cel_ram_fault_place(name, word, bit_a, bit_b, int'(on_read), longint'(due)) < 0) begin
      tb_error(cel_ram_fault_message());
      return 0;
    end
    return 1;
  endfunction

  // Flips bit_a, and bit_b unless it is negative, of a stored word on the falling edge of the given
  // cycle, so a read in that cycle still returns the old word.
  function automatic bit ram_flip_at(string name, int word, int bit_a, int bit_b,
                                     longint unsigned at_cycle);
    return place(name, word, bit_a, bit_b, 0, at_cycle);
  endfunction

  // Flips the bits on the falling edge before the next read of the word, or of any word when word
  // is negative, so that read returns the flipped word.
  function automatic bit ram_flip_on_read(string name, int word, int bit_a, int bit_b);
    return place(name, word, bit_a, bit_b, 1, 0);
  endfunction

  function automatic int ram_faults_open();
    return cel_ram_fault_open();
  endfunction

  // bits flipped so far, over every RAM
  function automatic int ram_flips_applied();
    return cel_ram_fault_flips();
  endfunction

  // registered RAMs, each with its name in the design hierarchy and its stored width and depth
  function automatic int ram_count();
    return cel_ram_fault_rams();
  endfunction

  function automatic string ram_name(int ram);
    return cel_ram_fault_name(ram);
  endfunction

  function automatic int ram_width(int ram);
    return cel_ram_fault_width(ram);
  endfunction

  function automatic int ram_depth(int ram);
    return cel_ram_fault_depth(ram);
  endfunction

  // faults queued so far, in order, and the cycle in which each was placed (-1 while open)
  function automatic int ram_fault_count();
    return cel_ram_fault_count();
  endfunction

  function automatic longint ram_fault_placed_at(int index);
    return cel_ram_fault_done_at(index);
  endfunction

  function automatic void ram_faults_check();
    for (int i = 0; i < cel_ram_fault_count(); i++) begin
      if (cel_ram_fault_done(i) == 0) begin
        tb_error($sformatf("ram fault: %s never applied", cel_ram_fault_describe(i)));
      end
    end
  endfunction

endpackage
