package cel_tb_pkg;

  import cel_pkg::*;

  // register offsets
  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_BUILD = 16'h004;
  localparam logic [15:0] REG_CTRL = 16'h008;
  localparam logic [15:0] REG_STATUS = 16'h00C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h014;
  localparam logic [15:0] REG_ABORT_TAG = 16'h018;
  localparam logic [15:0] REG_ABORT_CHAN = 16'h01C;
  localparam logic [15:0] REG_FLUSH = 16'h020;
  localparam logic [15:0] REG_CHAN_RESET = 16'h024;
  localparam logic [15:0] REG_TIMEOUT_PRESCALE = 16'h028;
  localparam logic [15:0] REG_TIMEOUT_HOST = 16'h02C;
  localparam logic [15:0] REG_TIMEOUT_GC = 16'h030;
  localparam logic [15:0] REG_GC_GUARD = 16'h034;
  localparam logic [15:0] REG_CHAN_CREDITS = 16'h038;
  localparam logic [15:0] REG_HARD_SHARE = 16'h22C;
  localparam logic [15:0] REG_HSQ_BASE = 16'h100;
  localparam logic [15:0] REG_GSQ_BASE = 16'h120;
  localparam logic [15:0] REG_CQ_BASE_LO = 16'h140;
  localparam logic [15:0] REG_CQ_BASE_HI = 16'h144;
  localparam logic [15:0] REG_CQ_SIZE = 16'h148;
  localparam logic [15:0] REG_CQ_HEAD = 16'h14C;
  localparam logic [15:0] REG_CQ_TAIL = 16'h150;
  localparam logic [15:0] SQ_BASE_LO = 16'h00;
  localparam logic [15:0] SQ_BASE_HI = 16'h04;
  localparam logic [15:0] SQ_SIZE = 16'h08;
  localparam logic [15:0] SQ_TAIL = 16'h0C;
  localparam logic [15:0] SQ_HEAD = 16'h10;
  localparam logic [15:0] REG_CODE_DIMS = 16'h1000;
  localparam logic [15:0] REG_CODE_CTRL = 16'h1004;
  localparam logic [15:0] REG_CODE_ENTRY = 16'h8000;

  localparam logic [31:0] ID_VALUE = 32'h4345_4C31;

  // register fields
  localparam int CTRL_HOST = 0;
  localparam int CTRL_GC = 1;
  localparam int CTRL_CPL = 2;
  localparam int STATUS_IDLE = 3;
  localparam int IRQ_COMPLETION = 0;
  localparam int IRQ_HOST_FATAL = 1;
  localparam int IRQ_GC_FATAL = 2;
  localparam int IRQ_CPL_FATAL = 3;
  localparam int IRQ_CODE_REFUSED = 4;

  localparam int RING_HOST = 0;
  localparam int RING_GC = 1;

  localparam int AXI_SIZE_BEAT = $clog2(AXI_BEAT_BYTES);
  localparam longint unsigned PAGE_4K = 4096;

  localparam bit [1:0] RESP_OKAY = 2'b00;
  localparam bit [1:0] RESP_SLVERR = 2'b10;
  localparam bit [1:0] RESP_DECERR = 2'b11;

  // tlc gray code, 1-2-4 split: bit p of GRAY[state] is the page-type p bit of the state
  localparam bit [2:0] GRAY[8] = '{3'b111, 3'b011, 3'b001, 3'b101, 3'b100, 3'b000, 3'b010, 3'b110};

  function automatic string status_name(int status);
    case (status)
      0: return "OK";
      1: return "ERASED";
      2: return "UNCORRECTABLE";
      3: return "BAD_DESCRIPTOR";
      4: return "BAD_CODE";
      5: return "BUS_ERROR";
      6: return "TIMEOUT";
      7: return "ABORTED";
      8: return "ECC_ERROR";
      default: return $sformatf("status %0d", status);
    endcase
  endfunction

  function automatic int mask_of(int status);
    return 1 << status;
  endfunction

  // shared error count
  int errors = 0;
  longint unsigned cycle = 0;
  int max_errors = 30;

  // settings and results read by the read-path model
  int job_fd = 0;

  // observed register state that the channel models depend on
  int chan_credits = 32;
  longint unsigned chan_reset_cycle[NUM_CHANNELS];
  int outstanding_max[NUM_CHANNELS];

  // plane whose first beat a channel model sent last, for the frame-buffer fault hook
  typedef struct {
    int id;
    int die;
    bit [31:0] page;
    int plane;
    int soft_count;
    longint unsigned cycle;
  } cel_tb_plane_t;

  cel_tb_plane_t plane_started[NUM_CHANNELS];

  localparam int CHAN_RESET_SLACK = 4;
  localparam bit [7:0] UNTOUCHED = 8'hA5;

  function automatic void tb_error(string message);
    errors++;
    $display("ERROR: [%0d] %s", cycle, message);
  endfunction

  function automatic longint unsigned mix64(longint unsigned value);
    longint unsigned z;
    z = value + 64'h9E37_79B9_7F4A_7C15;
    z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
    return z ^ (z >> 31);
  endfunction

  class cel_tb_rand;
    longint unsigned state;

    function new(longint unsigned seed);
      state = mix64(seed);
      if (state == 0) state = 1;
    endfunction

    function longint unsigned next64();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned next32();
      return int'(next64() >> 32);
    endfunction

    function int unsigned below(int unsigned count);
      if (count == 0) return 0;
      return next32() % count;
    endfunction

    function int range(int low, int high);
      return low + int'(below(high - low + 1));
    endfunction

    function bit chance(int percent);
      return int'(below(100)) < percent;
    endfunction
  endclass

  class cel_tb_code;
    string name;
    int mb;
    int nb;
    int kb;
    int count;
    int row[$];
    int col[$];
    int shift[$];

    function bit load(string dir, string file);
      int fd;
      string line;
      int a;
      int b;
      int c;
      bit header;
      name = file;
      fd   = $fopen({dir, "/", file}, "r");
      if (fd == 0) begin
        tb_error($sformatf("cannot open code file %s/%s", dir, file));
        return 0;
      end
      header = 0;
      while ($fgets(
          line, fd
      ) > 0) begin
        if (line.len() == 0 || line[0] == "#") continue;
        if ($sscanf(line, "%d %d %d", a, b, c) != 3) continue;
        if (!header) begin
          mb = a;
          nb = b;
          count = c;
          header = 1;
        end else begin
          row.push_back(a);
          col.push_back(b);
          shift.push_back(c);
        end
      end
      $fclose(fd);
      kb = nb - mb;
      if (!header || row.size() != count) begin
        tb_error($sformatf("code file %s: %0d entries, header says %0d", file, row.size(), count));
        return 0;
      end
      return 1;
    endfunction

    // same code with its last information columns removed
    function cel_tb_code drop_columns(int columns);
      cel_tb_code code = new;
      code.name = $sformatf("%s less %0d columns", name, columns);
      code.mb   = mb;
      code.nb   = nb - columns;
      code.kb   = kb - columns;
      for (int e = 0; e < count; e++) begin
        if (col[e] >= kb - columns && col[e] < kb) continue;
        code.row.push_back(row[e]);
        code.col.push_back(col[e] >= kb ? col[e] - columns : col[e]);
        code.shift.push_back(shift[e]);
      end
      code.count = code.row.size();
      return code;
    endfunction

    function bit [31:0] dims_word();
      return {6'd0, 10'(count), 8'(nb), 3'd0, 5'(mb)};
    endfunction

    function bit [31:0] entry_word(int e);
      return {12'd0, 4'(row[e]), 8'(col[e]), 8'(shift[e])};
    endfunction
  endclass

  // sparse buffer memory, one word per beat
  class cel_tb_memory;
    typedef struct {
      longint unsigned low;
      longint unsigned high;
      bit write;
      bit [1:0] resp;
    } error_range_t;

    typedef struct {
      bit write;
      int id;
      longint unsigned addr;
      int beats;
      longint unsigned cycle;
    } access_t;

    bit [AXI_DATA_W-1:0] words[longint unsigned];
    error_range_t error_ranges[$];
    access_t accesses[$];
    longint unsigned next_free;

    function new();
      next_free = 64'h0000_0001_0000_0000;
    endfunction

    function bit [AXI_DATA_W-1:0] read_word(longint unsigned addr);
      longint unsigned index = addr / AXI_BEAT_BYTES;
      bit [AXI_DATA_W-1:0] word;
      if (words.exists(index)) return words[index];
      for (int i = 0; i < AXI_DATA_W / 64; i++) word[i*64+:64] = mix64(index * 8 + i);
      return word;
    endfunction

    function void write_word(longint unsigned addr, bit [AXI_DATA_W-1:0] data,
                             bit [AXI_STRB_W-1:0] strb);
      longint unsigned index = addr / AXI_BEAT_BYTES;
      bit [AXI_DATA_W-1:0] word = read_word(addr);
      for (int b = 0; b < AXI_STRB_W; b++) if (strb[b]) word[b*8+:8] = data[b*8+:8];
      words[index] = word;
    endfunction

    function bit [7:0] read_byte(longint unsigned addr);
      bit [AXI_DATA_W-1:0] word = read_word(addr);
      return word[(addr%AXI_BEAT_BYTES)*8+:8];
    endfunction

    function void write_byte(longint unsigned addr, bit [7:0] value);
      bit [AXI_DATA_W-1:0] data = '0;
      bit [AXI_STRB_W-1:0] strb = '0;
      data[(addr%AXI_BEAT_BYTES)*8+:8] = value;
      strb[addr%AXI_BEAT_BYTES] = 1'b1;
      write_word(addr, data, strb);
    endfunction

    function longint unsigned read_le(longint unsigned addr, int bytes);
      longint unsigned value = 0;
      for (int b = bytes - 1; b >= 0; b--) value = (value << 8) | read_byte(addr + b);
      return value;
    endfunction

    function void write_le(longint unsigned addr, longint unsigned value, int bytes);
      for (int b = 0; b < bytes; b++) write_byte(addr + b, 8'(value >> (8 * b)));
    endfunction

    function void fill(longint unsigned addr, int bytes, cel_tb_rand rng);
      for (int b = 0; b < bytes; b++) write_byte(addr + b, 8'(rng.next32()));
    endfunction

    function void set(longint unsigned addr, int bytes, bit [7:0] value);
      for (int b = 0; b < bytes; b++) write_byte(addr + b, value);
    endfunction

    function void clear(longint unsigned addr, int bytes);
      for (int b = 0; b < bytes; b++) write_byte(addr + b, 8'h00);
    endfunction

    // bump allocator, never reuses a buffer within a test
    function longint unsigned alloc(int bytes, int align, int skew = 0);
      longint unsigned addr = (next_free + align - 1) / align * align + skew;
      next_free = addr + bytes + 64;
      return addr;
    endfunction

    function void add_error(longint unsigned low, longint unsigned high, bit write, bit [1:0] resp);
      error_range_t range;
      range.low   = low;
      range.high  = high;
      range.write = write;
      range.resp  = resp;
      error_ranges.push_back(range);
    endfunction

    function bit [1:0] beat_resp(longint unsigned addr, bit write);
      foreach (error_ranges[i]) begin
        if (error_ranges[i].write == write && addr + AXI_BEAT_BYTES > error_ranges[i].low &&
            addr < error_ranges[i].high)
          return error_ranges[i].resp;
      end
      return RESP_OKAY;
    endfunction

    function void log_access(bit write, int id, longint unsigned addr, int beats);
      access_t access;
      access.write = write;
      access.id = id;
      access.addr = addr;
      access.beats = beats;
      access.cycle = cycle;
      accesses.push_back(access);
    endfunction

    // accesses that overlap [low, high), from cycle since on
    function int touches(longint unsigned low, longint unsigned high, longint unsigned since = 0,
                         int kind = 2);
      int hits = 0;
      foreach (accesses[i]) begin
        if (accesses[i].cycle < since) continue;
        if (kind != 2 && accesses[i].write != kind) continue;
        if (accesses[i].addr < high && accesses[i].addr + accesses[i].beats * AXI_BEAT_BYTES > low)
          hits++;
      end
      return hits;
    endfunction

    // cycle of the first read from cycle since on that covers addr, or -1
    function longint first_read(longint unsigned addr, longint unsigned since = 0);
      foreach (accesses[i]) begin
        if (!accesses[i].write && accesses[i].cycle >= since && accesses[i].addr <= addr &&
            accesses[i].addr + accesses[i].beats * AXI_BEAT_BYTES > addr)
          return longint'(accesses[i].cycle);
      end
      return -1;
    endfunction
  endclass

  // tlc dies of one channel, threshold voltages in millivolts
  class cel_tb_nand;
    int channel;
    longint unsigned seed;
    int fd_log;
    int reads;
    real state_mean[8];
    real state_sigma[8];
    real level[8];
    real level_step[8];
    real retention[DIES_PER_CHANNEL];
    bit noiseless[DIES_PER_CHANNEL];
    bit [2:0] cells[longint unsigned][];
    int page_bits[longint unsigned];
    int flips[longint unsigned][$];
    int blank_bits[longint unsigned];
    bit last_hard[longint unsigned][];

    function new(int chan, longint unsigned base_seed);
      channel = chan;
      seed = mix64(base_seed ^ (64'(chan) << 40));
      fd_log = 0;
      reads = 0;
      for (int s = 0; s < 8; s++) begin
        state_mean[s]  = 400.0 * s;
        state_sigma[s] = (s == 0) ? 70.0 : 58.0;
      end
      for (int k = 1; k < 8; k++) begin
        level[k] = 400.0 * k - 200.0;
        level_step[k] = 10.0 + 2.0 * k;
      end
      foreach (retention[d]) retention[d] = 0.0;
      foreach (noiseless[d]) noiseless[d] = 0;
    endfunction

    function longint unsigned wordline_key(int die, bit [31:0] page);
      return {29'd0, 3'(die), page[31:28], page[25:0]};
    endfunction

    function longint unsigned page_key(int die, bit [31:0] page);
      return {27'd0, page[27:26], wordline_key(die, page) [34:0]};
    endfunction

    function real gauss(longint unsigned key, int index, int salt);
      longint unsigned h1 = mix64(seed ^ mix64(key) ^ (64'(index) << 8) ^ 64'(salt));
      longint unsigned h2 = mix64(h1 ^ 64'h5851_F42D_4C95_7F2D);
      real u1 = (real'(h1 >> 11) + 1.0) / 9007199254740993.0;
      real u2 = real'(h2 >> 11) / 9007199254740992.0;
      return $sqrt(-2.0 * $ln(u1)) * $cos(6.283185307179586 * u2);
    endfunction

    // programs one page: codeword bit n goes to cell n of the wordline
    function void write_page(int die, bit [31:0] page, bit bits[], int count);
      longint unsigned key = wordline_key(die, page);
      int page_type = page[27:26];
      // a tlc wordline is programmed with its three pages at once, so the pages that the bench
      // never writes hold unrelated data rather than erased cells
      if (!cells.exists(key)) begin
        bit [2:0] filled[] = new[FRAME_MAX_BITS];
        for (int n = 0; n < FRAME_MAX_BITS; n++) filled[n] = 3'(mix64(seed ^ mix64(key) ^ 64'(n)));
        cells[key] = filled;
      end
      for (int n = 0; n < count && n < FRAME_MAX_BITS; n++) cells[key][n][page_type] = bits[n];
      page_bits[page_key(die, page)] = count;
    endfunction

    function int programmed_bits(int die, bit [31:0] page);
      longint unsigned key = page_key(die, page);
      if (page_bits.exists(key)) return page_bits[key];
      return blank_bits.exists(key) ? blank_bits[key] : 0;
    endfunction

    function int state_of(bit [2:0] value);
      for (int s = 0; s < 8; s++) if (GRAY[s] == value) return s;
      return 0;
    endfunction

    function real threshold(longint unsigned key, int index, int die, bit [2:0] value);
      int  s = state_of(value);
      real vth;
      if (noiseless[die]) return state_mean[s] - retention[die] * s / 7.0;
      vth = state_mean[s] + state_sigma[s] * gauss(key, index, 0);
      vth -= retention[die] * s / 7.0 * (1.0 + 0.25 * gauss(key, index, 1));
      return vth;
    endfunction

    // senses one page at a read-level offset given in steps
    function void sense(int die, bit [31:0] page, int offset, int count, ref bit bits[]);
      longint unsigned key = wordline_key(die, page);
      int page_type = page[27:26];
      real edge_level[8];
      bits = new[count];
      for (int k = 1; k < 8; k++) edge_level[k] = level[k] + offset * level_step[k];
      for (int n = 0; n < count; n++) begin
        bit [2:0] value = (cells.exists(key) && n < FRAME_MAX_BITS) ? cells[key][n] : 3'b111;
        real vth = threshold(key, n, die, value);
        int seen = 0;
        for (int k = 1; k < 8; k++) if (vth >= edge_level[k]) seen = k;
        bits[n] = GRAY[seen][page_type];
      end

      // planted errors are inverted at every read level
      if (flips.exists(page_key(die, page)))
        foreach (flips[page_key(die, page)][i])
          if (flips[page_key(die, page)][i] < count)
            bits[flips[page_key(die, page)][i]] ^= 1'b1;
      reads++;
    endfunction

    function void plant_flip(int die, bit [31:0] page, int bit_index);
      flips[page_key(die, page)].push_back(bit_index);
    endfunction

    // bits of a hard read that differ from the programmed page, split by direction
    function void raw_errors(int die, bit [31:0] page, bit seen[], output int zero_to_one,
                             output int one_to_zero);
      longint unsigned key = wordline_key(die, page);
      int page_type = page[27:26];
      zero_to_one = 0;
      one_to_zero = 0;
      foreach (seen[n]) begin
        bit written = cells.exists(key) && n < FRAME_MAX_BITS ? cells[key][n][page_type] : 1'b1;
        if (seen[n] == 1'b0 && written == 1'b1) zero_to_one++;
        if (seen[n] == 1'b1 && written == 1'b0) one_to_zero++;
      end
    endfunction

    function void log_read(int id, int die, bit [31:0] page, int offset, int soft_count, int plane,
                           bit error, bit bits[]);
      if (plane == 0) last_hard[page_key(die, page)] = bits;
      if (fd_log == 0) return;
      $fwrite(fd_log, "read %0d %0d %0d %08x %0d %0d %0d ", channel, id, die, page, offset, plane,
              bits.size());
      for (int n = (bits.size() + 3) / 4 * 4 - 4; n >= 0; n -= 4) begin
        bit [3:0] nibble = 0;
        for (int i = 0; i < 4; i++) if (n + i < bits.size()) nibble[i] = bits[n+i];
        $fwrite(fd_log, "%h", nibble);
      end
      $fwrite(fd_log, " %0d %0d %0d\n", soft_count, error, cycle);
    endfunction
  endclass

  class cel_tb_job;
    int unsigned tag;
    int opcode;
    int code_id;
    string code_file;
    int mb;
    int channel;
    int die;
    int meta_len;
    int flags;
    bit [31:0] page;
    longint unsigned data_addr;
    longint unsigned meta_addr;
    longint unsigned soft_addr;
    longint unsigned desc_addr;
    int ring;
    int seq;
    int epoch;
    int allowed;
    bit must_log;
    longint unsigned place_cycle;
    longint unsigned doorbell_cycle;
    int completions;
    int status;
    longint unsigned cpl_cycle;
    int packets;
    bit packet_open;
    longint unsigned packet_start;
    longint unsigned packet_end;
    bit abort_hit;
    longint unsigned abort_cycle;
    int timeout_cycles;
    // descriptor lost to a failed fetch: the job must never complete
    bit untaken;
    // reads: bytes a correct read returns, from the write job of the page
    bit [7:0] expect_bytes[$];
    bit has_expect;
    bit may_miscorrect;
    bit check_counts;
    // a write to the soft buffer was refused, which ends an uncorrectable frame BUS_ERROR with poison
    bit soft_refused;
    bit soft_read_fails;
    bit [7:0] cpl_flags;
    int cpl_rung;
    int cpl_iterations;
    int cpl_corrected;
    int poisoned;

    function new();
      opcode = 1;
      allowed = mask_of(0);
      must_log = 1;
      completions = 0;
      packets = 0;
      packet_open = 0;
      abort_hit = 0;
      timeout_cycles = 0;
      untaken = 0;
      status = -1;
      has_expect = 0;
      may_miscorrect = 0;
      check_counts = 1;
      soft_refused = 0;
      soft_read_fails = 0;
      poisoned = 0;
    endfunction

    function int frame_tx_bits();
      return 8 * (FRAME_DATA_BYTES + meta_len / FRAMES_PER_SECTOR + CRC_BYTES) + mb * Z;
    endfunction

    function int soft_bytes();
      return FRAMES_PER_SECTOR * frame_tx_bits() / 2;
    endfunction

    function bit [31:0] frame_page(int frame);
      bit [31:0] value = page;
      value[31] = 1'(frame);
      return value;
    endfunction

    function string describe();
      return $sformatf(
          "%s job tag %0d (ch %0d die %0d page %08x code %0d meta %0d ring %0d)",
          opcode == 2 ? "read" : "write",
          tag,
          channel,
          die,
          page,
          code_id,
          meta_len,
          ring
      );
    endfunction

    function longint unsigned key();
      return {22'd0, 3'(channel), 3'(die), 4'd0, page};
    endfunction
  endclass

  class cel_tb_packet;
    int channel;
    int die;
    bit [31:0] page;
    int frame;
    cel_tb_job job;
    longint unsigned start;
    longint unsigned finish;
    bit [63:0] data[$];
    bit [7:0] keep[$];
    bit poison;
  endclass

  class cel_tb_scoreboard;
    cel_tb_job jobs[int unsigned];
    cel_tb_job by_key[longint unsigned];
    cel_tb_job order[$];
    cel_tb_packet packets[$];
    cel_tb_job open_packet[NUM_CHANNELS];
    int last_seq[NUM_CHANNELS][2];
    int epoch;
    int completions;
    int ring_seq[2];
    longint unsigned reset_cycle;
    // cycles after an abort is posted in which a packet may still start
    int abort_window;
    cel_tb_memory memory;
    cel_tb_nand nands[NUM_CHANNELS];

    function new();
      epoch = 0;
      completions = 0;
      abort_window = 32;
      reset_cycle = 0;
      foreach (last_seq[c, r]) last_seq[c][r] = -1;
      foreach (ring_seq[r]) ring_seq[r] = 0;
    endfunction

    function void add_job(cel_tb_job job);
      if (jobs.exists(job.tag)) tb_error($sformatf("testbench reuses tag %0d", job.tag));
      job.epoch = epoch;
      job.seq = ring_seq[job.ring]++;
      jobs[job.tag] = job;
      order.push_back(job);
      if (job.opcode == 1) by_key[job.key()] = job;
    endfunction

    function int outstanding();
      int count = 0;
      foreach (order[i])
      if (order[i].epoch == epoch && order[i].completions == 0 && !order[i].untaken) count++;
      return count;
    endfunction

    // the frame bit of a small-build packet is not part of the descriptor's page
    function cel_tb_job find_packet_job(int channel, int die, bit [31:0] page);
      longint unsigned key = {22'd0, 3'(channel), 3'(die), 4'd0, 1'b0, page[30:0]};
      return by_key.exists(key) ? by_key[key] : null;
    endfunction

    // oldest read job in flight on a frame page, or null
    function cel_tb_job find_read(int channel, int die, bit [31:0] page);
      foreach (order[i])
        if (order[i].opcode == 2 && order[i].epoch == epoch && order[i].completions == 0 &&
            order[i].channel == channel && order[i].die == die && order[i].page[30:0] == page[30:0])
          return order[i];
      return null;
    endfunction

    // job whose data, metadata or soft buffer holds an address, or null
    function cel_tb_job find_buffer(longint unsigned addr);
      foreach (order[i]) begin
        cel_tb_job job = order[i];
        if (addr >= job.data_addr && addr < job.data_addr + SECTOR_BYTES) return job;
        if (job.meta_len != 0 && addr >= job.meta_addr && addr < job.meta_addr + job.meta_len)
          return job;
        if (job.opcode == 2 && addr >= job.soft_addr && addr < job.soft_addr + job.soft_bytes())
          return job;
      end
      return null;
    endfunction

    // first beat of a packet presented on a channel; a sector's frames are sent in order
    function void packet_presented(int channel, int die, bit [31:0] page);
      cel_tb_job job = find_packet_job(channel, die, page);
      int frame = int'(page[31]);
      if (job == null) begin
        tb_error($sformatf("channel %0d: packet for unknown die %0d page %08x", channel, die, page
                 ));
        return;
      end
      if (job.epoch != epoch)
        tb_error($sformatf(
                 "channel %0d: packet of %s submitted before the reset", channel, job.describe()));
      if (job.untaken)
        tb_error(
            $sformatf(
            "channel %0d: packet of %s, its descriptor was never taken", channel, job.describe()));
      if (frame >= FRAMES_PER_SECTOR)
        tb_error($sformatf("channel %0d: packet of %s for frame %0d", channel, job.describe(),
                           frame));
      if (job.packets != frame || job.packet_open)
        tb_error($sformatf("channel %0d: packet of frame %0d of %s after %0d packets%s", channel,
                           frame, job.describe(), job.packets,
                           job.packet_open ? " and one still open" : ""));
      if (job.completions != 0)
        tb_error($sformatf(
                 "channel %0d: packet of %s after its %s completion",
                 channel,
                 job.describe(),
                 status_name(
                     job.status
                 )
                 ));
      // Only the first beat of a sector is checked, because once it has been presented the job
      // can no longer be aborted or time out, however late its second frame starts.
      if (frame == 0 && job.abort_hit && cycle > job.abort_cycle + abort_window)
        tb_error($sformatf(
                 "channel %0d: packet of %s started %0d cycles after its abort",
                 channel,
                 job.describe(),
                 cycle - job.abort_cycle
                 ));
      if (frame == 0 && job.timeout_cycles != 0 &&
          cycle > job.doorbell_cycle + job.timeout_cycles)
        tb_error($sformatf(
                 "channel %0d: packet of %s started after its timeout", channel, job.describe()));
      job.packet_open  = 1;
      job.packet_start = cycle;
    endfunction

    function void packet_done(cel_tb_packet packet);
      cel_tb_job job = find_packet_job(packet.channel, packet.die, packet.page);
      int bits;
      int beats;
      bit [7:0] last_keep;
      if (job == null) return;
      packet.job = job;
      packet.frame = int'(packet.page[31]);
      job.packet_open = 0;
      job.packets++;
      job.packet_end = cycle;
      bits = job.frame_tx_bits();
      beats = (bits + 63) / 64;
      last_keep = (bits % 64 == 32) ? 8'h0F : 8'hFF;
      if (packet.data.size() != beats)
        tb_error($sformatf(
                 "channel %0d: %s sent %0d beats, expected %0d (n_tx %0d)",
                 packet.channel,
                 job.describe(),
                 packet.data.size(),
                 beats,
                 bits
                 ));
      foreach (packet.keep[i]) begin
        bit [7:0] expected = (i == beats - 1) ? last_keep : 8'hFF;
        if (i < beats && packet.keep[i] != expected) begin
          tb_error($sformatf(
                   "channel %0d: %s beat %0d tkeep %02x, expected %02x",
                   packet.channel,
                   job.describe(),
                   i,
                   packet.keep[i],
                   expected
                   ));
          break;
        end
      end
      if (job.channel != packet.channel)
        tb_error($sformatf("%s sent on channel %0d", job.describe(), packet.channel));
      if (job.epoch == epoch) begin
        if (last_seq[packet.channel][job.ring] > job.seq)
          tb_error(
              $sformatf(
              "channel %0d: %s sent after a later job of its ring", packet.channel, job.describe()
              ));
        last_seq[packet.channel][job.ring] = job.seq;
      end
      if (packet.poison) job.poisoned++;
      packets.push_back(packet);
    endfunction

    // a packet cut by a reset is dropped
    function void packet_cut(int channel, int die, bit [31:0] page);
      cel_tb_job job = find_packet_job(channel, die, page);
      if (job != null) job.packet_open = 0;
    endfunction

    function void completion(bit [CPL_W-1:0] entry);
      cel_cpl_t  cpl = entry;
      cel_tb_job job;
      completions++;
      if (!jobs.exists(cpl.tag)) begin
        tb_error($sformatf(
                 "completion for unknown tag %0d status %s", cpl.tag, status_name(cpl.status)));
        return;
      end
      job = jobs[cpl.tag];
      if (job.epoch != epoch) begin
        tb_error($sformatf("completion of %s submitted before the reset", job.describe()));
        return;
      end
      if (job.untaken) begin
        tb_error($sformatf("%s completed, its descriptor was never taken", job.describe()));
        return;
      end
      job.completions++;
      if (job.completions > 1) begin
        tb_error($sformatf(
                 "%s completed twice (%s, then %s)",
                 job.describe(),
                 status_name(
                     job.status
                 ),
                 status_name(
                     cpl.status
                 )
                 ));
        return;
      end
      job.status = cpl.status;
      job.cpl_cycle = cycle;
      if ((job.allowed & mask_of(cpl.status)) == 0)
        tb_error($sformatf(
                 "%s completed %s, allowed mask %03x",
                 job.describe(),
                 status_name(
                     cpl.status
                 ),
                 job.allowed
                 ));
      job.cpl_flags = entry[31:24];
      job.cpl_rung = cpl.rung;
      job.cpl_iterations = cpl.iterations;
      job.cpl_corrected = cpl.corrected_total;
      log_completion(job, cpl);
      if (cpl.gc != (job.ring == RING_GC))
        tb_error($sformatf("%s: completion gc flag %0d", job.describe(), cpl.gc));
      if (cpl.flags_reserved != 0)
        tb_error($sformatf("%s: completion flags %02x", job.describe(), entry[31:24]));
      if (job.opcode == 2) begin
        read_completion(job, cpl);
        return;
      end
      if (cpl.poison || cpl.miscorrection || cpl.refresh_hint)
        tb_error($sformatf("%s: completion flags %02x", job.describe(), entry[31:24]));
      if (job.opcode == 1 && (cpl.rung != 0 || cpl.iterations != 0))
        tb_error($sformatf(
                 "%s: write completion with rung %0d iterations %0d",
                 job.describe(),
                 cpl.rung,
                 cpl.iterations
                 ));
      if (cpl.reserved != 0)
        tb_error($sformatf("%s: completion reserved bytes %08x", job.describe(), cpl.reserved));
      if (job.poisoned != 0 && cpl.status != ST_ECC_ERROR)
        tb_error($sformatf("%s completed %s after %0d poisoned packets", job.describe(),
                           status_name(cpl.status), job.poisoned));
      if (cpl.status == ST_ECC_ERROR && job.poisoned != 0) begin
        // a poisoned sector is sent whole
        if (job.packets != FRAMES_PER_SECTOR || job.packet_open)
          tb_error($sformatf("%s completed ECC_ERROR with %0d of its packets sent",
                             job.describe(), job.packets));
      end else if (cpl.status == ST_OK && job.opcode == 1) begin
        if (job.packets != FRAMES_PER_SECTOR)
          tb_error($sformatf(
                   "%s completed OK with %0d packets sent%s",
                   job.describe(),
                   job.packets,
                   job.packet_open ? " and one still open" : ""
                   ));
      end else if (job.packets != 0 || job.packet_open) begin
        tb_error(
            $sformatf(
            "%s completed %s but its codeword was sent", job.describe(), status_name(cpl.status)));
      end
    endfunction

    function void log_bytes(string kind, cel_tb_job job, longint unsigned addr, int count);
      $fwrite(job_fd, "%s %0d ", kind, job.tag);
      for (int b = 0; b < count; b++) $fwrite(job_fd, "%02x", memory.read_byte(addr + b));
      $fwrite(job_fd, "\n");
    endfunction

    function void log_completion(cel_tb_job job, cel_cpl_t cpl);
      if (job_fd == 0) return;
      $fwrite(job_fd,
              "cpl tag %0d status %0d flags %02x rung %0d iter %0d corrected %0d c01 %0d c10 %0d cycle %0d\n",
              cpl.tag, cpl.status, job.cpl_flags, cpl.rung, cpl.iterations, cpl.corrected_total,
              cpl.corrected_0to1, cpl.corrected_1to0, cycle);
      if (job.opcode != 2) return;
      $fwrite(job_fd, "got %0d ", job.tag);
      for (int b = 0; b < SECTOR_BYTES; b++)
        $fwrite(job_fd, "%02x", memory.read_byte(job.data_addr + b));
      for (int b = 0; b < job.meta_len; b++)
        $fwrite(job_fd, "%02x", memory.read_byte(job.meta_addr + b));
      $fwrite(job_fd, "\nwrites %0d %0d\n", job.tag,
              memory.touches(job.data_addr, job.data_addr + SECTOR_BYTES, job.doorbell_cycle, 1) +
              memory.touches(job.meta_addr, job.meta_addr + job.meta_len, job.doorbell_cycle, 1));
      if (cpl.status == ST_UNCORRECTABLE)
        log_bytes("soft", job, job.soft_addr, job.soft_bytes());
    endfunction

    // checks of a read completion that follow from the interface chapter alone
    function void read_completion(cel_tb_job job, cel_cpl_t cpl);
      int total;
      int wrong;
      int first_wrong;
      if (cpl.poison != (cpl.status == ST_UNCORRECTABLE) &&
          !(cpl.poison && cpl.status == ST_BUS_ERROR && job.soft_refused))
        tb_error($sformatf("%s: %s with poison %0d", job.describe(), status_name(cpl.status),
                           cpl.poison));
      if (cpl.miscorrection && !job.may_miscorrect)
        tb_error($sformatf("%s: miscorrection flag on a page with no planted twin error",
                           job.describe()));
      total = int'(cpl.corrected_0to1) + int'(cpl.corrected_1to0);
      if (total > 16'hFFFF) total = 16'hFFFF;
      if (int'(cpl.corrected_total) != total)
        tb_error($sformatf("%s: corrected %0d, split %0d + %0d", job.describe(),
                           cpl.corrected_total, cpl.corrected_0to1, cpl.corrected_1to0));
      // a small-build sector sums the counts of the frames that ended OK, whatever its status
      if (FRAMES_PER_SECTOR == 1 && cpl.status != ST_OK &&
          (cpl.corrected_0to1 != 0 || cpl.corrected_1to0 != 0))
        tb_error($sformatf("%s: %s with corrected counts %0d and %0d", job.describe(),
                           status_name(cpl.status), cpl.corrected_0to1, cpl.corrected_1to0));

      // a success returns exactly what was written
      if (cpl.status == ST_OK) begin
        if (!job.has_expect) tb_error($sformatf("%s completed OK on an unwritten page", job.describe()));
        wrong = 0;
        first_wrong = -1;
        for (int b = 0; b < job.expect_bytes.size() && job.has_expect; b++) begin
          longint unsigned addr = b < SECTOR_BYTES ? job.data_addr + b :
              job.meta_addr + b - SECTOR_BYTES;
          if (memory.read_byte(addr) != job.expect_bytes[b]) begin
            if (first_wrong < 0) first_wrong = b;
            wrong++;
          end
        end
        if (wrong != 0)
          tb_error($sformatf("%s completed OK with %0d wrong bytes, first at byte %0d",
                             job.describe(), wrong, first_wrong));
        if (cpl.rung == 0 && job.check_counts) read_counts(job, cpl);
      end

      // erased: nothing written
      if (cpl.status == ST_ERASED) begin
        wrong = memory.touches(job.data_addr, job.data_addr + SECTOR_BYTES, job.doorbell_cycle, 1) +
            memory.touches(job.meta_addr, job.meta_addr + job.meta_len, job.doorbell_cycle, 1);
        if (wrong != 0) tb_error($sformatf("%s completed ERASED after %0d data writes",
                                           job.describe(), wrong));
      end

      // a frame whose soft read failed ends without soft data
      if (cpl.status == ST_UNCORRECTABLE && !job.soft_read_fails &&
          memory.touches(job.soft_addr, job.soft_addr + job.soft_bytes(), job.doorbell_cycle, 1) == 0)
        tb_error($sformatf("%s completed UNCORRECTABLE with no soft data written", job.describe()));
    endfunction

    // rung-0 decode: the corrections are the raw errors of the hard reads
    function void read_counts(cel_tb_job job, cel_cpl_t cpl);
      int zero_to_one = 0;
      int one_to_zero = 0;
      for (int f = 0; f < FRAMES_PER_SECTOR; f++) begin
        bit [31:0] page = job.frame_page(f);
        longint unsigned key = nands[job.channel].page_key(job.die, page);
        int up;
        int down;
        if (!nands[job.channel].last_hard.exists(key)) begin
          tb_error($sformatf("%s completed OK, frame %0d was never read", job.describe(), f));
          return;
        end
        nands[job.channel].raw_errors(job.die, page, nands[job.channel].last_hard[key], up, down);
        zero_to_one += up;
        one_to_zero += down;
      end
      if (cpl.corrected_0to1 != zero_to_one || cpl.corrected_1to0 != one_to_zero)
        tb_error($sformatf("%s: corrected 0to1 %0d 1to0 %0d, the hard read had %0d and %0d",
                           job.describe(), cpl.corrected_0to1, cpl.corrected_1to0, zero_to_one,
                           one_to_zero));
      if (zero_to_one + one_to_zero == 0 && cpl.iterations != 0)
        tb_error($sformatf("%s: clean read decoded for %0d passes, expected the bypass",
                           job.describe(), cpl.iterations));
    endfunction

    // a reset forgets every job in flight
    function void new_epoch();
      epoch++;
      reset_cycle = cycle;
      foreach (open_packet[c]) open_packet[c] = null;
      foreach (last_seq[c, r]) last_seq[c][r] = -1;
      foreach (ring_seq[r]) ring_seq[r] = 0;
    endfunction

    function void final_check();
      int count[9];
      foreach (count[s]) count[s] = 0;
      foreach (order[i]) begin
        cel_tb_job job = order[i];
        if (job.epoch != epoch || job.untaken) continue;
        if (job.completions == 0) tb_error($sformatf("%s never completed", job.describe()));
        else if (job.status >= 0 && job.status < 9) count[job.status]++;
        if (job.packet_open) tb_error($sformatf("%s left its packet open", job.describe()));
      end
      $display(
          "completions: OK %0d, ERASED %0d, UNCORRECTABLE %0d, BAD_DESCRIPTOR %0d, BAD_CODE %0d, BUS_ERROR %0d, TIMEOUT %0d, ABORTED %0d, ECC_ERROR %0d",
          count[0], count[1], count[2], count[3], count[4], count[5], count[6], count[7], count[8]);
    endfunction

    function int count_status(int status, int which_epoch = -1);
      int count = 0;
      foreach (order[i])
      if ((which_epoch < 0 || order[i].epoch == which_epoch) && order[i].completions != 0 &&
            order[i].status == status)
        count++;
      return count;
    endfunction

    // encoder log read by the codec model
    function int write_log(string path, cel_tb_memory mem);
      int fd;
      string files[int];
      int logged = 0;
      fd = $fopen(path, "w");
      if (fd == 0) begin
        tb_error($sformatf("cannot write %s", path));
        return 0;
      end
      foreach (packets[i]) begin
        cel_tb_job job = packets[i].job;
        if (!job.must_log) continue;
        if (files.exists(job.code_id) && files[job.code_id] != job.code_file)
          tb_error(
              $sformatf(
              "code %0d logged with both %s and %s", job.code_id, files[job.code_id], job.code_file
              ));
        files[job.code_id] = job.code_file;
      end
      foreach (files[id]) $fwrite(fd, "codefile %0d %s\n", id, files[id]);
      foreach (packets[i]) begin
        cel_tb_job job = packets[i].job;
        int frame = packets[i].frame;
        int frame_meta = job.meta_len / FRAMES_PER_SECTOR;
        if (!job.must_log || packets[i].poison) continue;
        $fwrite(fd, "job %0d code %0d die %0d page %08x meta %0d z %0d\n", job.tag, job.code_id,
                job.die, packets[i].page, job.meta_len, Z);
        $fwrite(fd, "payload ");
        for (int b = 0; b < FRAME_DATA_BYTES; b++)
        $fwrite(fd, "%02x", mem.read_byte(job.data_addr + frame * FRAME_DATA_BYTES + b));
        for (int b = 0; b < frame_meta; b++)
        $fwrite(fd, "%02x", mem.read_byte(job.meta_addr + frame * frame_meta + b));
        $fwrite(fd, "\nbeats %0d\n", packets[i].data.size());
        foreach (packets[i].data[k])
        $fwrite(fd, "%016x %02x\n", packets[i].data[k], packets[i].keep[k]);
        $fwrite(fd, "end\n");
        logged++;
      end
      $fclose(fd);
      return logged;
    endfunction
  endclass

  // knobs of the bus and channel models
  class cel_tb_config;
    int ar_ready_pct;
    int aw_ready_pct;
    int w_ready_pct;
    int r_gap_pct;
    int b_gap_pct;
    int rd_latency_min;
    int rd_latency_max;
    int wr_latency_min;
    int wr_latency_max;
    bit reorder;
    // awready, wready and arready are raised only after a cycle with their valid high
    bit ready_waits_valid;
    int wr_ready_pct[NUM_CHANNELS];
    int wr_stall_pct[NUM_CHANNELS];
    int wr_stall_max[NUM_CHANNELS];
    int rreq_ready_pct[NUM_CHANNELS];
    int rd_gap_pct[NUM_CHANNELS];
    int rd_error_pct[NUM_CHANNELS];
    int rd_error_next[NUM_CHANNELS];
    // beats of a plane after which its stream holds tvalid low, -1 for none
    int rd_hold_after[NUM_CHANNELS];
    int tr_cycles[NUM_CHANNELS][DIES_PER_CHANNEL];
    bit die_serial[NUM_CHANNELS];
    bit dead[NUM_CHANNELS];
    int soft_delta;
    int erased_bits;

    function new();
      busy();
    endfunction

    function void busy();
      ar_ready_pct = 70;
      aw_ready_pct = 70;
      w_ready_pct = 80;
      r_gap_pct = 15;
      b_gap_pct = 30;
      rd_latency_min = 4;
      rd_latency_max = 60;
      wr_latency_min = 2;
      wr_latency_max = 40;
      reorder = 1;
      ready_waits_valid = 0;
      foreach (wr_ready_pct[c]) begin
        wr_ready_pct[c] = 60;
        wr_stall_pct[c] = 1;
        wr_stall_max[c] = 200;
        rreq_ready_pct[c] = 70;
        rd_gap_pct[c] = 10;
        rd_error_pct[c] = 0;
        rd_error_next[c] = 0;
        rd_hold_after[c] = -1;
        die_serial[c] = 1;
        dead[c] = 0;
        foreach (tr_cycles[c][d]) tr_cycles[c][d] = 400 + 50 * d;
      end
      soft_delta  = 4;
      erased_bits = 8 * (FRAME_DATA_BYTES + CRC_BYTES) + 9 * Z;
    endfunction

    function void full_rate();
      ar_ready_pct = 100;
      aw_ready_pct = 100;
      w_ready_pct = 100;
      r_gap_pct = 0;
      b_gap_pct = 0;
      rd_latency_min = 2;
      rd_latency_max = 2;
      wr_latency_min = 2;
      wr_latency_max = 2;
      reorder = 0;
      foreach (wr_ready_pct[c]) begin
        wr_ready_pct[c] = 100;
        wr_stall_pct[c] = 0;
      end
    endfunction
  endclass

  // shared environment
  cel_tb_config cfg;
  cel_tb_memory mem;
  cel_tb_scoreboard sb;
  cel_tb_rand rng;
  cel_tb_nand flash[NUM_CHANNELS];

  // every accepted register write, for the channel models and the read-path model
  function automatic void register_written(logic [15:0] addr, logic [31:0] data);
    if (job_fd != 0) $fwrite(job_fd, "reg %0d %04x %08x\n", cycle, addr, data);
    if (addr == REG_CHAN_CREDITS) chan_credits = int'(data[5:0]);
    if (addr == REG_CHAN_RESET)
      for (int c = 0; c < NUM_CHANNELS; c++) if (data[c]) chan_reset_cycle[c] = cycle;
  endfunction

endpackage
