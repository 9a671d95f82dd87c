module cel_tb_axi_mem
  import cel_pkg::*;
  import cel_tb_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic [  AXI_ID_W-1:0] i_awid,
    input  logic [AXI_ADDR_W-1:0] i_awaddr,
    input  logic [           7:0] i_awlen,
    input  logic [           2:0] i_awsize,
    input  logic [           1:0] i_awburst,
    input  logic                  i_wvalid,
    output logic                  o_wready,
    input  logic [AXI_DATA_W-1:0] i_wdata,
    input  logic [AXI_STRB_W-1:0] i_wstrb,
    input  logic                  i_wlast,
    output logic                  o_bvalid,
    input  logic                  i_bready,
    output logic [  AXI_ID_W-1:0] o_bid,
    output logic [           1:0] o_bresp,
    input  logic                  i_arvalid,
    output logic                  o_arready,
    input  logic [  AXI_ID_W-1:0] i_arid,
    input  logic [AXI_ADDR_W-1:0] i_araddr,
    input  logic [           7:0] i_arlen,
    input  logic [           2:0] i_arsize,
    input  logic [           1:0] i_arburst,
    output logic                  o_rvalid,
    input  logic                  i_rready,
    output logic [  AXI_ID_W-1:0] o_rid,
    output logic [AXI_DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast
);

  localparam int NUM_IDS = 1 << AXI_ID_W;

  typedef struct {
    int id;
    longint unsigned addr;
    int beats;
    longint unsigned ready_at;
  } burst_t;

  typedef struct {
    int id;
    bit [1:0] resp;
    longint unsigned addr;
    longint unsigned ready_at;
  } response_t;

  typedef struct {
    bit [AXI_DATA_W-1:0] data;
    bit [AXI_STRB_W-1:0] strb;
    bit last;
  } wbeat_t;

  burst_t read_queue[NUM_IDS][$];
  burst_t read_burst;
  bit read_active;
  int read_beat;

  burst_t aw_queue[$];
  wbeat_t w_queue[$];
  response_t b_queue[NUM_IDS][$];
  response_t b_current;
  response_t b_done[$];
  int aw_count;
  int w_bursts;
  bit w_in_burst;

  longint unsigned reads_accepted;
  longint unsigned writes_accepted;
  longint unsigned read_beats;
  longint unsigned write_beats;

  initial begin
    o_awready = 0;
    o_wready = 0;
    o_bvalid = 0;
    o_bid = '0;
    o_bresp = '0;
    o_arready = 0;
    o_rvalid = 0;
    o_rid = '0;
    o_rdata = '0;
    o_rresp = '0;
    o_rlast = 0;
    read_active = 0;
    read_beat = 0;
    aw_count = 0;
    w_bursts = 0;
    w_in_burst = 0;
    reads_accepted = 0;
    writes_accepted = 0;
    read_beats = 0;
    write_beats = 0;
  end

  function automatic int latency(int low, int high);
    return (high > low) ? rng.range(low, high) : low;
  endfunction

  function automatic void check_burst(string kind, longint unsigned addr, int len, int size,
                                      int burst);
    if (burst != 1) tb_error($sformatf("axi %s: burst type %0d at %h", kind, burst, addr));
    if (size != AXI_SIZE_BEAT) tb_error($sformatf("axi %s: size %0d at %h", kind, size, addr));
    if (len > 15) tb_error($sformatf("axi %s: %0d beats at %h", kind, len + 1, addr));
    if (addr % AXI_BEAT_BYTES != 0) tb_error($sformatf("axi %s: unaligned address %h", kind, addr));
    if (addr / PAGE_4K != (addr + (len + 1) * AXI_BEAT_BYTES - 1) / PAGE_4K)
      tb_error($sformatf("axi %s: burst at %h of %0d beats crosses 4 KiB", kind, addr, len + 1));
  endfunction

  // The draw is taken in every cycle, so the knob changes no other draw. A subordinate that waits
  // for valid raises ready only after a cycle with valid high.
  function automatic bit ready_next(int percent, logic valid);
    bit draw = rng.chance(percent);
    return draw && (valid || !cfg.ready_waits_valid);
  endfunction

  // pick among the ids whose head burst is due, the oldest one when reordering is off
  function automatic int pick_read();
    int due[$];
    for (int id = 0; id < NUM_IDS; id++)
    if (read_queue[id].size() != 0 && read_queue[id][0].ready_at <= cycle) due.push_back(id);
    if (due.size() == 0) return -1;
    if (!cfg.reorder) begin
      longint unsigned oldest = read_queue[due[0]][0].ready_at;
      int best = due[0];
      foreach (due[i]) begin
        if (read_queue[due[i]][0].ready_at < oldest) begin
          oldest = read_queue[due[i]][0].ready_at;
          best   = due[i];
        end
      end
      return best;
    end
    return due[rng.below(due.size())];
  endfunction

  function automatic int pick_response();
    int due[$];
    for (int id = 0; id < NUM_IDS; id++)
    if (b_queue[id].size() != 0 && b_queue[id][0].ready_at <= cycle) due.push_back(id);
    if (due.size() == 0) return -1;
    return cfg.reorder ? due[rng.below(due.size())] : due[0];
  endfunction

  function automatic void reset_state();
    for (int id = 0; id < NUM_IDS; id++) begin
      read_queue[id].delete();
      b_queue[id].delete();
    end
    aw_queue.delete();
    w_queue.delete();
    read_active = 0;
    read_beat = 0;
    aw_count = 0;
    w_bursts = 0;
    w_in_burst = 0;
  endfunction

  function automatic int first_strobe(bit [AXI_STRB_W-1:0] strb);
    for (int b = 0; b < AXI_STRB_W; b++) if (strb[b]) return b;
    return 0;
  endfunction

  // error responses on writes, with the job and frame whose buffer holds the first refused byte;
  // the frame is -1 in a soft buffer or outside every job
  function automatic void log_write_error(burst_t burst, longint unsigned addr, bit [1:0] resp);
    cel_tb_job job = sb.find_buffer(addr);
    int tag = -1;
    int frame = -1;
    if (job != null) begin
      tag = int'(job.tag);
      if (addr >= job.data_addr && addr < job.data_addr + SECTOR_BYTES)
        frame = int'((addr - job.data_addr) / FRAME_DATA_BYTES);
      else if (job.meta_len != 0 && addr >= job.meta_addr && addr < job.meta_addr + job.meta_len)
        frame = int'((addr - job.meta_addr) / (job.meta_len / FRAMES_PER_SECTOR));
      else if (job.opcode == 2 && addr >= job.soft_addr)
        job.soft_refused = 1;
    end
    if (job_fd != 0)
      $fwrite(job_fd, "axierr tag %0d frame %0d addr %0h beats %0d resp %0d cycle %0d\n", tag,
              frame, burst.addr, burst.beats, resp, cycle);
  endfunction

  // a write burst is done once its address and last data beat are in
  function automatic void retire_writes();
    while (aw_queue.size() != 0) begin
      burst_t burst = aw_queue[0];
      int last_index = -1;
      bit [1:0] resp = RESP_OKAY;
      longint unsigned error_addr = 0;
      response_t response;
      foreach (w_queue[i]) begin
        if (w_queue[i].last) begin
          last_index = i;
          break;
        end
      end
      if (last_index < 0 && w_queue.size() < burst.beats) return;
      if (last_index < 0 || last_index + 1 != burst.beats) begin
        tb_error($sformatf(
                 "axi write: wlast after %0d beats, burst at %h has %0d",
                 last_index + 1,
                 burst.addr,
                 burst.beats
                 ));
        if (last_index < 0) last_index = burst.beats - 1;
      end
      for (int i = 0; i <= last_index; i++) begin
        longint unsigned addr = burst.addr + i * AXI_BEAT_BYTES;
        bit [1:0] beat = mem.beat_resp(addr, 1'b1);
        if (beat != RESP_OKAY && resp == RESP_OKAY) error_addr = addr + first_strobe(w_queue[0].strb);
        if (beat != RESP_OKAY) resp = beat;
        else mem.write_word(addr, w_queue[0].data, w_queue[0].strb);
        void'(w_queue.pop_front());
      end
      void'(aw_queue.pop_front());
      if (resp != RESP_OKAY) log_write_error(burst, error_addr, resp);
      response.id = burst.id;
      response.resp = resp;
      response.addr = burst.addr;
      response.ready_at = cycle + latency(cfg.wr_latency_min, cfg.wr_latency_max);
      b_queue[burst.id].push_back(response);
    end
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      reset_state();
      o_awready <= 1'b0;
      o_wready  <= 1'b0;
      o_arready <= 1'b0;
      o_bvalid  <= 1'b0;
      o_rvalid  <= 1'b0;
    end else begin
      // read address
      if (i_arvalid && o_arready) begin
        burst_t burst;
        check_burst("read", i_araddr, int'(i_arlen), int'(i_arsize), int'(i_arburst));
        burst.id = int'(i_arid);
        burst.addr = i_araddr;
        burst.beats = int'(i_arlen) + 1;
        burst.ready_at = cycle + latency(cfg.rd_latency_min, cfg.rd_latency_max);
        read_queue[burst.id].push_back(burst);
        mem.log_access(1'b0, burst.id, burst.addr, burst.beats);
        reads_accepted++;
      end
      o_arready <= ready_next(cfg.ar_ready_pct, i_arvalid);

      // read data, interleaved between ids only at burst boundaries
      if (o_rvalid && i_rready) begin
        read_beats++;
        read_beat++;
        if (read_beat == read_burst.beats) read_active = 0;
      end
      if (!o_rvalid || i_rready) begin
        if (!read_active) begin
          automatic int id = pick_read();
          if (id >= 0) begin
            read_burst  = read_queue[id].pop_front();
            read_active = 1;
            read_beat   = 0;
          end
        end
        if (read_active && !rng.chance(cfg.r_gap_pct)) begin
          automatic longint unsigned addr = read_burst.addr + read_beat * AXI_BEAT_BYTES;
          o_rvalid <= 1'b1;
          o_rid <= AXI_ID_W'(read_burst.id);
          o_rdata <= mem.read_word(addr);
          o_rresp <= mem.beat_resp(addr, 1'b0);
          o_rlast <= (read_beat == read_burst.beats - 1);
        end else begin
          o_rvalid <= 1'b0;
          o_rdata  <= {AXI_DATA_W / 32{$urandom()}};
        end
      end

      // write address and data
      if (i_awvalid && o_awready) begin
        burst_t burst;
        check_burst("write", i_awaddr, int'(i_awlen), int'(i_awsize), int'(i_awburst));
        burst.id = int'(i_awid);
        burst.addr = i_awaddr;
        burst.beats = int'(i_awlen) + 1;
        burst.ready_at = 0;
        aw_queue.push_back(burst);
        mem.log_access(1'b1, burst.id, burst.addr, burst.beats);
        aw_count++;
        writes_accepted++;
      end
      if (i_wvalid && o_wready) begin
        wbeat_t beat;
        if (!w_in_burst) begin
          if (w_bursts > aw_count)
            tb_error($sformatf(
                     "axi write: data of burst %0d ahead of %0d addresses", w_bursts + 1, aw_count
                     ));
          w_in_burst = 1;
        end
        if (i_wlast) begin
          w_in_burst = 0;
          w_bursts++;
        end
        beat.data = i_wdata;
        beat.strb = i_wstrb;
        beat.last = i_wlast;
        w_queue.push_back(beat);
        write_beats++;
      end
      retire_writes();
      o_awready <= ready_next(cfg.aw_ready_pct, i_awvalid);
      o_wready  <= ready_next(cfg.w_ready_pct, i_wvalid);

      // write response
      if (o_bvalid && i_bready) begin
        b_current.ready_at = cycle;
        b_done.push_back(b_current);
      end
      if (!o_bvalid || i_bready) begin
        automatic int id = rng.chance(cfg.b_gap_pct) ? -1 : pick_response();
        if (id >= 0) begin
          automatic response_t response = b_queue[id].pop_front();
          b_current = response;
          o_bvalid <= 1'b1;
          o_bid <= AXI_ID_W'(response.id);
          o_bresp <= response.resp;
        end else begin
          o_bvalid <= 1'b0;
        end
      end
    end
  end

endmodule
