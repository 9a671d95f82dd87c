package cel_tb_ram_fault_pkg;

  import cel_tb_pkg::*;

  // one or two bit flips in a stored word of one RAM
  typedef struct {
    int              ram;
    int              word;
    int              bit_a;
    int              bit_b;
    bit              on_read;
    longint unsigned due;
    bit              done;
    longint unsigned done_at;
    int              done_word;
  } ram_fault_t;

  // every RAM wrapper of the design, as its fault hook registered it
  string ram_names[$];
  int ram_width[$];
  int ram_depth[$];

  ram_fault_t faults[$];
  int open_faults = 0;
  int flips_applied = 0;

  function automatic int register_ram(string name, int width, int depth);
    ram_names.push_back(name);
    ram_width.push_back(width);
    ram_depth.push_back(depth);
    return ram_names.size() - 1;
  endfunction

  // A name matches a wrapper whose hierarchical name ends with it at a dot, or a protected wrapper
  // whose RAM is its u_ram, so "u_dut.u_mgr.u_jobs" finds the stored words of that table.
  function automatic bit name_matches(string full, string name);
    string wanted[2];
    wanted[0] = name;
    wanted[1] = {name, ".u_ram"};
    foreach (wanted[k]) begin
      int start;
      start = full.len() - wanted[k].len();
      if (start == 0 && full == wanted[k]) return 1;
      if (start > 0 && full.substr(start - 1, full.len() - 1) == {".", wanted[k]}) return 1;
    end
    return 0;
  endfunction

  function automatic int find_ram(string name);
    int found;
    found = -1;
    foreach (ram_names[i]) begin
      if (name_matches(ram_names[i], name)) begin
        if (found >= 0) begin
          tb_error($sformatf(
                   "ram fault: %s names both %s and %s", name, ram_names[found], ram_names[i]));
          return -1;
        end
        found = i;
      end
    end
    if (found < 0) tb_error($sformatf("ram fault: no RAM named %s", name));
    return found;
  endfunction

  function automatic bit place(string name, int word, int bit_a, int bit_b, bit on_read,
                               longint unsigned due);
    ram_fault_t fault;
    fault.ram = find_ram(name);
    if (fault.ram < 0) return 0;
    if (word >= ram_depth[fault.ram] || (word < 0 && !on_read) || bit_a < 0 ||
        bit_a >= ram_width[fault.ram] || bit_b >= ram_width[fault.ram] || bit_b == bit_a) begin
      tb_error($sformatf(
               "ram fault: %s has %0d words of %0d bits, not word %0d bits %0d %0d",
               ram_names[fault.ram],
               ram_depth[fault.ram],
               ram_width[fault.ram],
               word,
               bit_a,
               bit_b
               ));
      return 0;
    end
    fault.word = word;
    fault.bit_a = bit_a;
    fault.bit_b = bit_b;
    fault.on_read = on_read;
    fault.due = due;
    fault.done = 0;
    fault.done_at = 0;
    fault.done_word = -1;
    faults.push_back(fault);
    open_faults++;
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
    return open_faults;
  endfunction

  function automatic void ram_faults_check();
    foreach (faults[i]) begin
      if (!faults[i].done) begin
        tb_error($sformatf(
                 "ram fault: %s word %0d bits %0d %0d never applied",
                 ram_names[faults[i].ram],
                 faults[i].word,
                 faults[i].bit_a,
                 faults[i].bit_b
                 ));
      end
    end
  endfunction

endpackage
