module cel_tb_cov
  import cel_pkg::*;
  import cel_tb_pkg::*;
(
    input logic                                    i_clk,
    input logic                                    i_rst_n,
    input logic                                    i_irq,
    input logic                                    i_psel,
    input logic                                    i_penable,
    input logic                                    i_pwrite,
    input logic [                APB_ADDR_W-1:0]   i_paddr,
    input logic [                APB_DATA_W-1:0]   i_pwdata,
    input logic                                    i_pready,
    input logic [                APB_DATA_W-1:0]   i_prdata,
    input logic                                    i_pslverr,
    input logic                                    i_arvalid,
    input logic                                    i_arready,
    input logic [                  AXI_ID_W-1:0]   i_arid,
    input logic [                AXI_ADDR_W-1:0]   i_araddr,
    input logic                                    i_awvalid,
    input logic                                    i_awready,
    input logic [                  AXI_ID_W-1:0]   i_awid,
    input logic [                AXI_ADDR_W-1:0]   i_awaddr,
    input logic                                    i_wvalid,
    input logic                                    i_wready,
    input logic                                    i_rvalid,
    input logic                                    i_rready,
    input logic [                  AXI_ID_W-1:0]   i_rid,
    input logic [                           1:0]   i_rresp,
    input logic                                    i_rlast,
    input logic                                    i_bvalid,
    input logic                                    i_bready,
    input logic [                  AXI_ID_W-1:0]   i_bid,
    input logic [                           1:0]   i_bresp,
    input logic [              NUM_CHANNELS-1:0]   i_rreq_valid,
    input logic [              NUM_CHANNELS-1:0]   i_rreq_ready,
    input logic [NUM_CHANNELS-1:0][REQ_ID_W-1:0]   i_rreq_id,
    input logic [NUM_CHANNELS-1:0][   DIE_W-1:0]   i_rreq_die,
    input logic [NUM_CHANNELS-1:0][        31:0]   i_rreq_page,
    input logic [NUM_CHANNELS-1:0][OFFSET_W-1:0]   i_rreq_offset,
    input logic [NUM_CHANNELS-1:0][  SOFT_W-1:0]   i_rreq_soft,
    input logic [              NUM_CHANNELS-1:0]   i_rd_tvalid,
    input logic [              NUM_CHANNELS-1:0]   i_rd_tready,
    input logic [              NUM_CHANNELS-1:0]   i_rd_tlast,
    input logic [NUM_CHANNELS-1:0][REQ_ID_W-1:0]   i_rd_tid,
    input logic [              NUM_CHANNELS-1:0]   i_wr_tvalid,
    input logic [              NUM_CHANNELS-1:0]   i_wr_tready
);

  // register offsets seen by the monitor
  localparam logic [15:0] REG_LADDER = 16'h218;
  localparam logic [15:0] REG_TRACKER = 16'h21C;
  localparam logic [15:0] REG_RL_OFFSET = 16'h600;
  localparam logic [15:0] REG_LOG_STATUS = 16'h700;
  localparam logic [15:0] REG_LOG_DROPPED = 16'h704;
  localparam logic [15:0] REG_LOG_HEAD0 = 16'h720;
  localparam int TRACKER_ENABLE = 16;

  // log kinds
  localparam int KIND_CORRECTED = 3;
  localparam int KIND_UNCORRECTABLE = 4;
  localparam int KIND_TIMEOUT = 7;
  localparam int KIND_ABORTED = 8;
  localparam int KIND_SKIP = 10;

  // rung classes of a read completion
  localparam int RUNG_SOFT1 = 16;
  localparam int RUNG_SOFT2 = 17;
  localparam int RUNG_RELAXED = 18;
  localparam int RUNG_DUMP = 19;

  // read-path events
  localparam int PATH_SKIP_TIER2 = 0;
  localparam int PATH_SKIP_REREAD = 1;
  localparam int PATH_ERASED = 2;
  localparam int PATH_BYPASS = 3;

  // causes of a stopped job
  localparam int STOP_ABORT_TAG = 0;
  localparam int STOP_ABORT_CHAN = 1;
  localparam int STOP_FLUSH = 2;
  localparam int STOP_TIMEOUT = 3;

  // where the bench last saw a stopped job
  localparam int WHERE_QUEUED = 0;
  localparam int WHERE_READING = 1;
  localparam int WHERE_FIRST_READ = 2;
  localparam int WHERE_RETRY_READ = 3;
  localparam int WHERE_SOFT_READ = 4;
  localparam int WHERE_WRITE_QUEUED = 5;
  localparam int WHERE_WRITE_PAYLOAD = 6;

  // axi access kinds
  localparam int ACCESS_DESCRIPTOR = 0;
  localparam int ACCESS_PAYLOAD = 1;
  localparam int ACCESS_DATA = 2;
  localparam int ACCESS_METADATA = 3;
  localparam int ACCESS_SOFT = 4;
  localparam int ACCESS_COMPLETION = 5;
  localparam int ACCESS_OTHER = 6;

  // streams
  localparam int STREAM_AR = 0;
  localparam int STREAM_AW = 1;
  localparam int STREAM_W = 2;
  localparam int STREAM_R = 3;
  localparam int STREAM_B = 4;
  localparam int STREAM_RREQ = 0;
  localparam int STREAM_RDATA = 1;
  localparam int STREAM_WDATA = 2;

  // tracker events
  localparam int TRACK_ADOPTION = 8;
  localparam int TRACK_FREEZE = 9;
  localparam int TRACK_WRITE = 10;

  // memory numbers of the error log
  localparam int MEM_T1_LAST = FB_STREAM_T1 + NUM_T1 - 1;

  // covergroups

  covergroup cg_completion with function sample (int status, int ring, int opcode);
    cp_status: coverpoint status {
      bins ok = {ST_OK};
      bins erased = {ST_ERASED};
      bins uncorrectable = {ST_UNCORRECTABLE};
      bins bad_descriptor = {ST_BAD_DESCRIPTOR};
      bins bad_code = {ST_BAD_CODE};
      bins bus_error = {ST_BUS_ERROR};
      bins timeout = {ST_TIMEOUT};
      bins aborted = {ST_ABORTED};
      bins ecc_error = {ST_ECC_ERROR};
    }
    cp_ring: coverpoint ring {bins host = {RING_HOST}; bins gc = {RING_GC};}
    cp_opcode: coverpoint opcode {bins write = {1}; bins read = {2};}
    x_status_ring: cross cp_status, cp_ring;
    x_status_opcode: cross cp_status, cp_opcode;
  endgroup

  covergroup cg_ladder with function sample (int rung_class, int status);
    cp_rung: coverpoint rung_class {
      bins first = {0};
      bins retry[] = {[1 : 4]};
      bins retry_late = {[5 : 15]};
      bins soft1 = {RUNG_SOFT1};
      bins soft2 = {RUNG_SOFT2};
      bins relaxed = {RUNG_RELAXED};
      bins dump = {RUNG_DUMP};
    }
    cp_outcome: coverpoint status {
      bins ok = {ST_OK};
      bins erased = {ST_ERASED};
      bins uncorrectable = {ST_UNCORRECTABLE};
      bins bus_error = {ST_BUS_ERROR};
      bins timeout = {ST_TIMEOUT};
      bins aborted = {ST_ABORTED};
      bins ecc_error = {ST_ECC_ERROR};
    }
    x_rung_outcome: cross cp_rung, cp_outcome;
  endgroup

  covergroup cg_read_path with function sample (int path);
    cp_path: coverpoint path {
      bins skip_tier2 = {PATH_SKIP_TIER2};
      bins skip_reread = {PATH_SKIP_REREAD};
      bins erased = {PATH_ERASED};
      bins bypass = {PATH_BYPASS};
    }
  endgroup

  covergroup cg_stop with function sample (int cause, int where);
    cp_cause: coverpoint cause {
      bins abort_tag = {STOP_ABORT_TAG};
      bins abort_chan = {STOP_ABORT_CHAN};
      bins flush = {STOP_FLUSH};
      bins timeout = {STOP_TIMEOUT};
    }
    cp_where: coverpoint where {
      bins queued = {WHERE_QUEUED};
      bins reading = {WHERE_READING};
      bins first_read = {WHERE_FIRST_READ};
      bins retry_read = {WHERE_RETRY_READ};
      bins soft_read = {WHERE_SOFT_READ};
      bins write_queued = {WHERE_WRITE_QUEUED};
      bins write_payload = {WHERE_WRITE_PAYLOAD};
    }
    x_cause_where: cross cp_cause, cp_where;
  endgroup

  // the rung of the log event of a job ended by the job manager
  covergroup cg_stop_log with function sample (int kind, int rung_class);
    cp_kind: coverpoint kind {bins timeout = {KIND_TIMEOUT}; bins aborted = {KIND_ABORTED};}
    cp_rung: coverpoint rung_class {
      bins first = {0};
      bins retry = {[1 : 15]};
      bins soft_read = {RUNG_SOFT1, RUNG_SOFT2};
      bins relaxed = {RUNG_RELAXED};
    }
    x_kind_rung: cross cp_kind, cp_rung;
  endgroup

  covergroup cg_chan_reset with function sample (int channel, int retired, bit late);
    cp_channel: coverpoint channel {bins channel[] = {[0 : NUM_CHANNELS - 1]};}
    cp_retired: coverpoint retired {
      bins none = {0};
      bins one = {1};
      bins few = {[2 : 7]};
      bins many = {[8 : $]};
    }
    cp_late: coverpoint late {bins late_plane = {1};}
    x_channel_retired: cross cp_channel, cp_retired;
  endgroup

  covergroup cg_code_write with function sample (bit refused, int others);
    cp_result: coverpoint refused {bins accepted = {0}; bins refused = {1};}
    cp_jobs: coverpoint others {
      bins idle = {0};
      bins same_code = {1};
      bins other_code = {2};
    }
    x_result_jobs: cross cp_result, cp_jobs;
  endgroup

  covergroup cg_memory with function sample (int memory, int kind);
    cp_memory: coverpoint memory {
      bins frame_buffer[] = {[0 : MEM_T1_LAST]};
      bins code_table = {12};
      bins tier2[] = {[13 : 15]};
      bins copy[] = {[16 : 19]};
      bins tier2_queue[] = {[20 : 21]};
      bins t1_copy[] = {[24 : 24 + NUM_T1 - 1]};
      bins t1_edge[] = {[32 : 32 + NUM_T1 - 1]};
      bins t1_frame[] = {[40 : 40 + NUM_T1 - 1]};
      bins seq_table[] = {[44 : 46]};
`ifndef CEL_SMALL
      bins seq_pending[] = {[48 : 48 + NUM_CHANNELS - 1]};
`endif
      bins enc_out = {56};
      bins job_table[] = {[57 : 58]};
    }
    cp_kind: coverpoint kind {
      bins corrected = {KIND_CORRECTED};
      bins uncorrectable = {KIND_UNCORRECTABLE};
    }
    x_memory_kind: cross cp_memory, cp_kind;
  endgroup

  covergroup cg_axi_error with function sample (int access, int resp);
    cp_access: coverpoint access {
      bins descriptor = {ACCESS_DESCRIPTOR};
      bins payload = {ACCESS_PAYLOAD};
      bins data = {ACCESS_DATA};
      bins metadata = {ACCESS_METADATA};
      bins soft_data = {ACCESS_SOFT};
      bins completion = {ACCESS_COMPLETION};
    }
    cp_resp: coverpoint resp {bins slverr = {RESP_SLVERR}; bins decerr = {RESP_DECERR};}
    x_access_resp: cross cp_access, cp_resp;
  endgroup

  covergroup cg_bus_stall with function sample (int stream);
    cp_stream: coverpoint stream {
      bins ar = {STREAM_AR};
      bins aw = {STREAM_AW};
      bins w = {STREAM_W};
      bins r = {STREAM_R};
      bins b = {STREAM_B};
    }
  endgroup

  covergroup cg_chan_stall with function sample (int stream, int channel);
    cp_stream: coverpoint stream {
      bins read_request = {STREAM_RREQ};
      bins read_data = {STREAM_RDATA};
      bins encoded_data = {STREAM_WDATA};
    }
    cp_channel: coverpoint channel {bins channel[] = {[0 : NUM_CHANNELS - 1]};}
    x_stream_channel: cross cp_stream, cp_channel;
  endgroup

  covergroup cg_tracker with function sample (int event_kind);
    cp_event: coverpoint event_kind {
      bins step[] = {[1 : 7]};
      bins adoption = {TRACK_ADOPTION};
      bins freeze = {TRACK_FREEZE};
      bins write_in_job = {TRACK_WRITE};
    }
  endgroup

  covergroup cg_log_drop with function sample (longint unsigned dropped);
    cp_dropped: coverpoint dropped {
      bins one = {1};
      bins few = {[2 : 15]};
      bins many = {[16 : 32'hFFFF_FFFE]};
      bins saturated = {32'hFFFF_FFFF};
    }
  endgroup

  covergroup cg_irq with function sample (int cause, bit line);
    cp_cause: coverpoint cause {
      bins completion = {IRQ_COMPLETION};
      bins host_fatal = {IRQ_HOST_FATAL};
      bins gc_fatal = {IRQ_GC_FATAL};
      bins cpl_fatal = {IRQ_CPL_FATAL};
      bins code_refused = {IRQ_CODE_REFUSED};
      bins ecc_corrected = {5};
      bins ecc_uncorrectable = {6};
      bins miscorrection = {7};
      bins log_not_empty = {8};
      bins log_overflow = {9};
    }
    cp_line: coverpoint line {bins low = {0}; bins high = {1};}
    x_cause_line: cross cp_cause, cp_line;
  endgroup

  cg_completion completion_cov = new;
  cg_ladder ladder_cov = new;
  cg_read_path read_path_cov = new;
  cg_stop stop_cov = new;
  cg_stop_log stop_log_cov = new;
  cg_chan_reset chan_reset_cov = new;
  cg_code_write code_write_cov = new;
  cg_memory memory_cov = new;
  cg_axi_error axi_error_cov = new;
  cg_bus_stall bus_stall_cov = new;
  cg_chan_stall chan_stall_cov = new;
  cg_tracker tracker_cov = new;
  cg_log_drop log_drop_cov = new;
  cg_irq irq_cov = new;

  // what the bench has seen of each job, by tag
  typedef struct {
    int open_requests;
    int last_kind;
    longint unsigned last_hard_offset;
    bit stopped;
    int stop_cause;
    int stop_where;
  } job_view_t;

  // a read request in flight on a channel, by request id
  typedef struct {
    int tag;
    int kind;
    int planes_left;
  } request_view_t;

  localparam int KIND_FIRST = 0;
  localparam int KIND_RETRY = 1;
  localparam int KIND_SOFT = 2;

  job_view_t jobs_seen[int unsigned];
  int hard_seen[longint unsigned];
  request_view_t requests_seen[NUM_CHANNELS][int];
  bit retired[NUM_CHANNELS][int];
  logic [31:0] ladder_word = 32'h0000_2424;
  logic [31:0] tracker_word = 32'h0F44_0040;
  int last_first_offset[NUM_CHANNELS][DIES_PER_CHANNEL];
  bit first_offset_known[NUM_CHANNELS][DIES_PER_CHANNEL];
  int adopted_offset[NUM_CHANNELS][DIES_PER_CHANNEL];
  bit adoption_pending[NUM_CHANNELS][DIES_PER_CHANNEL];
  int last_stop_cause = -1;

  initial begin
    foreach (first_offset_known[c, d]) begin
      first_offset_known[c][d] = 0;
      adoption_pending[c][d] = 0;
    end
  end

  function automatic int retries();
    return int'(ladder_word[3:0]);
  endfunction

  function automatic void view_touch(int unsigned tag);
    if (!jobs_seen.exists(tag)) begin
      job_view_t view;
      view.open_requests = 0;
      view.last_kind = -1;
      view.last_hard_offset = 0;
      view.stopped = 0;
      view.stop_cause = 0;
      view.stop_where = 0;
      jobs_seen[tag] = view;
    end
  endfunction

  // furthest point of a job seen on the channel and memory ports
  function automatic int where_of(cel_tb_job job);
    view_touch(job.tag);
    if (job.opcode == 1)
      return mem.touches(
          job.data_addr, job.data_addr + SECTOR_BYTES, job.doorbell_cycle, 0
      ) != 0 ? WHERE_WRITE_PAYLOAD : WHERE_WRITE_QUEUED;
    if (jobs_seen[job.tag].last_kind < 0) return WHERE_QUEUED;
    if (jobs_seen[job.tag].open_requests != 0) return WHERE_READING;
    case (jobs_seen[job.tag].last_kind)
      KIND_FIRST: return WHERE_FIRST_READ;
      KIND_RETRY: return WHERE_RETRY_READ;
      default: return WHERE_SOFT_READ;
    endcase
  endfunction

  function automatic int rung_class(int rung, bit poison);
    int retry_count = retries();
    if (rung <= retry_count) return rung;
    if (rung == retry_count + 1) return int'(ladder_word[5:4]) == 1 ? RUNG_SOFT1 : RUNG_SOFT2;
    return poison ? RUNG_DUMP : RUNG_RELAXED;
  endfunction

  // completion entries, from the ring poller
  function automatic void completion(bit [CPL_W-1:0] entry);
    cel_cpl_t cpl = entry;
    cel_tb_job job;
    int status = int'(cpl.status);
    if (!sb.jobs.exists(cpl.tag)) return;
    job = sb.jobs[cpl.tag];
    completion_cov.sample(status, cpl.gc ? RING_GC : RING_HOST, job.opcode);
    view_touch(job.tag);
    if (status == ST_ABORTED && jobs_seen[job.tag].stopped)
      stop_cov.sample(jobs_seen[job.tag].stop_cause, jobs_seen[job.tag].stop_where);
    if (status == ST_TIMEOUT) stop_cov.sample(STOP_TIMEOUT, where_of(job));
    if (job.opcode != 2 || status == ST_BAD_DESCRIPTOR || status == ST_BAD_CODE) return;
    ladder_cov.sample(rung_class(int'(cpl.rung), cpl.poison), status);
    if (status == ST_ERASED) read_path_cov.sample(PATH_ERASED);
    if (status == ST_OK && cpl.rung == 0 && cpl.iterations == 0) read_path_cov.sample(PATH_BYPASS);

    // a retry success is adopted by the tracker at the offset it read at
    if (status == ST_OK && cpl.rung != 0 && int'(cpl.rung) <= retries() &&
        tracker_word[TRACKER_ENABLE] && job.channel < NUM_CHANNELS) begin
      adopted_offset[job.channel][job.die] = int'($signed(8'(jobs_seen[job.tag].last_hard_offset)));
      adoption_pending[job.channel][job.die] = 1;
    end
  endfunction

  // outstanding jobs that a stop register write reaches
  function automatic void stop_posted(int cause, logic [31:0] data);
    foreach (sb.order[i]) begin
      cel_tb_job job = sb.order[i];
      bit hit;
      if (job.epoch != sb.epoch || job.completions != 0 || job.untaken || job.doorbell_cycle == 0)
        continue;
      case (cause)
        STOP_ABORT_TAG: hit = job.tag[15:0] == data[15:0];
        STOP_ABORT_CHAN: hit = job.channel < 32 && data[job.channel];
        default: hit = data[0];
      endcase
      if (!hit || mem.first_read(job.desc_addr, job.place_cycle) < 0) continue;
      view_touch(job.tag);
      if (jobs_seen[job.tag].stopped) continue;
      jobs_seen[job.tag].stopped = 1;
      jobs_seen[job.tag].stop_cause = cause;
      jobs_seen[job.tag].stop_where = where_of(job);
    end
  endfunction

  // jobs in flight relative to a code being rewritten
  function automatic int code_users(int code_id);
    int users = 0;
    foreach (sb.order[i]) begin
      cel_tb_job job = sb.order[i];
      if (job.epoch != sb.epoch || job.completions != 0 || job.untaken || job.doorbell_cycle == 0)
        continue;
      if (job.code_id == code_id) return 1;
      users = 2;
    end
    return users;
  endfunction

  function automatic bit die_busy(int channel, int die);
    foreach (sb.order[i]) begin
      cel_tb_job job = sb.order[i];
      if (job.epoch == sb.epoch && job.completions == 0 && !job.untaken && job.opcode == 2 &&
          job.doorbell_cycle != 0 && job.channel == channel && job.die == die)
        return 1;
    end
    return 0;
  endfunction

  function automatic bit reads_in_flight();
    foreach (sb.order[i]) begin
      cel_tb_job job = sb.order[i];
      if (job.epoch == sb.epoch && job.completions == 0 && !job.untaken && job.opcode == 2 &&
          job.doorbell_cycle != 0)
        return 1;
    end
    return 0;
  endfunction

  // access kind of an address, from the rings and the jobs' buffers
  function automatic int access_of(longint unsigned addr, bit write);
    cel_tb_job job;
    for (int r = 0; r < 2; r++)
      if (addr >= cel_tb_top.sq_base[r] &&
          addr < cel_tb_top.sq_base[r] + (DESC_BYTES << cel_tb_top.sq_log2[r]))
        return ACCESS_DESCRIPTOR;
    if (addr >= cel_tb_top.cq_base && addr < cel_tb_top.cq_base + (CPL_BYTES << cel_tb_top.cq_log2))
      return ACCESS_COMPLETION;
    job = sb.find_buffer(addr);
    if (job == null) return ACCESS_OTHER;
    if (job.opcode == 1) return write ? ACCESS_OTHER : ACCESS_PAYLOAD;
    if (addr >= job.data_addr && addr < job.data_addr + SECTOR_BYTES) return ACCESS_DATA;
    if (job.meta_len != 0 && addr >= job.meta_addr && addr < job.meta_addr + job.meta_len)
      return ACCESS_METADATA;
    return ACCESS_SOFT;
  endfunction

  // apb transfers as the firmware model sees them
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      ladder_word  = FRAMES_PER_SECTOR != 1 ? 32'h0000_2224 : 32'h0000_2424;
      tracker_word = 32'h0F44_0040;
    end else if (i_psel && i_penable && i_pready) begin
      automatic logic [15:0] addr = 16'(i_paddr);
      if (i_pwrite && !i_pslverr) begin
        if (addr == REG_LADDER) ladder_word = i_pwdata;
        if (addr == REG_TRACKER) begin
          if (tracker_word[TRACKER_ENABLE] && !i_pwdata[TRACKER_ENABLE] && reads_in_flight())
            tracker_cov.sample(TRACK_FREEZE);
          tracker_word = i_pwdata;
        end
        if (addr == REG_ABORT_TAG) stop_posted(STOP_ABORT_TAG, i_pwdata);
        if (addr == REG_ABORT_CHAN) stop_posted(STOP_ABORT_CHAN, i_pwdata);
        if (addr == REG_FLUSH) stop_posted(STOP_FLUSH, i_pwdata);
        if (addr == REG_CHAN_RESET)
          for (int c = 0; c < NUM_CHANNELS; c++)
            if (i_pwdata[c]) begin
              chan_reset_cov.sample(c, requests_seen[c].size(), 0);
              foreach (requests_seen[c][id]) retired[c][id] = 1;
              requests_seen[c].delete();
            end
      end
      if (i_pwrite && addr >= REG_RL_OFFSET && addr < REG_RL_OFFSET + 16'(32 * NUM_CHANNELS)) begin
        automatic int channel = int'(addr - REG_RL_OFFSET) / 32;
        automatic int die = (int'(addr - REG_RL_OFFSET) / 4) % 8;
        if (!i_pslverr && die_busy(channel, die)) tracker_cov.sample(TRACK_WRITE);
        first_offset_known[channel][die] = 0;
        adoption_pending[channel][die] = 0;
      end
      if (i_pwrite && (addr >= REG_CODE_ENTRY || (addr >= REG_CODE_DIMS &&
          addr < REG_CODE_DIMS + 16'(32 * NUM_CODES) && addr[4:0] == 5'h0))) begin
        automatic int code_id = addr >= REG_CODE_ENTRY ? int'(addr - REG_CODE_ENTRY) / 4096 :
            int'(addr - REG_CODE_DIMS) / 32;
        if (code_id < NUM_CODES) code_write_cov.sample(i_pslverr, code_users(code_id));
      end
      if (!i_pwrite && !i_pslverr) begin
        if (addr == REG_IRQ_STATUS)
          for (int b = 0; b < 10; b++) if (i_prdata[b]) irq_cov.sample(b, i_irq);
        if (addr == REG_LOG_DROPPED && i_prdata != 0) log_drop_cov.sample(longint'(i_prdata));
        if (addr == REG_LOG_HEAD0 && i_prdata[31]) begin
          automatic int kind = int'(i_prdata[3:0]);
          automatic int detail = int'(i_prdata[7:4]);
          if (kind == KIND_CORRECTED || kind == KIND_UNCORRECTABLE)
            memory_cov.sample(int'(i_prdata[29:24]), kind);
          if (kind == KIND_SKIP)
            read_path_cov.sample(detail == 0 ? PATH_SKIP_TIER2 : PATH_SKIP_REREAD);
          if (kind == KIND_TIMEOUT || kind == KIND_ABORTED)
            stop_log_cov.sample(kind, rung_class(int'(i_prdata[23:16]), 1'b0));
        end
      end
    end
  end

  // read requests and the planes that answer them; a stall is sampled in its first cycle
  logic [2:0] chan_stalled[NUM_CHANNELS] = '{default: '0};

  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : gen_chan
    always @(posedge i_clk) begin
      if (!i_rst_n) begin
        requests_seen[c].delete();
        retired[c].delete();
        foreach (first_offset_known[c][d]) begin
          first_offset_known[c][d] = 0;
          adoption_pending[c][d] = 0;
        end
      end else begin
        if (i_rreq_valid[c] && i_rreq_ready[c]) begin
          automatic cel_tb_job job = sb.find_read(c, int'(i_rreq_die[c]), i_rreq_page[c]);
          automatic request_view_t request;
          automatic int die = int'(i_rreq_die[c]);
          automatic int offset = int'($signed(i_rreq_offset[c]));
          request.tag = -1;
          request.kind = KIND_FIRST;
          request.planes_left = 1 + int'(i_rreq_soft[c]);
          if (job != null) begin
            view_touch(job.tag);
            request.tag = int'(job.tag);
            if (i_rreq_soft[c] != 0) begin
              request.kind = KIND_SOFT;
            end else begin
              automatic longint unsigned key = {31'd0, job.tag, i_rreq_page[c][31]};
              if (!hard_seen.exists(key)) hard_seen[key] = 0;
              request.kind = hard_seen[key] == 0 ? KIND_FIRST : KIND_RETRY;
              hard_seen[key]++;
              jobs_seen[job.tag].last_hard_offset = longint'(offset);
            end
            jobs_seen[job.tag].open_requests++;
            jobs_seen[job.tag].last_kind = request.kind;
          end

          // moves of the die's offset between the first reads of its jobs
          if (request.kind == KIND_FIRST && die < DIES_PER_CHANNEL) begin
            if (first_offset_known[c][die] && offset != last_first_offset[c][die]) begin
              automatic int change = offset - last_first_offset[c][die];
              if (adoption_pending[c][die] && offset == adopted_offset[c][die])
                tracker_cov.sample(TRACK_ADOPTION);
              else if (change >= -7 && change <= 7) tracker_cov.sample(change < 0 ? -change : change);
            end
            adoption_pending[c][die] = 0;
            first_offset_known[c][die] = 1;
            last_first_offset[c][die] = offset;
          end
          retired[c].delete(int'(i_rreq_id[c]));
          requests_seen[c][int'(i_rreq_id[c])] = request;
        end

        if (i_rd_tvalid[c] && i_rd_tready[c] && i_rd_tlast[c]) begin
          automatic int id = int'(i_rd_tid[c]);
          if (retired[c].exists(id)) chan_reset_cov.sample(c, -1, 1);
          if (requests_seen[c].exists(id)) begin
            requests_seen[c][id].planes_left--;
            if (requests_seen[c][id].planes_left <= 0) begin
              automatic int tag = requests_seen[c][id].tag;
              if (tag >= 0 && jobs_seen.exists(tag) && jobs_seen[tag].open_requests > 0)
                jobs_seen[tag].open_requests--;
              requests_seen[c].delete(id);
            end
          end
        end

        if (i_rreq_valid[c] && !i_rreq_ready[c] && !chan_stalled[c][STREAM_RREQ])
          chan_stall_cov.sample(STREAM_RREQ, c);
        if (i_rd_tvalid[c] && !i_rd_tready[c] && !chan_stalled[c][STREAM_RDATA])
          chan_stall_cov.sample(STREAM_RDATA, c);
        if (i_wr_tvalid[c] && !i_wr_tready[c] && !chan_stalled[c][STREAM_WDATA])
          chan_stall_cov.sample(STREAM_WDATA, c);
        chan_stalled[c] = {i_wr_tvalid[c] && !i_wr_tready[c], i_rd_tvalid[c] && !i_rd_tready[c],
                           i_rreq_valid[c] && !i_rreq_ready[c]};
      end
    end
  end

  // axi errors by access kind; bursts of one id are answered in order
  longint unsigned read_addr[1<<AXI_ID_W][$];
  longint unsigned write_addr[1<<AXI_ID_W][$];
  bit read_error_seen[1<<AXI_ID_W];
  logic [4:0] bus_stalled = '0;

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      foreach (read_addr[id]) begin
        read_addr[id].delete();
        write_addr[id].delete();
        read_error_seen[id] = 0;
      end
    end else begin
      if (i_arvalid && i_arready) read_addr[int'(i_arid)].push_back(longint'(i_araddr));
      if (i_awvalid && i_awready) write_addr[int'(i_awid)].push_back(longint'(i_awaddr));
      if (i_rvalid && i_rready) begin
        automatic int id = int'(i_rid);
        if (i_rresp != RESP_OKAY && !read_error_seen[id] && read_addr[id].size() != 0) begin
          automatic int access = access_of(read_addr[id][0], 1'b0);
          if (access != ACCESS_OTHER) axi_error_cov.sample(access, int'(i_rresp));
          read_error_seen[id] = 1;
        end
        if (i_rlast) begin
          if (read_addr[id].size() != 0) void'(read_addr[id].pop_front());
          read_error_seen[id] = 0;
        end
      end
      if (i_bvalid && i_bready) begin
        automatic int id = int'(i_bid);
        if (write_addr[id].size() != 0) begin
          automatic longint unsigned addr = write_addr[id].pop_front();
          if (i_bresp != RESP_OKAY) begin
            automatic int access = access_of(addr, 1'b1);
            if (access != ACCESS_OTHER) axi_error_cov.sample(access, int'(i_bresp));
          end
        end
      end

      bus_stalled <= {i_bvalid && !i_bready, i_rvalid && !i_rready, i_wvalid && !i_wready,
                      i_awvalid && !i_awready, i_arvalid && !i_arready};
      if (i_arvalid && !i_arready && !bus_stalled[STREAM_AR]) bus_stall_cov.sample(STREAM_AR);
      if (i_awvalid && !i_awready && !bus_stalled[STREAM_AW]) bus_stall_cov.sample(STREAM_AW);
      if (i_wvalid && !i_wready && !bus_stalled[STREAM_W]) bus_stall_cov.sample(STREAM_W);
      if (i_rvalid && !i_rready && !bus_stalled[STREAM_R]) bus_stall_cov.sample(STREAM_R);
      if (i_bvalid && !i_bready && !bus_stalled[STREAM_B]) bus_stall_cov.sample(STREAM_B);
    end
  end

endmodule
