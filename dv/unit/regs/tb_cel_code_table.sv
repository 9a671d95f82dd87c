module tb_cel_code_table;
  import cel_pkg::*;

`ifdef CEL_SMALL
  localparam string TEST_NAME = "unit-code-table-small";
`else
  localparam string TEST_NAME = "unit-code-table-large";
`endif

  localparam int NUM_READERS = 3;
  localparam int ENTRY_SLOTS = 704;

  typedef struct packed {
    logic [3:0] row;
    logic [7:0] col;
    logic [7:0] shift;
  } entry_t;

  typedef struct {
    int     mb;
    int     nb;
    int     count;
    entry_t list[$];
  } code_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [15:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  logic ct_valid;
  logic ct_write;
  logic [15:0] ct_addr;
  logic [31:0] ct_wdata;
  logic ct_ready;
  logic [31:0] ct_rdata;
  logic ct_err;

  cel_job_cfg_t job_cfg;
  cel_abort_cmd_t abort;
  logic [NUM_CHANNELS-1:0] chan_reset;
  logic [5:0] chan_credits;
  logic [2:0] t1_k;
  logic [1:0] t1_beta;
  logic [2:0] t1_alpha;
  logic [7:0] t1_iter_cap;
  logic [31:0] t1_seed;
  logic [15:0] t2_ctrl;
  logic [15:0] erased_threshold;
  logic [15:0] skip_threshold;
  logic [4:0] t2_wait_limit;
  logic [15:0] ladder;
  logic [FB_HARD_COUNT_W-1:0] hard_share;
  cel_trk_pkg::cel_trk_cfg_t tracker;
  logic [31:0] llr_table[NUM_CHANNELS][8];
  logic [7:0] retry_table[16];
  logic [7:0] rl_offset[NUM_CHANNELS][8];
  logic rl_write_valid;
  logic [CHAN_W-1:0] rl_write_channel;
  logic [DIE_W-1:0] rl_write_die;
  logic [7:0] rl_write_offset;
  logic log_valid;
  logic log_write;
  logic [15:0] log_addr;
  logic [31:0] log_wdata;
  logic irq;

  logic bcast_valid;
  cel_bcast_t bcast;
  logic [NUM_READERS-1:0] bcast_ack = '0;
  logic [NUM_CODES-1:0] code_enabled;
  cel_code_dims_t code_dims[NUM_CODES];
  logic inuse_inc = 1'b0;
  logic [CODE_W-1:0] inuse_inc_code = '0;
  logic inuse_dec = 1'b0;
  logic [CODE_W-1:0] inuse_dec_code = '0;
  logic refused;

  int errors = 0;
  int checks = 0;
  string cases_dir;

  always #5 clk = ~clk;

  assign rl_offset = '{default: '{default: 8'h00}};

  cel_regs u_regs (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_psel            (psel),
      .i_penable         (penable),
      .i_pwrite          (pwrite),
      .i_paddr           (paddr),
      .i_pwdata          (pwdata),
      .i_pstrb           (pstrb),
      .i_pprot           (3'b000),
      .o_pready          (pready),
      .o_prdata          (prdata),
      .o_pslverr         (pslverr),
      .o_ct_valid        (ct_valid),
      .o_ct_write        (ct_write),
      .o_ct_addr         (ct_addr),
      .o_ct_wdata        (ct_wdata),
      .i_ct_ready        (ct_ready),
      .i_ct_rdata        (ct_rdata),
      .i_ct_err          (ct_err),
      .o_log_valid       (log_valid),
      .o_log_write       (log_write),
      .o_log_addr        (log_addr),
      .o_log_wdata       (log_wdata),
      .i_log_ready       (log_valid),
      .i_log_rdata       ('0),
      .i_log_err         (1'b0),
      .o_job_cfg         (job_cfg),
      .i_job_status      ('0),
      .i_axi_busy        (1'b0),
      .o_abort           (abort),
      .o_chan_reset      (chan_reset),
      .o_chan_credits    (chan_credits),
      .o_t1_k            (t1_k),
      .o_t1_beta         (t1_beta),
      .o_t1_alpha        (t1_alpha),
      .o_t1_iter_cap     (t1_iter_cap),
      .o_t1_seed         (t1_seed),
      .o_t2_ctrl         (t2_ctrl),
      .o_erased_threshold(erased_threshold),
      .o_skip_threshold  (skip_threshold),
      .o_t2_wait_limit   (t2_wait_limit),
      .o_ladder          (ladder),
      .o_hard_share      (hard_share),
      .o_tracker         (tracker),
      .o_llr_table       (llr_table),
      .o_retry_table     (retry_table),
      .i_rl_offset       (rl_offset),
      .o_rl_write_valid  (rl_write_valid),
      .o_rl_write_channel(rl_write_channel),
      .o_rl_write_die    (rl_write_die),
      .o_rl_write_offset (rl_write_offset),
      .i_irq_events      ({5'b00000, refused, 4'b0000}),
      .o_irq             (irq)
  );

  cel_code_table #(
      .NUM_READERS(NUM_READERS)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_ct_valid      (ct_valid),
      .i_ct_write      (ct_write),
      .i_ct_addr       (ct_addr),
      .i_ct_wdata      (ct_wdata),
      .o_ct_ready      (ct_ready),
      .o_ct_rdata      (ct_rdata),
      .o_ct_err        (ct_err),
      .o_bcast_valid   (bcast_valid),
      .o_bcast         (bcast),
      .i_bcast_ack     (bcast_ack),
      .o_code_enabled  (code_enabled),
      .o_code_dims     (code_dims),
      .i_inuse_inc     (inuse_inc),
      .i_inuse_inc_code(inuse_inc_code),
      .i_inuse_dec     (inuse_dec),
      .i_inuse_dec_code(inuse_dec_code),
      .o_refused       (refused)
  );

  task automatic check(input bit cond, input string what);
    checks++;
    if (!cond) begin
      errors++;
      $display("ERROR %0t: %s", $time, what);
    end
  endtask

  // firmware view: what was written and accepted
  int shadow_dims[NUM_CODES][3];
  entry_t shadow[NUM_CODES][ENTRY_SLOTS];
  bit shadow_written[NUM_CODES][ENTRY_SLOTS];
  int expect_version[NUM_CODES];
  int expect_inuse[NUM_CODES];
  bit expect_shortcut[NUM_CODES];
  bit tb_disabled[NUM_CODES];

  // apb master
  task automatic apb(input bit write, input logic [15:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata, output logic err);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    penable = 1'b1;
    check(!pready, $sformatf("no wait state, addr %h", addr));
    @(negedge clk);
    check(pready, $sformatf("pready missing in the second access cycle, addr %h", addr));
    rdata = prdata;
    err   = pslverr;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic wr(input logic [15:0] addr, input logic [31:0] data, input bit expect_err);
    logic [31:0] rdata;
    logic err;
    apb(1'b1, addr, data, rdata, err);
    check(err == expect_err, $sformatf(
          "write %h = %h: pslverr %0b, expected %0b", addr, data, err, expect_err));
  endtask

  task automatic rd(input logic [15:0] addr, output logic [31:0] data, input bit expect_err);
    logic err;
    apb(1'b0, addr, '0, data, err);
    check(err == expect_err, $sformatf("read %h: pslverr %0b, expected %0b", addr, err, expect_err
          ));
  endtask

  function automatic logic [15:0] dims_addr(input int code);
    return 16'h1000 + 16'(32 * code);
  endfunction

  function automatic logic [15:0] ctrl_addr(input int code);
    return 16'h1004 + 16'(32 * code);
  endfunction

  function automatic logic [15:0] entry_addr(input int code, input int index);
    return 16'h8000 + 16'(32'h1000 * code) + 16'(4 * index);
  endfunction

  function automatic logic [31:0] dims_word(input int mb, input int nb, input int count);
    return (32'(mb) & 32'h1F) | ((32'(nb) & 32'hFF) << 8) | ((32'(count) & 32'h3FF) << 16);
  endfunction

  // code files and random codes
  function automatic code_t read_code(input string name);
    code_t code;
    int fd;
    string line;
    int row;
    int col;
    int shift;
    bit header = 1'b0;
    fd = $fopen({cases_dir, "/code_", name, ".txt"}, "r");
    if (fd == 0) begin
      $display("FAIL: %s: cannot open %s/code_%s.txt", TEST_NAME, cases_dir, name);
      $fatal(1);
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() == 0 || line[0] == "#") begin
        continue;
      end
      if (!header) begin
        void'($sscanf(line, "%d %d %d", code.mb, code.nb, code.count));
        header = 1'b1;
      end else if ($sscanf(line, "%d %d %d", row, col, shift) == 3) begin
        code.list.push_back('{row: 4'(row), col: 8'(col), shift: 8'(shift)});
      end
    end
    $fclose(fd);
    if (!header || code.list.size() != code.count) begin
      $display("FAIL: %s: malformed code file %s", TEST_NAME, name);
      $fatal(1);
    end
    return code;
  endfunction

  // a random code with the dual-diagonal parity part
  function automatic code_t random_code(input int mb, input int kb);
    code_t code;
    int rows[$];
    int r_mid = $urandom_range(1, mb - 2);
    int a = $urandom_range(0, 255);
    code.mb = mb;
    code.nb = kb + mb;
    for (int col = 0; col < kb; col++) begin
      int weight = $urandom_range(3, 5);
      rows.delete();
      for (int r = 0; r < mb; r++) begin
        rows.push_back(r);
      end
      rows.shuffle();
      rows = rows[0:weight-1];
      rows.sort();
      foreach (rows[i]) begin
        code.list.push_back('{row: 4'(rows[i]), col: 8'(col), shift: 8'($urandom_range(0, 255))
                            });
      end
    end
    code.list.push_back('{row: 4'(0), col: 8'(kb), shift: 8'(a)});
    code.list.push_back('{row: 4'(r_mid), col: 8'(kb), shift: 8'(0)});
    code.list.push_back('{row: 4'(mb - 1), col: 8'(kb), shift: 8'(a)});
    for (int t = 1; t < mb; t++) begin
      code.list.push_back('{row: 4'(t - 1), col: 8'(kb + t), shift: 8'(0)});
      code.list.push_back('{row: 4'(t), col: 8'(kb + t), shift: 8'(0)});
    end
    code.count = code.list.size();
    return code;
  endfunction

  // refusal reason of a code, first failure in entry order
  function automatic int column_reason(input int col, input int weight, input int kb);
    if (col < kb) begin
      return (weight < 3) ? 6 : 0;
    end
    if (col == kb) begin
      return (weight != 3) ? 5 : 0;
    end
    return (weight != 2) ? 5 : 0;
  endfunction

  function automatic int ref_reason(input code_t code);
    int kb;
    int prev_col = -1;
    int prev_row = -1;
    int weight = 0;
    int a = 0;
    int reason;
    if (code.mb < 8 || code.mb > 16) return 1;
    if (code.nb > 160 || code.nb <= code.mb) return 2;
    if (code.count > 704) return 3;
    kb = code.nb - code.mb;
    for (int i = 0; i < code.count; i++) begin
      int row = int'(code.list[i].row);
      int col = int'(code.list[i].col);
      int shift = int'(code.list[i].shift) % Z;
      if (row >= code.mb || col >= code.nb) return 4;
      if (prev_col >= 0 && (col < prev_col || (col == prev_col && row <= prev_row))) return 4;
      if (col != prev_col) begin
        if (prev_col >= 0) begin
          reason = column_reason(prev_col, weight, kb);
          if (reason != 0) return reason;
        end
        if (col > prev_col + 1) return (prev_col + 1 < kb) ? 6 : 5;
        weight = 0;
      end
      if (col < kb) begin
        if (weight == 5) return 6;
      end else if (col == kb) begin
        case (weight)
          0: begin
            if (row != 0) return 5;
            a = shift;
          end
          1: if (row == code.mb - 1 || shift != 0) return 5;
          2: if (row != code.mb - 1 || shift != a) return 5;
          default: return 5;
        endcase
      end else begin
        case (weight)
          0: if (row != col - kb - 1 || shift != 0) return 5;
          1: if (row != col - kb || shift != 0) return 5;
          default: return 5;
        endcase
      end
      weight++;
      prev_col = col;
      prev_row = row;
    end
    if (prev_col >= 0) begin
      reason = column_reason(prev_col, weight, kb);
      if (reason != 0) return reason;
    end
    if (prev_col + 1 < code.nb) return (prev_col + 1 < kb) ? 6 : 5;
    return 0;
  endfunction

  // write dimensions and the entries that differ from what the table holds
  task automatic write_code(input int c, input code_t code);
    wr(dims_addr(c), dims_word(code.mb, code.nb, code.count), 1'b0);
    shadow_dims[c] = '{code.mb & 32'h1F, code.nb & 32'hFF, code.count & 32'h3FF};
    for (int e = 0; e < code.list.size() && e < ENTRY_SLOTS; e++) begin
      if (!shadow_written[c][e] || shadow[c][e] != code.list[e]) begin
        wr(entry_addr(c, e), 32'(code.list[e]) | 32'hFFF0_0000, 1'b0);
        shadow[c][e] = code.list[e];
        shadow_written[c][e] = 1'b1;
      end
    end
  endtask

  task automatic read_ctrl(input int c, output logic [31:0] value);
    rd(ctrl_addr(c), value, 1'b0);
  endtask

  task automatic wait_loaded(input int c, output logic [31:0] value);
    int polls = 0;
    do begin
      read_ctrl(c, value);
      polls++;
    end while (value[1] && polls < 2000);
    check(!value[1], $sformatf("code %0d still loading", c));
  endtask

  // reader models and broadcast monitor
  entry_t rx[NUM_READERS][$];
  entry_t copy[NUM_READERS][NUM_CODES][$];
  bit copy_valid[NUM_READERS][NUM_CODES];
  int copy_dims[NUM_READERS][NUM_CODES][3];
  int rx_dims[NUM_READERS][3];
  int ack_timer[NUM_READERS] = '{-1, -1, -1};
  int ack_max[NUM_READERS] = '{1, 5, 40};

  // broadcast monitor
  bit bc_active = 1'b0;
  int bc_code = 0;
  int bc_index = 0;
  int bc_col_weight = 0;
  int bc_prev_col = -1;
  bit bc_committed = 1'b0;
  logic [NUM_READERS-1:0] bc_acked = '0;
  int last_ack_cycle = 0;
  bit all_acked[NUM_CODES];
  int headers = 0;
  int commits = 0;
  int cancels = 0;
  int refused_pulses = 0;
  int cycle = 0;
  logic [NUM_CODES-1:0] enabled_seen = '0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      bc_active <= 1'b0;
      bcast_ack <= '0;
      for (int r = 0; r < NUM_READERS; r++) begin
        ack_timer[r] <= -1;
      end
      enabled_seen <= '0;
      bc_committed <= 1'b0;
    end else begin
      if (refused) begin
        refused_pulses <= refused_pulses + 1;
      end

      // readers
      for (int r = 0; r < NUM_READERS; r++) begin
        bcast_ack[r] <= 1'b0;
        if (ack_timer[r] == 0) begin
          bcast_ack[r] <= 1'b1;
        end
        if (ack_timer[r] >= 0) begin
          ack_timer[r] <= ack_timer[r] - 1;
        end
        if (bcast_valid) begin
          unique case (bcast.kind)
            BC_HEADER: begin
              rx[r].delete();
              rx_dims[r] = '{int'(bcast.mb), int'(bcast.nb), int'(bcast.count)};
            end
            BC_ENTRY: rx[r].push_back('{row: bcast.row, col: bcast.col, shift: bcast.shift});
            BC_COMMIT: begin
              copy[r][bcast.code] = rx[r];
              copy_dims[r][bcast.code] = rx_dims[r];
              copy_valid[r][bcast.code] = 1'b1;
              ack_timer[r] <= $urandom_range(0, ack_max[r] - 1);
            end
            BC_CANCEL: begin
              copy_valid[r][bcast.code] = 1'b0;
            end
            default:  ;
          endcase
        end
      end

      // acks
      if (bcast_ack != '0) begin
        check(bc_committed, "ack without a commit");
        check((bcast_ack & bc_acked) == '0, "second ack of one commit");
        bc_acked = bc_acked | bcast_ack;
        last_ack_cycle <= cycle;
        if (bc_acked == '1) begin
          all_acked[bc_code] = 1'b1;
          bc_active <= 1'b0;
          bc_committed <= 1'b0;
        end
      end

      // beats
      if (bcast_valid) begin
        unique case (bcast.kind)
          BC_HEADER: begin
            headers <= headers + 1;
            check(!bc_active, "header while another broadcast is in progress");
            bc_active <= 1'b1;
            bc_code = int'(bcast.code);
            bc_index = 0;
            bc_prev_col = -1;
            bc_col_weight = 0;
            bc_acked = '0;
            all_acked[bc_code] = 1'b0;
            check(!code_enabled[bc_code], "header of an enabled code");
            check(
                int'(bcast.mb) == shadow_dims[bc_code][0] && int'(bcast.nb) == shadow_dims[bc_code][1]
                  && int'(bcast.count) == shadow_dims[bc_code][2],
                "header dims");
          end
          BC_ENTRY: begin
            check(bc_active && int'(bcast.code) == bc_code, "entry outside a broadcast");
            check(
                int'(bcast.row) < shadow_dims[bc_code][0] && int'(bcast.col) < shadow_dims[bc_code][1],
                "entry out of range reached the readers");
            if (int'(bcast.col) == bc_prev_col) begin
              bc_col_weight++;
            end else begin
              bc_col_weight = 1;
            end
            check(bc_col_weight <= COL_WEIGHT_MAX, "column weight above the reader limit");
            bc_prev_col = int'(bcast.col);
            check(
                bc_index < ENTRY_SLOTS && {bcast.row, bcast.col, bcast.shift}
                  == shadow[bc_code][bc_index],
                $sformatf("entry %0d of code %0d", bc_index, bc_code));
            bc_index++;
          end
          BC_COMMIT: begin
            commits <= commits + 1;
            check(bc_active && int'(bcast.code) == bc_code, "commit outside a broadcast");
            check(bc_index == shadow_dims[bc_code][2], $sformatf(
                  "commit after %0d entries of %0d", bc_index, shadow_dims[bc_code][2]));
            bc_committed <= 1'b1;
          end
          BC_CANCEL: begin
            cancels <= cancels + 1;
            check(bc_active && int'(bcast.code) == bc_code, "cancel outside a broadcast");
            bc_active <= 1'b0;
          end
          default: ;
        endcase
      end

      // a code becomes enabled the cycle after the last ack, or at once when re-enabled in use
      enabled_seen <= code_enabled;
      for (int c = 0; c < NUM_CODES; c++) begin
        if (code_enabled[c] && !enabled_seen[c]) begin
          if (expect_shortcut[c]) begin
            expect_shortcut[c] = 1'b0;
          end else begin
            check(all_acked[c], $sformatf("code %0d enabled before every reader acked", c));
            check(cycle == last_ack_cycle + 1, $sformatf(
                  "code %0d enabled %0d cycles after the last ack", c, cycle - last_ack_cycle));
            for (int r = 0; r < NUM_READERS; r++) begin
              check(copy_valid[r][c] && copy[r][c].size() == shadow_dims[c][2], $sformatf(
                    "reader %0d copy of code %0d", r, c));
            end
          end
        end
        if (!code_enabled[c] && enabled_seen[c]) begin
          check(tb_disabled[c], $sformatf("code %0d disabled without a write", c));
        end
      end
    end
  end

  // reader copies against what firmware wrote
  task automatic check_copies(input int c);
    for (int r = 0; r < NUM_READERS; r++) begin
      check(copy_valid[r][c], $sformatf("reader %0d has no copy of code %0d", r, c));
      check(copy[r][c].size() == shadow_dims[c][2], $sformatf(
            "reader %0d copy size of code %0d", r, c));
      for (int e = 0; e < copy[r][c].size(); e++) begin
        if (copy[r][c][e] != shadow[c][e]) begin
          check(1'b0, $sformatf("reader %0d code %0d entry %0d", r, c, e));
          break;
        end
      end
    end
  endtask

  task automatic check_ctrl(input int c, input bit enabled, input bit refused_bit,
                            input int reason);
    logic [31:0] value;
    read_ctrl(c, value);
    check(
        value[0] == enabled && value[1] == 1'b0 && value[2] == refused_bit
              && int'(value[7:4]) == reason && int'(value[15:8]) == (expect_version[c] % 256)
              && int'(value[24:16]) == expect_inuse[c] && value[31:25] == '0 && value[3] == 1'b0,
        $sformatf(
        "code %0d ctrl %h: expected enabled %0b refused %0b reason %0d version %0d in use %0d",
        c,
        value,
        enabled,
        refused_bit,
        reason,
        expect_version[c],
        expect_inuse[c]
        ));
    check(code_enabled[c] == enabled, $sformatf("o_code_enabled[%0d]", c));
  endtask

  // enable and wait for the result
  task automatic enable(input int c, input int reason);
    logic [31:0] value;
    int pulses = refused_pulses;
    tb_disabled[c] = 1'b0;
    wr(ctrl_addr(c), 32'h1, 1'b0);
    wait_loaded(c, value);
    if (reason == 0) begin
      expect_version[c]++;
      check_ctrl(c, 1'b1, 1'b0, 0);
      check_copies(c);
      check(
          code_dims[c].mb == MB_W'(shadow_dims[c][0]) && code_dims[c].nb == COL_W'(shadow_dims[c][1])
                && code_dims[c].count == CIRC_W'(shadow_dims[c][2]),
          "o_code_dims");
    end else begin
      check_ctrl(c, 1'b0, 1'b1, reason);
      check(refused_pulses == pulses + 1, "refusal without one o_refused pulse");
    end
  endtask

  task automatic disable_code(input int c);
    tb_disabled[c] = 1'b1;
    wr(ctrl_addr(c), 32'h0, 1'b0);
  endtask

  task automatic inuse(input int inc_code, input bit inc, input int dec_code, input bit dec);
    @(negedge clk);
    inuse_inc = inc;
    inuse_inc_code = CODE_W'(inc_code);
    inuse_dec = dec;
    inuse_dec_code = CODE_W'(dec_code);
    @(negedge clk);
    inuse_inc = 1'b0;
    inuse_dec = 1'b0;
    if (inc) expect_inuse[inc_code]++;
    if (dec) expect_inuse[dec_code]--;
  endtask

  // test cases
  code_t files[string];

  task automatic test_load_and_enable();
    logic [31:0] value;
    code_t code = files["mb9"];
    write_code(0, code);
    rd(dims_addr(0), value, 1'b0);
    check(value == dims_word(code.mb, code.nb, code.count), "dims read back");
    for (int e = 0; e < code.count; e += 7) begin
      rd(entry_addr(0, e), value, 1'b0);
      check(value == 32'(code.list[e]), $sformatf("entry %0d read back %h", e, value));
    end
    check_ctrl(0, 1'b0, 1'b0, 0);
    enable(0, 0);
    check(headers == 1 && commits == 1, "one broadcast for one enable");

    // a second enable of an enabled code changes nothing
    wr(ctrl_addr(0), 32'h1, 1'b0);
    repeat (20) @(negedge clk);
    check(headers == 1, "broadcast on enabling an enabled code");
    check_ctrl(0, 1'b1, 1'b0, 0);
  endtask

  task automatic test_serial_broadcasts();
    logic [31:0] value;
    int h = headers;
    write_code(1, files["mb16"]);
    write_code(2, files["mb8"]);
    tb_disabled[1] = 1'b0;
    tb_disabled[2] = 1'b0;
    wr(ctrl_addr(2), 32'h1, 1'b0);
    wr(ctrl_addr(1), 32'h1, 1'b0);
    read_ctrl(1, value);
    check(value[1] && !value[0], "queued code shows loading");
    wait_loaded(2, value);
    wait_loaded(1, value);
    expect_version[1]++;
    expect_version[2]++;
    check_ctrl(1, 1'b1, 1'b0, 0);
    check_ctrl(2, 1'b1, 1'b0, 0);
    check_copies(1);
    check_copies(2);
    check(headers == h + 2, "two broadcasts for two enables");
  endtask

  task automatic test_inuse();
    inuse(0, 1, 0, 0);
    inuse(0, 1, 0, 0);
    inuse(1, 1, 0, 0);
    inuse(0, 1, 0, 1);
    inuse(2, 1, 1, 1);
    inuse(0, 1, 0, 0);
    inuse(0, 0, 2, 1);
    check_ctrl(0, 1'b1, 1'b0, 0);
    check_ctrl(1, 1'b1, 1'b0, 0);
    check_ctrl(2, 1'b1, 1'b0, 0);
    check(expect_inuse[0] == 3 && expect_inuse[1] == 0 && expect_inuse[2] == 0, "in-use model");
    for (int i = 0; i < 300; i++) begin
      inuse(2, 1, 0, 0);
    end
    check_ctrl(2, 1'b1, 1'b0, 0);
    for (int i = 0; i < 300; i++) begin
      inuse(0, 0, 2, 1);
    end
    check_ctrl(2, 1'b1, 1'b0, 0);
  endtask

  task automatic test_access_errors();
    logic [31:0] value;
    int h;
    // enabled code
    wr(dims_addr(0), 32'h0, 1'b1);
    wr(entry_addr(0, 5), 32'h0, 1'b1);
    rd(dims_addr(0), value, 1'b0);
    check(value == dims_word(shadow_dims[0][0], shadow_dims[0][1], shadow_dims[0][2]),
          "dims changed by a refused write");
    rd(entry_addr(0, 5), value, 1'b0);
    check(value == 32'(shadow[0][5]), "entry changed by a refused write");

    // disabled but in use
    disable_code(0);
    check_ctrl(0, 1'b0, 1'b0, 0);
    wr(dims_addr(0), 32'h0, 1'b1);
    wr(entry_addr(0, 5), 32'h0, 1'b1);

    // enabled again while in use, without a broadcast
    h = headers;
    expect_shortcut[0] = 1'b1;
    tb_disabled[0] = 1'b0;
    wr(ctrl_addr(0), 32'h1, 1'b0);
    expect_version[0]++;
    check_ctrl(0, 1'b1, 1'b0, 0);
    check(headers == h, "broadcast when enabling a code in use");
    check(!expect_shortcut[0], "o_code_enabled did not rise");

    // range and unmapped
    rd(entry_addr(0, ENTRY_SLOTS), value, 1'b1);
    wr(entry_addr(5, ENTRY_SLOTS), 32'h0, 1'b1);
    rd(entry_addr(7, 1023), value, 1'b1);
    wr(entry_addr(6, 800), 32'h0, 1'b1);
    for (int c = 0; c < NUM_CODES; c++) begin
      for (int offset = 12; offset < 32; offset += 4) begin
        rd(16'h1000 + 16'(32 * c + offset), value, 1'b1);
        wr(16'h1000 + 16'(32 * c + offset), 32'h1, 1'b1);
      end
    end
    // the entry is written first, because a word never written reads with random check bits
    wr(entry_addr(7, ENTRY_SLOTS - 1), 32'h0, 1'b0);
    shadow[7][ENTRY_SLOTS-1] = '0;
    shadow_written[7][ENTRY_SLOTS-1] = 1'b1;
    rd(entry_addr(7, ENTRY_SLOTS - 1), value, 1'b0);
  endtask

  task automatic test_loading_rules();
    logic [31:0] value;
    code_t w5 = files["w5"];
    code_t twin = files["twin"];
    // slow readers keep the code loading for a while
    ack_max = '{1, 5, 400};
    write_code(3, w5);
    write_code(5, files["mb9"]);
    tb_disabled[3] = 1'b0;
    wr(ctrl_addr(3), 32'h1, 1'b0);
    read_ctrl(3, value);
    check(value[1] && !value[0], "loading not shown");
    wr(dims_addr(3), 32'h0, 1'b1);
    wr(entry_addr(3, 0), 32'h0, 1'b1);
    wr(ctrl_addr(3), 32'h1, 1'b1);
    // other codes stay readable and writable while the master copy is being streamed
    for (int e = 0; e < 60; e++) begin
      rd(entry_addr(3, e * 11), value, 1'b0);
      check(value == 32'(w5.list[e*11]), $sformatf("entry read during the broadcast %0d", e));
      wr(entry_addr(5, e), 32'(twin.list[e]), 1'b0);
      shadow[5][e] = twin.list[e];
      rd(entry_addr(0, e), value, 1'b0);
      check(value == 32'(shadow[0][e]), "entry of an enabled code during a broadcast");
    end
    wait_loaded(3, value);
    expect_version[3]++;
    check_ctrl(3, 1'b1, 1'b0, 0);
    check_copies(3);
    ack_max = '{1, 5, 40};

    // code 5 now holds twin entries up to 60 and mb9 entries past it: refused, never committed
    shadow_dims[5] = '{twin.mb, twin.nb, twin.count};
    wr(dims_addr(5), dims_word(twin.mb, twin.nb, twin.count), 1'b0);
    begin
      code_t mixed;
      mixed.mb = twin.mb;
      mixed.nb = twin.nb;
      mixed.count = twin.count;
      for (int e = 0; e < twin.count; e++) begin
        mixed.list.push_back(shadow[5][e]);
      end
      enable(5, ref_reason(mixed));
      check(ref_reason(mixed) != 0, "mixed code expected to be refused");
    end
    write_code(5, twin);
    enable(5, 0);
  endtask

  // a code rewritten and enabled many times while code 0 is enabled and in use
  task automatic test_refusals();
    code_t base = files["mb9"];
    int kb = base.nb - base.mb;
    code_t code;
    int reason;
    int col_start[int];
    int parity_start;
    int weight3 = -1;
    int directed = 0;
    int reasons_seen[7] = '{0, 0, 0, 0, 0, 0, 0};

    for (int e = base.count - 1; e >= 0; e--) begin
      col_start[int'(base.list[e].col)] = e;
    end
    parity_start = col_start[kb];
    for (int c = 5; c < kb; c++) begin
      if (col_start[c+1] - col_start[c] == 3) begin
        weight3 = c;
        break;
      end
    end

    for (int trial = 0; trial < 90; trial++) begin
      int expected;
      code = base;
      if (trial < 20) begin
        // one directed case per reason, expected values worked out by hand
        unique case (trial)
          0: begin
            code.mb  = 7;
            expected = 1;
          end
          1: begin
            code.mb  = 17;
            expected = 1;
          end
          2: begin
            code.nb  = 161;
            expected = 2;
          end
          3: begin
            code.nb  = code.mb;
            expected = 2;
          end
          4: begin
            code.count = 705;
            expected   = 3;
          end
          5: begin
            code.list[10].row = 4'(code.mb);
            expected = 4;
          end
          6: begin
            code.list[code.count-1].col = 8'(code.nb);
            expected = 4;
          end
          7: begin
            // a row repeated in a column
            code.list[1].row = code.list[0].row;
            expected = 4;
          end
          8: begin
            // a lower row after the last row of column 1
            code.list[col_start[2]] = '{
                row: 4'(code.list[col_start[2]-1].row - 1),
                col: 8'd1,
                shift: 8'd0
            };
            expected = 4;
          end
          9: begin
            // staircase shift not zero
            code.list[parity_start+4].shift = 8'd3;
            expected = 5;
          end
          10: begin
            // middle circulant of the first parity column in the last row
            code.list[parity_start+1].row = 4'(code.mb - 1);
            expected = 5;
          end
          11: begin
            // unequal a
            code.list[parity_start+2].shift = code.list[parity_start].shift + 8'd1;
            expected = 5;
          end
          12: begin
            // last parity column missing
            code.count = code.count - 2;
            expected   = 5;
          end
          13: begin
            // weight 2 information column
            code.list.delete(col_start[weight3]);
            code.count--;
            expected = 6;
          end
          14: begin
            // a sixth circulant in column 0, taken from column 1
            check(col_start[2] >= 6, "columns 0 and 1 hold fewer than six entries");
            for (int e = 0; e < 6; e++) begin
              code.list[e] = '{row: 4'(e), col: 8'd0, shift: 8'(e * 9)};
            end
            expected = 6;
          end
          15: begin
            // an information column skipped
            code.list[col_start[9]].col = 8'd11;
            expected = 6;
          end
          16: begin
            // the staircase rows swapped
            code.list[parity_start+3].row = 4'd1;
            expected = 5;
          end
          17: begin
            // middle circulant with a shift
            code.list[parity_start+1].shift = 8'd1;
            expected = 5;
          end
          18: begin
            // shift a + 128, same circulant in the small build only
            code.list[parity_start+2].shift = code.list[parity_start].shift + 8'd128;
            expected = (Z == 128) ? 0 : 5;
          end
          default: begin
            // empty list
            code.count = 0;
            expected   = 6;
          end
        endcase
        check(ref_reason(code) == expected, $sformatf(
              "reference model gives %0d for directed case %0d, expected %0d",
              ref_reason(
                  code
              ),
              trial,
              expected
              ));
        reason = expected;
        directed++;
      end else if (trial < 30) begin
        // random valid codes of random shape
        code   = random_code($urandom_range(8, 16), $urandom_range(1, 40));
        reason = ref_reason(code);
        check(reason == 0, "random code not valid in the reference model");
      end else begin
        // random faults
        int e = $urandom_range(0, code.count - 1);
        unique case ($urandom_range(
            0, 8
        ))
          0: code.list[e].row = 4'($urandom_range(0, 15));
          1: code.list[e].col = 8'(int'(code.list[e].col) + $urandom_range(0, 2) - 1);
          2: code.list[e].shift = 8'($urandom_range(0, 255));
          3: begin
            code.list.delete(e);
            code.count--;
          end
          4: begin
            code.list.insert(e, code.list[e]);
            code.count++;
          end
          5: begin
            if (e + 1 < code.count) begin
              entry_t swap = code.list[e];
              code.list[e]   = code.list[e+1];
              code.list[e+1] = swap;
            end
          end
          6: code.mb = code.mb + $urandom_range(0, 2) - 1;
          7: code.nb = code.nb + $urandom_range(0, 2) - 1;
          default: code.list[parity_start+$urandom_range(0, 2*code.mb-2)].shift = 8'(Z);
        endcase
        reason = ref_reason(code);
      end
      reasons_seen[reason]++;
      write_code(6, code);
      enable(6, reason);
      if (reason == 0) begin
        disable_code(6);
      end
    end
    for (int r = 0; r <= 6; r++) begin
      check(reasons_seen[r] > 0, $sformatf("no trial with reason %0d", r));
    end
    check(directed == 20, "directed cases");
  endtask

  task automatic test_cancel();
    logic [31:0] value;
    int c0 = cancels;
    int pulses = refused_pulses;
    // disabled while queued behind another broadcast
    ack_max = '{1, 5, 300};
    disable_code(1);
    disable_code(2);
    tb_disabled[1] = 1'b0;
    tb_disabled[2] = 1'b0;
    wr(ctrl_addr(1), 32'h1, 1'b0);
    wr(ctrl_addr(2), 32'h1, 1'b0);
    disable_code(2);
    read_ctrl(2, value);
    check(!value[1] && !value[0], "queued code still loading after a disable");
    // disabled while its broadcast runs: the readers see cancel or an unused commit
    wait_loaded(1, value);
    expect_version[1]++;
    check_ctrl(1, 1'b1, 1'b0, 0);
    tb_disabled[4] = 1'b0;
    write_code(4, files["twin"]);
    wr(ctrl_addr(4), 32'h1, 1'b0);
    repeat (40) @(negedge clk);
    disable_code(4);
    wait_loaded(4, value);
    check_ctrl(4, 1'b0, 1'b0, 0);
    check(cancels == c0 + 1, "cancel beat for a disabled load");
    // disabled while waiting for the acks
    wr(ctrl_addr(4), 32'h1, 1'b0);
    do begin
      @(negedge clk);
    end while (!bc_committed);
    disable_code(4);
    wait_loaded(4, value);
    check_ctrl(4, 1'b0, 1'b0, 0);
    check(refused_pulses == pulses, "refusal pulse on a cancelled load");
    ack_max = '{1, 5, 40};
    enable(4, 0);
  endtask

  // bench-only fault path into the master copy: entry bits, then the check bits
  localparam int unsigned MASTER_W = ROW_W + COL_W + SHIFT_W + 8;
  localparam int unsigned MASTER_DEPTH = NUM_CODES * 1024;
  localparam cel_macro_pkg::macro_e MASTER_MACRO = cel_macro_pkg::cheapest_macro(
      1'b0, MASTER_W, MASTER_DEPTH
  );
  localparam int unsigned TILE_D = cel_macro_pkg::MACRO_DEPTH[MASTER_MACRO];
  localparam int unsigned TILE_W = cel_macro_pkg::MACRO_WIDTH[MASTER_MACRO];

  logic flip_req = 1'b0;
  int   flip_addr = 0;
  int   flip_bit = 0;

`ifdef CEL_GLS
`elsif CEL_SRAM_BEHAVIOURAL
  always @(negedge clk) if (flip_req) dut.u_master.u_ram.g_flops.mem_r[flip_addr][flip_bit] ^= 1'b1;
`else
  for (genvar r = 0; r < cel_macro_pkg::tile_rows(MASTER_MACRO, MASTER_DEPTH); r++) begin : g_row
    for (genvar c = 0; c < cel_macro_pkg::tile_cols(MASTER_MACRO, MASTER_W); c++) begin : g_col
      if (MASTER_MACRO == cel_macro_pkg::RAM_2048X39) begin : g_2048x39
        always @(negedge clk)
          if (flip_req && flip_addr / TILE_D == r && flip_bit / TILE_W == c)
            dut.u_master.u_ram.g_macros.g_row[r].g_col[c].g_2048x39.u_macro.mem_r[flip_addr%TILE_D][flip_bit%TILE_W] ^= 1'b1;
      end else begin : g_other
        initial $fatal(1, "%s: no fault path into macro %0d", TEST_NAME, MASTER_MACRO);
      end
    end
  end
`endif

  task automatic flip_master(input int c, input int e, input int bit_index);
    @(posedge clk);
    flip_addr = c * 1024 + e;
    flip_bit  = bit_index;
    flip_req  = 1'b1;
    @(negedge clk);
    #1;
    flip_req = 1'b0;
  endtask

  function automatic logic [15:0] ecc_addr(input int code);
    return 16'h1008 + 16'(32 * code);
  endfunction

  task automatic check_ecc_counts(input int c, input int corrected, input int uncorrectable);
    logic [31:0] value;
    rd(ecc_addr(c), value, 1'b0);
    check(value == (32'(corrected) | (32'(uncorrectable) << 8)), $sformatf(
          "code %0d error counts %h, expected %0d corrected and %0d uncorrectable",
          c,
          value,
          corrected,
          uncorrectable
          ));
  endtask

  // Single flips in the master copy reach no reader, a double flip refuses the load with
  // reason 7, and rewriting the entry loads the code again.
  task automatic test_master_ecc();
    logic [31:0] value;
    int flipped;
    int bad_entry;
    int first;
    int second;
    write_code(6, files["mb9"]);
    wr(ecc_addr(6), 32'h0, 1'b0);
    check_ecc_counts(6, 0, 0);
    flipped = 0;
    for (int e = 0; e < shadow_dims[6][2]; e += 5) begin
      flip_master(6, e, $urandom_range(MASTER_W - 1));
      flipped++;
    end
    enable(6, 0);
    check_ecc_counts(6, flipped, 0);
    rd(entry_addr(6, 10), value, 1'b0);
    check(value == 32'(shadow[6][10]), "corrected entry read back");
    check_ecc_counts(6, flipped + 1, 0);
    wr(ecc_addr(6), 32'h0, 1'b0);
    check_ecc_counts(6, 0, 0);

    disable_code(6);
    bad_entry = 41;
    first = $urandom_range(MASTER_W - 1);
    second = $urandom_range(MASTER_W - 1);
    while (second == first) second = $urandom_range(MASTER_W - 1);
    flip_master(6, bad_entry, first);
    flip_master(6, bad_entry, second);
    rd(entry_addr(6, bad_entry), value, 1'b1);
    enable(6, 7);

    // the refused broadcast read the entries up to the bad one
    check_ecc_counts(6, (bad_entry + 4) / 5, 2);
    wr(entry_addr(6, bad_entry), 32'(shadow[6][bad_entry]) | 32'hFFF0_0000, 1'b0);
    enable(6, 0);
    check_ecc_counts(6, (bad_entry + 4) / 5 + flipped, 2);
  endtask

  task automatic test_reset();
    logic [31:0] value;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int c = 0; c < NUM_CODES; c++) begin
      expect_version[c] = 0;
      expect_inuse[c] = 0;
      tb_disabled[c] = 1'b1;
      check_ctrl(c, 1'b0, 1'b0, 0);
      rd(dims_addr(c), value, 1'b0);
      check(value == 0, "dims after reset");
      shadow_dims[c] = '{0, 0, 0};
    end
    // entries are kept over a reset
    rd(entry_addr(3, 100), value, 1'b0);
    check(value == 32'(shadow[3][100]), "entry lost over reset");
    write_code(3, files["w5"]);
    enable(3, 0);
  endtask

  initial begin
    if (!$value$plusargs("cases=%s", cases_dir)) begin
      cases_dir = "dv/tests/cases";
    end
    files["mb9"]  = read_code("mb9");
    files["mb16"] = read_code("mb16");
    files["mb8"]  = read_code("mb8");
    files["w5"]   = read_code("w5");
    files["twin"] = read_code("twin");
    foreach (files[name]) begin
      check(ref_reason(files[name]) == 0, {"reference model refuses code ", name});
    end
    for (int c = 0; c < NUM_CODES; c++) begin
      tb_disabled[c] = 1'b1;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    test_load_and_enable();
    test_serial_broadcasts();
    test_inuse();
    test_access_errors();
    test_loading_rules();
    test_refusals();
    test_cancel();
    // code 0 stayed enabled and in use through every other load
    check_ctrl(0, 1'b1, 1'b0, 0);
    check_copies(0);
    test_reset();
    // a netlist has no hierarchy for the fault path into the master copy
`ifndef CEL_GLS
    test_master_ecc();
`endif
    if (errors == 0 && checks > 1000) begin
      $display("PASS: %s (%0d checks, %0d broadcasts)", TEST_NAME, checks, headers);
      $finish;
    end else begin
      $display("FAIL: %s: %0d of %0d checks failed", TEST_NAME, errors, checks);
      $fatal(1);
    end
  end

  initial begin
    #200_000_000;
    $display("FAIL: %s: timeout", TEST_NAME);
    $fatal(1);
  end

endmodule
