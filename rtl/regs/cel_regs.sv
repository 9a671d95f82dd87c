module cel_regs
  import cel_pkg::*;
  import cel_trk_pkg::*;
(
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_psel,
    input  logic                  i_penable,
    input  logic                  i_pwrite,
    input  logic [APB_ADDR_W-1:0] i_paddr,
    input  logic [APB_DATA_W-1:0] i_pwdata,
    input  logic [           3:0] i_pstrb,
    input  logic [           2:0] i_pprot,
    output logic                  o_pready,
    output logic [APB_DATA_W-1:0] o_prdata,
    output logic                  o_pslverr,

    output logic                  o_ct_valid,
    output logic                  o_ct_write,
    output logic [APB_ADDR_W-1:0] o_ct_addr,
    output logic [APB_DATA_W-1:0] o_ct_wdata,
    input  logic                  i_ct_ready,
    input  logic [APB_DATA_W-1:0] i_ct_rdata,
    input  logic                  i_ct_err,

    output logic                  o_log_valid,
    output logic                  o_log_write,
    output logic [APB_ADDR_W-1:0] o_log_addr,
    output logic [APB_DATA_W-1:0] o_log_wdata,
    input  logic                  i_log_ready,
    input  logic [APB_DATA_W-1:0] i_log_rdata,
    input  logic                  i_log_err,

    output cel_job_cfg_t    o_job_cfg,
    input  cel_job_status_t i_job_status,
    input  logic            i_axi_busy,
    output cel_abort_cmd_t  o_abort,

    output logic [NUM_CHANNELS-1:0] o_chan_reset,
    output logic [             5:0] o_chan_credits,

    output logic         [ 2:0] o_t1_k,
    output logic         [ 1:0] o_t1_beta,
    output logic         [ 2:0] o_t1_alpha,
    output logic         [ 7:0] o_t1_iter_cap,
    output logic         [31:0] o_t1_seed,
    output logic         [15:0] o_t2_ctrl,
    output logic         [15:0] o_erased_threshold,
    output logic         [15:0] o_skip_threshold,
    output logic         [ 4:0] o_t2_wait_limit,
    output logic         [15:0] o_ladder,
    output logic         [FB_HARD_COUNT_W-1:0] o_hard_share,
    output cel_trk_cfg_t        o_tracker,
    output logic         [31:0] o_llr_table       [NUM_CHANNELS][8],
    output logic         [ 7:0] o_retry_table     [          16],

    input  logic [       7:0] i_rl_offset       [NUM_CHANNELS][8],
    output logic              o_rl_write_valid,
    output logic [CHAN_W-1:0] o_rl_write_channel,
    output logic [ DIE_W-1:0] o_rl_write_die,
    output logic [       7:0] o_rl_write_offset,

    input  logic [9:0] i_irq_events,
    output logic       o_irq
);

  localparam int unsigned NUM_RINGS = 3;
  localparam int unsigned RING_HOST = 0;
  localparam int unsigned RING_GC = 1;
  localparam int unsigned RING_CPL = 2;
  localparam int unsigned IDX_W = 12;
  localparam int unsigned RETRY_ENTRIES = 16;
  localparam int unsigned IRQ_W = 10;
  localparam int unsigned TRACKER_W = 28;
  localparam int unsigned TRACKER_STEPS = 3;

  localparam logic [31:0] ID_VALUE = 32'h4345_4C31;
  localparam logic [31:0] BUILD_VALUE = {
    4'($clog2(RECOVERY_SLOTS)),
    4'($clog2(HARD_SLOTS)),
    4'($clog2(JOB_SLOTS)),
    4'(FRAMES_PER_SECTOR),
    4'($clog2(AXI_BEAT_BYTES)),
    4'(NUM_CHANNELS),
    4'(NUM_T1),
    4'(Z_W)
  };

  // reset values
  localparam logic [15:0] PRESCALE_RESET = 16'h1000;
  localparam logic [7:0] GC_GUARD_RESET = 8'd8;
  localparam logic [5:0] CREDITS_RESET = 6'd32;
  localparam logic [3:0] RING_SIZE_RESET = 4'd2;
  localparam logic [10:0] T1_CTRL_RESET = 11'h504;
  localparam logic [7:0] T1_ITER_CAP_RESET = 8'd16;
  localparam logic [31:0] T1_SEED_RESET = 32'h1;
  localparam logic [15:0] T2_CTRL_RESET = 16'h4114;
  localparam logic [4:0] T2_WAIT_RESET = 5'd2;
  localparam logic [3:0] RECOVERY_FLIGHT_RESET = 4'((RECOVERY_SLOTS < 4) ? RECOVERY_SLOTS : 4);
  localparam logic [15:0] LADDER_RESET = {4'd2, RECOVERY_FLIGHT_RESET, 2'd0, 2'd2, 4'd4};
  localparam logic [FB_HARD_COUNT_W-1:0] HARD_SHARE_RESET = FB_HARD_COUNT_W'(HARD_SLOTS);
  localparam logic [27:0] TRACKER_RESET = 28'hF44_0040;
  localparam logic [31:0] TRACKER_STEP_RESET[3] = '{32'h0100_0080, 32'h0400_0200, 32'h1000_0800};

  // field masks
  localparam logic [10:0] T1_CTRL_MASK = 11'h737;
  localparam logic [15:0] T2_CTRL_MASK = 16'hF3FF;
  localparam logic [15:0] LADDER_MASK = 16'hFF3F;

  // register offsets
  localparam logic [APB_ADDR_W-1:0] A_ID = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] A_BUILD = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] A_CTRL = 16'h0008;
  localparam logic [APB_ADDR_W-1:0] A_STATUS = 16'h000C;
  localparam logic [APB_ADDR_W-1:0] A_IRQ_STATUS = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] A_IRQ_ENABLE = 16'h0014;
  localparam logic [APB_ADDR_W-1:0] A_ABORT_TAG = 16'h0018;
  localparam logic [APB_ADDR_W-1:0] A_ABORT_CHAN = 16'h001C;
  localparam logic [APB_ADDR_W-1:0] A_FLUSH = 16'h0020;
  localparam logic [APB_ADDR_W-1:0] A_CHAN_RESET = 16'h0024;
  localparam logic [APB_ADDR_W-1:0] A_TIMEOUT_PRESCALE = 16'h0028;
  localparam logic [APB_ADDR_W-1:0] A_TIMEOUT_HOST = 16'h002C;
  localparam logic [APB_ADDR_W-1:0] A_TIMEOUT_GC = 16'h0030;
  localparam logic [APB_ADDR_W-1:0] A_GC_GUARD = 16'h0034;
  localparam logic [APB_ADDR_W-1:0] A_CHAN_CREDITS = 16'h0038;
  localparam logic [APB_ADDR_W-1:0] A_T1_CTRL = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] A_T1_ITER_CAP = 16'h0204;
  localparam logic [APB_ADDR_W-1:0] A_T1_SEED = 16'h0208;
  localparam logic [APB_ADDR_W-1:0] A_T2_CTRL = 16'h020C;
  localparam logic [APB_ADDR_W-1:0] A_ERASED_THRESHOLD = 16'h0210;
  localparam logic [APB_ADDR_W-1:0] A_SKIP_THRESHOLD = 16'h0214;
  localparam logic [APB_ADDR_W-1:0] A_LADDER = 16'h0218;
  localparam logic [APB_ADDR_W-1:0] A_TRACKER = 16'h021C;
  localparam logic [APB_ADDR_W-1:0] A_TRACKER_STEP0 = 16'h0220;
  localparam logic [APB_ADDR_W-1:0] A_TRACKER_STEP1 = 16'h0224;
  localparam logic [APB_ADDR_W-1:0] A_TRACKER_STEP2 = 16'h0228;
  localparam logic [APB_ADDR_W-1:0] A_HARD_SHARE = 16'h022C;

  // ring registers: host at 0x100, gc at 0x120, completion at 0x140
  localparam logic [2:0] R_BASE_LO = 3'd0;
  localparam logic [2:0] R_BASE_HI = 3'd1;
  localparam logic [2:0] R_SIZE = 3'd2;
  localparam logic [2:0] R_PRODUCER = 3'd3;
  localparam logic [2:0] R_CONSUMER = 3'd4;

  localparam logic [7:0] PAGE_RINGS = 8'h01;
  localparam logic [7:0] PAGE_LLR = 8'h04;
  localparam logic [7:0] PAGE_RETRY = 8'h05;
  localparam logic [7:0] PAGE_RL_OFFSET = 8'h06;
  localparam logic [7:0] PAGE_LOG = 8'h07;
  localparam logic [7:0] PAGE_LOG_COUNTS = 8'h08;
  localparam logic [7:0] PAGE_CODE_REGS = 8'h10;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_ACCESS,
    ST_DONE,
    ST_TABLE
  } apb_state_e;

  // apb request
  apb_state_e                        state_r;
  apb_state_e                        state_nxt;
  logic           [  APB_ADDR_W-1:0] addr_r;
  logic           [  APB_ADDR_W-1:0] addr_nxt;
  logic           [  APB_DATA_W-1:0] wdata_r;
  logic           [  APB_DATA_W-1:0] wdata_nxt;
  logic                              write_r;
  logic                              write_nxt;
  logic                              strb_full_r;
  logic                              strb_full_nxt;
  logic           [  APB_DATA_W-1:0] prdata_r;
  logic           [  APB_DATA_W-1:0] prdata_nxt;
  logic                              pslverr_r;
  logic                              pslverr_nxt;
  logic                              log_sel_r;
  logic                              log_sel_nxt;
  logic                              table_ready;

  logic                              setup;
  logic                              setup_table;
  logic                              access;
  logic                              wr;

  // decode
  logic           [  APB_DATA_W-1:0] rdata;
  logic                              hit;
  logic                              read_only;
  logic                              field_bad;
  logic                              error;
  logic           [             7:0] page;
  logic           [             1:0] ring;
  logic           [             2:0] ring_reg;
  logic                              ring_valid;
  logic           [      CHAN_W-1:0] die_chan;
  logic           [       DIE_W-1:0] die;
  logic                              die_chan_valid;
  logic           [             3:0] retry_index;

  // register state
  logic           [   NUM_RINGS-1:0] ctrl_r;
  logic           [   NUM_RINGS-1:0] ctrl_nxt;
  logic           [       IRQ_W-1:0] irq_status_r;
  logic           [       IRQ_W-1:0] irq_status_nxt;
  logic           [       IRQ_W-1:0] irq_enable_r;
  logic           [       IRQ_W-1:0] irq_enable_nxt;
  logic           [            15:0] prescale_r;
  logic           [            15:0] prescale_nxt;
  logic           [            15:0] timeout_host_r;
  logic           [            15:0] timeout_host_nxt;
  logic           [            15:0] timeout_gc_r;
  logic           [            15:0] timeout_gc_nxt;
  logic           [             7:0] gc_guard_r;
  logic           [             7:0] gc_guard_nxt;
  logic           [             5:0] credits_r;
  logic           [             5:0] credits_nxt;
  logic           [            63:0] ring_base_r      [    NUM_RINGS];
  logic           [            63:0] ring_base_nxt    [    NUM_RINGS];
  logic           [             3:0] ring_size_r      [    NUM_RINGS];
  logic           [             3:0] ring_size_nxt    [    NUM_RINGS];
  logic           [       IDX_W-1:0] ring_index_r     [    NUM_RINGS];
  logic           [       IDX_W-1:0] ring_index_nxt   [    NUM_RINGS];
  logic           [       IDX_W-1:0] ring_status_index[    NUM_RINGS];
  logic           [            10:0] t1_ctrl_r;
  logic           [            10:0] t1_ctrl_nxt;
  logic           [             7:0] t1_iter_cap_r;
  logic           [             7:0] t1_iter_cap_nxt;
  logic           [            31:0] t1_seed_r;
  logic           [            31:0] t1_seed_nxt;
  logic           [            15:0] t2_ctrl_r;
  logic           [            15:0] t2_ctrl_nxt;
  logic           [            15:0] erased_r;
  logic           [            15:0] erased_nxt;
  logic           [            15:0] skip_r;
  logic           [            15:0] skip_nxt;
  logic           [             4:0] t2_wait_r;
  logic           [             4:0] t2_wait_nxt;
  logic           [            15:0] ladder_r;
  logic           [            15:0] ladder_nxt;
  logic           [ FB_HARD_COUNT_W-1:0] hard_share_r;
  logic           [ FB_HARD_COUNT_W-1:0] hard_share_nxt;
  logic           [   TRACKER_W-1:0] tracker_r;
  logic           [   TRACKER_W-1:0] tracker_nxt;
  logic           [            31:0] tracker_step_r   [TRACKER_STEPS];
  logic           [            31:0] tracker_step_nxt [TRACKER_STEPS];
  logic           [            31:0] llr_r            [ NUM_CHANNELS] [8];
  logic           [            31:0] llr_nxt          [ NUM_CHANNELS] [8];
  logic           [             7:0] retry_r          [RETRY_ENTRIES];
  logic           [             7:0] retry_nxt        [RETRY_ENTRIES];
  logic                              rl_write_r;
  logic                              rl_write_nxt;
  logic           [      CHAN_W-1:0] rl_channel_r;
  logic           [       DIE_W-1:0] rl_die_r;
  logic           [             7:0] rl_value_r;

  // command pulses
  cel_abort_cmd_t                    abort_r;
  cel_abort_cmd_t                    abort_nxt;
  logic           [NUM_CHANNELS-1:0] chan_reset_r;
  logic           [NUM_CHANNELS-1:0] chan_reset_nxt;

  logic                              unused_inputs;

  assign unused_inputs = ^{i_pprot, i_job_status.host_head[RING_IDX_W-1:IDX_W],
                           i_job_status.gc_head[RING_IDX_W-1:IDX_W],
                           i_job_status.cpl_tail[RING_IDX_W-1:IDX_W]};

  // apb handshake
  assign setup = i_psel && !i_penable && (state_r == ST_IDLE);
  assign setup_table = (i_paddr[15] || (i_paddr[15:8] == PAGE_CODE_REGS)
      || (i_paddr[15:8] == PAGE_LOG) || (i_paddr[15:8] == PAGE_LOG_COUNTS))
      && (i_paddr[1:0] == 2'b00) && (!i_pwrite || (i_pstrb == 4'hF));
  assign table_ready = log_sel_r ? i_log_ready : i_ct_ready;
  assign access = (state_r == ST_ACCESS);
  assign wr = access && write_r && !error;

  always_comb begin
    state_nxt = state_r;
    addr_nxt = addr_r;
    wdata_nxt = wdata_r;
    write_nxt = write_r;
    strb_full_nxt = strb_full_r;
    log_sel_nxt = log_sel_r;
    unique case (state_r)
      ST_IDLE: begin
        if (setup) begin
          addr_nxt = i_paddr;
          wdata_nxt = i_pwdata;
          write_nxt = i_pwrite;
          strb_full_nxt = (i_pstrb == 4'hF);
          log_sel_nxt = (i_paddr[15:8] == PAGE_LOG) || (i_paddr[15:8] == PAGE_LOG_COUNTS);
          state_nxt = setup_table ? ST_TABLE : ST_ACCESS;
        end
      end
      ST_ACCESS: state_nxt = ST_DONE;
      ST_DONE:   state_nxt = ST_IDLE;
      ST_TABLE: begin
        if (table_ready) begin
          state_nxt = ST_IDLE;
        end
      end
      default:   state_nxt = ST_IDLE;
    endcase
  end

  assign o_pready = i_rst_n && ((state_r == ST_DONE) || ((state_r == ST_TABLE) && table_ready));
  assign o_prdata = (state_r != ST_TABLE) ? prdata_r : (log_sel_r ? i_log_rdata : i_ct_rdata);
  assign o_pslverr = (state_r != ST_TABLE) ? pslverr_r : (log_sel_r ? i_log_err : i_ct_err);

  // code table and error log windows
  assign o_ct_valid = (state_r == ST_TABLE) && !log_sel_r;
  assign o_ct_write = write_r;
  assign o_ct_addr = addr_r;
  assign o_ct_wdata = wdata_r;
  assign o_log_valid = (state_r == ST_TABLE) && log_sel_r;
  assign o_log_write = write_r;
  assign o_log_addr = addr_r;
  assign o_log_wdata = wdata_r;

  // address decode
  assign page = addr_r[15:8];
  assign ring = addr_r[6:5];
  assign ring_reg = addr_r[4:2];
  assign ring_valid = (page == PAGE_RINGS) && (addr_r[7] == 1'b0) && (ring != 2'd3)
      && (ring_reg <= R_CONSUMER);
  assign die_chan = addr_r[5+:CHAN_W];
  assign die = addr_r[4:2];
  assign die_chan_valid = (32'(addr_r[7:5]) < NUM_CHANNELS);
  assign retry_index = addr_r[5:2];

  assign ring_status_index[RING_HOST] = i_job_status.host_head[IDX_W-1:0];
  assign ring_status_index[RING_GC] = i_job_status.gc_head[IDX_W-1:0];
  assign ring_status_index[RING_CPL] = i_job_status.cpl_tail[IDX_W-1:0];

  always_comb begin
    rdata = '0;
    hit = 1'b0;
    read_only = 1'b0;
    field_bad = 1'b0;
    if (addr_r[1:0] == 2'b00) begin
      if (page == 8'h00) begin
        hit = 1'b1;
        unique case (addr_r)
          A_ID: begin
            rdata = ID_VALUE;
            read_only = 1'b1;
          end
          A_BUILD: begin
            rdata = BUILD_VALUE;
            read_only = 1'b1;
          end
          A_CTRL: rdata = 32'(ctrl_r);
          A_STATUS: begin
            rdata[0] = i_job_status.host_halted;
            rdata[1] = i_job_status.gc_halted;
            rdata[2] = i_job_status.cpl_halted;
            rdata[3] = (i_job_status.jobs_active == '0) && !i_axi_busy;
            rdata[16+:SLOT_W+1] = i_job_status.jobs_active;
            read_only = 1'b1;
          end
          A_IRQ_STATUS: rdata = 32'(irq_status_r);
          A_IRQ_ENABLE: rdata = 32'(irq_enable_r);
          A_ABORT_TAG, A_ABORT_CHAN, A_FLUSH, A_CHAN_RESET: rdata = '0;
          A_TIMEOUT_PRESCALE: rdata = 32'(prescale_r);
          A_TIMEOUT_HOST: rdata = 32'(timeout_host_r);
          A_TIMEOUT_GC: rdata = 32'(timeout_gc_r);
          A_GC_GUARD: rdata = 32'(gc_guard_r);
          A_CHAN_CREDITS: begin
            rdata = 32'(credits_r);
            field_bad = (wdata_r[5:0] == '0);
          end
          default: hit = 1'b0;
        endcase
      end else if (ring_valid) begin
        hit = 1'b1;
        unique case (ring_reg)
          R_BASE_LO: begin
            rdata = ring_base_r[ring][31:0];
            field_bad = ctrl_r[ring];
          end
          R_BASE_HI: begin
            rdata = ring_base_r[ring][63:32];
            field_bad = ctrl_r[ring];
          end
          R_SIZE: begin
            rdata = 32'(ring_size_r[ring]);
            field_bad = ctrl_r[ring] || (wdata_r[3:0] < 4'(RING_LOG2_MIN))
                || (wdata_r[3:0] > 4'(RING_LOG2_MAX))
                || ((ring_index_r[ring] >> wdata_r[3:0]) != '0)
                || ((ring_status_index[ring] >> wdata_r[3:0]) != '0);
          end
          R_PRODUCER: begin
            // host and gc tail, completion head
            rdata = 32'(ring_index_r[ring]);
            field_bad = ((13'(wdata_r[IDX_W-1:0]) >> ring_size_r[ring]) != '0);
          end
          R_CONSUMER: begin
            rdata = 32'(ring_status_index[ring]);
            read_only = 1'b1;
          end
          default: hit = 1'b0;
        endcase
      end else if (page == 8'h02) begin
        hit = 1'b1;
        unique case (addr_r)
          A_T1_CTRL: begin
            rdata = 32'(t1_ctrl_r);
            field_bad = (wdata_r[2:0] == 3'd0) || (wdata_r[2:0] > 3'd4);
          end
          A_T1_ITER_CAP: begin
            rdata = 32'(t1_iter_cap_r);
            field_bad = (wdata_r[7:0] == 8'd0);
          end
          A_T1_SEED: rdata = t1_seed_r;
          A_T2_CTRL: begin
            rdata = 32'(t2_ctrl_r);
            field_bad = (wdata_r[9:8] == 2'd0);
          end
          A_ERASED_THRESHOLD: rdata = 32'(erased_r);
          A_SKIP_THRESHOLD: begin
            rdata = {11'h000, t2_wait_r, skip_r};
            field_bad = (wdata_r[20:16] == 5'd0) || (32'(wdata_r[20:16]) > HARD_SLOTS);
          end
          A_LADDER: begin
            rdata = 32'(ladder_r);
            field_bad = (wdata_r[5:4] == 2'd0) || (wdata_r[5:4] == 2'd3)
                || (wdata_r[11:8] == 4'd0) || (32'(wdata_r[11:8]) > RECOVERY_SLOTS)
                || (wdata_r[15:12] == 4'd0) || (32'(wdata_r[15:12]) > RECOVERY_SLOTS);
          end
          A_HARD_SHARE: begin
            rdata = 32'(hard_share_r);
            field_bad = (wdata_r[4:0] == 5'd0) || (32'(wdata_r[4:0]) > HARD_SLOTS);
          end
          A_TRACKER: rdata = 32'(tracker_r);
          A_TRACKER_STEP0: rdata = tracker_step_r[0];
          A_TRACKER_STEP1: rdata = tracker_step_r[1];
          A_TRACKER_STEP2: rdata = tracker_step_r[2];
          default: hit = 1'b0;
        endcase
      end else if ((page == PAGE_LLR) && die_chan_valid) begin
        hit   = 1'b1;
        rdata = llr_r[die_chan][die];
      end else if ((page == PAGE_RETRY) && (addr_r[7:6] == 2'b00)) begin
        hit   = 1'b1;
        rdata = 32'(retry_r[retry_index]);
      end else if ((page == PAGE_RL_OFFSET) && die_chan_valid) begin
        hit   = 1'b1;
        rdata = 32'(i_rl_offset[die_chan][die]);
      end
    end
  end

  assign error = !hit || (write_r && (read_only || field_bad || !strb_full_r));

  always_comb begin
    prdata_nxt  = '0;
    pslverr_nxt = 1'b0;
    if (access) begin
      prdata_nxt  = (write_r || error) ? '0 : rdata;
      pslverr_nxt = error;
    end
  end

  // register writes
  always_comb begin
    ctrl_nxt = ctrl_r;
    irq_enable_nxt = irq_enable_r;
    prescale_nxt = prescale_r;
    timeout_host_nxt = timeout_host_r;
    timeout_gc_nxt = timeout_gc_r;
    gc_guard_nxt = gc_guard_r;
    credits_nxt = credits_r;
    t1_ctrl_nxt = t1_ctrl_r;
    t1_iter_cap_nxt = t1_iter_cap_r;
    t1_seed_nxt = t1_seed_r;
    t2_ctrl_nxt = t2_ctrl_r;
    erased_nxt = erased_r;
    skip_nxt = skip_r;
    t2_wait_nxt = t2_wait_r;
    ladder_nxt = ladder_r;
    hard_share_nxt = hard_share_r;
    tracker_nxt = tracker_r;
    tracker_step_nxt = tracker_step_r;
    ring_base_nxt = ring_base_r;
    ring_size_nxt = ring_size_r;
    ring_index_nxt = ring_index_r;
    llr_nxt = llr_r;
    retry_nxt = retry_r;
    rl_write_nxt = 1'b0;
    abort_nxt = abort_r;
    abort_nxt.abort_tag = 1'b0;
    abort_nxt.abort_chan = 1'b0;
    abort_nxt.flush = 1'b0;
    chan_reset_nxt = '0;

    if (wr) begin
      if (page == 8'h00) begin
        unique case (addr_r)
          A_CTRL: ctrl_nxt = wdata_r[NUM_RINGS-1:0];
          A_IRQ_ENABLE: irq_enable_nxt = wdata_r[IRQ_W-1:0];
          A_ABORT_TAG: begin
            abort_nxt.abort_tag = 1'b1;
            abort_nxt.tag = wdata_r[15:0];
          end
          A_ABORT_CHAN: begin
            abort_nxt.abort_chan = 1'b1;
            abort_nxt.chan_mask  = wdata_r[NUM_CHANNELS-1:0];
          end
          A_FLUSH: abort_nxt.flush = wdata_r[0];
          A_CHAN_RESET: chan_reset_nxt = wdata_r[NUM_CHANNELS-1:0];
          A_TIMEOUT_PRESCALE: prescale_nxt = wdata_r[15:0];
          A_TIMEOUT_HOST: timeout_host_nxt = wdata_r[15:0];
          A_TIMEOUT_GC: timeout_gc_nxt = wdata_r[15:0];
          A_GC_GUARD: gc_guard_nxt = wdata_r[7:0];
          A_CHAN_CREDITS: credits_nxt = wdata_r[5:0];
          default: ;
        endcase
      end else if (page == PAGE_RINGS) begin
        unique case (ring_reg)
          R_BASE_LO: begin
            // submission entries are 64-byte aligned, completions 16-byte aligned
            if (ring == 2'(RING_CPL)) begin
              ring_base_nxt[ring][31:0] = {wdata_r[31:4], 4'h0};
            end else begin
              ring_base_nxt[ring][31:0] = {wdata_r[31:6], 6'h00};
            end
          end
          R_BASE_HI: ring_base_nxt[ring][63:32] = wdata_r;
          R_SIZE: ring_size_nxt[ring] = wdata_r[3:0];
          R_PRODUCER: ring_index_nxt[ring] = wdata_r[IDX_W-1:0];
          default: ;
        endcase
      end else if (page == 8'h02) begin
        unique case (addr_r)
          A_T1_CTRL: t1_ctrl_nxt = wdata_r[10:0] & T1_CTRL_MASK;
          A_T1_ITER_CAP: t1_iter_cap_nxt = wdata_r[7:0];
          A_T1_SEED: t1_seed_nxt = wdata_r;
          A_T2_CTRL: t2_ctrl_nxt = wdata_r[15:0] & T2_CTRL_MASK;
          A_ERASED_THRESHOLD: erased_nxt = wdata_r[15:0];
          A_SKIP_THRESHOLD: begin
            skip_nxt = wdata_r[15:0];
            t2_wait_nxt = wdata_r[20:16];
          end
          A_LADDER: ladder_nxt = wdata_r[15:0] & LADDER_MASK;
          A_HARD_SHARE: hard_share_nxt = FB_HARD_COUNT_W'(wdata_r[4:0]);
          A_TRACKER: tracker_nxt = wdata_r[TRACKER_W-1:0];
          A_TRACKER_STEP0: tracker_step_nxt[0] = wdata_r;
          A_TRACKER_STEP1: tracker_step_nxt[1] = wdata_r;
          A_TRACKER_STEP2: tracker_step_nxt[2] = wdata_r;
          default: ;
        endcase
      end else if (page == PAGE_LLR) begin
        llr_nxt[die_chan][die] = wdata_r;
      end else if (page == PAGE_RETRY) begin
        retry_nxt[retry_index] = wdata_r[7:0];
      end else if (page == PAGE_RL_OFFSET) begin
        rl_write_nxt = 1'b1;
      end
    end
  end

  // interrupt status, an event wins over a clear in the same cycle
  always_comb begin
    irq_status_nxt = irq_status_r;
    if (wr && (addr_r == A_IRQ_STATUS)) begin
      irq_status_nxt = irq_status_r & ~wdata_r[IRQ_W-1:0];
    end
    irq_status_nxt = irq_status_nxt | i_irq_events;
  end

  assign o_irq = ((irq_status_r & irq_enable_r) != '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      addr_r <= '0;
      wdata_r <= '0;
      write_r <= 1'b0;
      strb_full_r <= 1'b0;
      log_sel_r <= 1'b0;
      prdata_r <= '0;
      pslverr_r <= 1'b0;
      ctrl_r <= '0;
      irq_status_r <= '0;
      irq_enable_r <= '0;
      prescale_r <= PRESCALE_RESET;
      timeout_host_r <= '0;
      timeout_gc_r <= '0;
      gc_guard_r <= GC_GUARD_RESET;
      credits_r <= CREDITS_RESET;
      t1_ctrl_r <= T1_CTRL_RESET;
      t1_iter_cap_r <= T1_ITER_CAP_RESET;
      t1_seed_r <= T1_SEED_RESET;
      t2_ctrl_r <= T2_CTRL_RESET;
      erased_r <= '0;
      skip_r <= '0;
      t2_wait_r <= T2_WAIT_RESET;
      ladder_r <= LADDER_RESET;
      hard_share_r <= HARD_SHARE_RESET;
      tracker_r <= TRACKER_RESET;
      tracker_step_r <= TRACKER_STEP_RESET;
      for (int r = 0; r < NUM_RINGS; r++) begin
        ring_base_r[r]  <= '0;
        ring_size_r[r]  <= RING_SIZE_RESET;
        ring_index_r[r] <= '0;
      end
      rl_write_r <= 1'b0;
      abort_r <= '0;
      chan_reset_r <= '0;
    end else begin
      state_r <= state_nxt;
      addr_r <= addr_nxt;
      wdata_r <= wdata_nxt;
      write_r <= write_nxt;
      strb_full_r <= strb_full_nxt;
      log_sel_r <= log_sel_nxt;
      prdata_r <= prdata_nxt;
      pslverr_r <= pslverr_nxt;
      ctrl_r <= ctrl_nxt;
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      prescale_r <= prescale_nxt;
      timeout_host_r <= timeout_host_nxt;
      timeout_gc_r <= timeout_gc_nxt;
      gc_guard_r <= gc_guard_nxt;
      credits_r <= credits_nxt;
      t1_ctrl_r <= t1_ctrl_nxt;
      t1_iter_cap_r <= t1_iter_cap_nxt;
      t1_seed_r <= t1_seed_nxt;
      t2_ctrl_r <= t2_ctrl_nxt;
      erased_r <= erased_nxt;
      skip_r <= skip_nxt;
      t2_wait_r <= t2_wait_nxt;
      ladder_r <= ladder_nxt;
      hard_share_r <= hard_share_nxt;
      tracker_r <= tracker_nxt;
      tracker_step_r <= tracker_step_nxt;
      ring_base_r <= ring_base_nxt;
      ring_size_r <= ring_size_nxt;
      ring_index_r <= ring_index_nxt;
      rl_write_r <= rl_write_nxt;
      abort_r <= abort_nxt;
      chan_reset_r <= chan_reset_nxt;
    end
  end

  // llr and retry tables are not reset
  always_ff @(posedge i_clk) begin
    llr_r   <= llr_nxt;
    retry_r <= retry_nxt;
  end

  // offsets live in the tracker, which takes every write
  always_ff @(posedge i_clk) begin
    rl_channel_r <= die_chan;
    rl_die_r <= die;
    rl_value_r <= wdata_r[7:0];
  end

  // outputs
  always_comb begin
    o_job_cfg = '0;
    o_job_cfg.host.base = ring_base_r[RING_HOST];
    o_job_cfg.host.size_log2 = ring_size_r[RING_HOST];
    o_job_cfg.host.tail = RING_IDX_W'(ring_index_r[RING_HOST]);
    o_job_cfg.host.enable = ctrl_r[RING_HOST];
    o_job_cfg.gc.base = ring_base_r[RING_GC];
    o_job_cfg.gc.size_log2 = ring_size_r[RING_GC];
    o_job_cfg.gc.tail = RING_IDX_W'(ring_index_r[RING_GC]);
    o_job_cfg.gc.enable = ctrl_r[RING_GC];
    o_job_cfg.cpl.base = ring_base_r[RING_CPL];
    o_job_cfg.cpl.size_log2 = ring_size_r[RING_CPL];
    o_job_cfg.cpl.head = RING_IDX_W'(ring_index_r[RING_CPL]);
    o_job_cfg.cpl.enable = ctrl_r[RING_CPL];
    o_job_cfg.gc_guard = gc_guard_r;
    o_job_cfg.timeout_prescale = prescale_r;
    o_job_cfg.timeout_host = timeout_host_r;
    o_job_cfg.timeout_gc = timeout_gc_r;
  end

  assign o_abort = abort_r;
  assign o_chan_reset = chan_reset_r;
  assign o_chan_credits = credits_r;
  assign o_t1_k = t1_ctrl_r[2:0];
  assign o_t1_beta = t1_ctrl_r[5:4];
  assign o_t1_alpha = t1_ctrl_r[10:8];
  assign o_t1_iter_cap = t1_iter_cap_r;
  assign o_t1_seed = t1_seed_r;
  assign o_t2_ctrl = t2_ctrl_r;
  assign o_erased_threshold = erased_r;
  assign o_skip_threshold = skip_r;
  assign o_t2_wait_limit = t2_wait_r;
  assign o_ladder = ladder_r;
  assign o_hard_share = hard_share_r;
  assign o_tracker = {tracker_step_r[2], tracker_step_r[1], tracker_step_r[0], tracker_r};
  assign o_llr_table = llr_r;
  assign o_retry_table = retry_r;
  assign o_rl_write_valid = rl_write_r;
  assign o_rl_write_channel = rl_channel_r;
  assign o_rl_write_die = rl_die_r;
  assign o_rl_write_offset = rl_value_r;

  a_pready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);

  a_pready_in_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |-> i_psel && i_penable);

  a_ct_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_ct_valid) |=> i_ct_ready);

  a_ct_ready_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ct_ready |-> o_ct_valid);

  a_log_answer :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(o_log_valid) |=> i_log_ready);

  a_log_ready_with_valid :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_log_ready |-> o_log_valid);

  a_t2_wait_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (t2_wait_r != '0) && (32'(t2_wait_r) <= HARD_SLOTS));

  a_hard_share_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (hard_share_r != '0) && (32'(hard_share_r) <= HARD_SLOTS));

  // BUILD reports the slot counts as log2
  if ((1 << $clog2(HARD_SLOTS)) != HARD_SLOTS || (1 << $clog2(RECOVERY_SLOTS)) != RECOVERY_SLOTS)
  begin : g_slot_count_check
    $error("HARD_SLOTS and RECOVERY_SLOTS must be powers of two");
  end

  for (genvar r = 0; r < NUM_RINGS; r++) begin : g_ring_checks
    a_index_in_ring :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (ring_index_r[r] >> ring_size_r[r]) == '0);
  end

endmodule
