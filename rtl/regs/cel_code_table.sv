module cel_code_table
  import cel_pkg::*;
#(
    parameter int unsigned NUM_READERS = 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_ct_valid,
    input  logic                  i_ct_write,
    input  logic [APB_ADDR_W-1:0] i_ct_addr,
    input  logic [APB_DATA_W-1:0] i_ct_wdata,
    output logic                  o_ct_ready,
    output logic [APB_DATA_W-1:0] o_ct_rdata,
    output logic                  o_ct_err,

    output logic                         o_bcast_valid,
    output cel_bcast_t                   o_bcast,
    input  logic       [NUM_READERS-1:0] i_bcast_ack,

    output logic           [NUM_CODES-1:0] o_code_enabled,
    output cel_code_dims_t                 o_code_dims   [NUM_CODES],

    input  logic              i_inuse_inc,
    input  logic [CODE_W-1:0] i_inuse_inc_code,
    input  logic              i_inuse_dec,
    input  logic [CODE_W-1:0] i_inuse_dec_code,
    output logic              o_refused,

    output logic              o_ecc_corrected,
    output logic              o_ecc_failed,
    output logic [CODE_W-1:0] o_ecc_code
);

  localparam int unsigned ENTRY_W = ROW_W + COL_W + SHIFT_W;
  localparam int unsigned ENTRY_IDX_W = 10;
  localparam int unsigned SRAM_DEPTH = NUM_CODES << ENTRY_IDX_W;
  localparam int unsigned SRAM_ADDR_W = CODE_W + ENTRY_IDX_W;
  localparam int unsigned INUSE_W = 9;
  localparam int unsigned VERSION_W = 8;
  localparam int unsigned REASON_W = 4;
  localparam int unsigned ECC_COUNT_W = 8;
  localparam logic [REASON_W-1:0] REASON_ECC = 4'd7;
  localparam logic [7:0] PAGE_CODE_REGS = 8'h10;
  localparam logic [2:0] REG_DIMS = 3'd0;
  localparam logic [2:0] REG_CTRL = 3'd1;
  localparam logic [2:0] REG_ECC = 3'd2;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_START,
    ST_ENTRY,
    ST_END,
    ST_ACK
  } bcast_state_e;

  // per-code state
  cel_code_dims_t                   dims_r             [NUM_CODES];
  cel_code_dims_t                   dims_nxt           [NUM_CODES];
  logic           [  NUM_CODES-1:0] enabled_r;
  logic           [  NUM_CODES-1:0] enabled_nxt;
  logic           [  NUM_CODES-1:0] loading_r;
  logic           [  NUM_CODES-1:0] loading_nxt;
  logic           [  NUM_CODES-1:0] pending_r;
  logic           [  NUM_CODES-1:0] pending_nxt;
  logic           [  NUM_CODES-1:0] refused_r;
  logic           [  NUM_CODES-1:0] refused_nxt;
  logic           [   REASON_W-1:0] reason_r           [NUM_CODES];
  logic           [   REASON_W-1:0] reason_nxt         [NUM_CODES];
  logic           [  VERSION_W-1:0] version_r          [NUM_CODES];
  logic           [  VERSION_W-1:0] version_nxt        [NUM_CODES];
  logic           [    INUSE_W-1:0] inuse_r            [NUM_CODES];
  logic           [    INUSE_W-1:0] inuse_nxt          [NUM_CODES];
  logic           [ECC_COUNT_W-1:0] corrected_r        [NUM_CODES];
  logic           [ECC_COUNT_W-1:0] corrected_nxt      [NUM_CODES];
  logic           [ECC_COUNT_W-1:0] uncorrectable_r    [NUM_CODES];
  logic           [ECC_COUNT_W-1:0] uncorrectable_nxt  [NUM_CODES];

  // register access
  logic                             req;
  logic                             entry_window;
  logic                             reg_window;
  logic           [     CODE_W-1:0] req_code;
  logic           [ENTRY_IDX_W-1:0] req_index;
  logic           [            2:0] req_reg;
  logic                             req_busy;
  logic                             req_err;
  logic                             req_entry;
  logic                             write_dims;
  logic                             write_ctrl;
  logic                             write_ecc;
  logic           [ APB_DATA_W-1:0] req_rdata;
  logic                             ready_r;
  logic                             err_r;
  logic           [ APB_DATA_W-1:0] rdata_r;
  logic                             entry_read_r;

  // master copy
  logic                             sram_en;
  logic                             sram_we;
  logic           [SRAM_ADDR_W-1:0] sram_addr;
  logic           [    ENTRY_W-1:0] sram_rdata;
  logic                             sram_corrected;
  logic                             sram_uncorrectable;
  logic           [     CODE_W-1:0] sram_read_code_r;

  // broadcast
  bcast_state_e                     state_r;
  bcast_state_e                     state_nxt;
  logic           [     CODE_W-1:0] code_r;
  logic           [     CODE_W-1:0] code_nxt;
  logic           [     CIRC_W-1:0] read_index_r;
  logic           [     CIRC_W-1:0] read_index_nxt;
  logic                             data_valid_r;
  logic                             data_valid_nxt;
  logic                             cancel_r;
  logic                             cancel_nxt;
  logic           [NUM_READERS-1:0] ack_r;
  logic           [NUM_READERS-1:0] ack_nxt;
  logic                             bcast_valid_r;
  logic                             bcast_valid_nxt;
  cel_bcast_t                       bcast_r;
  cel_bcast_t                       bcast_nxt;
  logic                             refused_pulse_r;
  logic                             refused_pulse_nxt;

  logic                             pick;
  logic           [     CODE_W-1:0] pick_code;
  logic                             apb_cancel;
  logic                             cancel_now;
  logic                             issue;
  logic                             check_start;
  logic                             check_valid;
  logic                             check_finish;
  logic                             check_fail;
  logic           [   REASON_W-1:0] check_reason;
  logic                             finish;
  logic                             finish_enable;
  logic                             finish_refuse;
  logic           [   REASON_W-1:0] finish_reason;
  logic           [NUM_READERS-1:0] acks;
  logic           [      ROW_W-1:0] entry_row;
  logic           [      COL_W-1:0] entry_col;
  logic           [    SHIFT_W-1:0] entry_shift;

  logic                             unused_wdata;

  assign unused_wdata = ^i_ct_wdata[APB_DATA_W-1:26];

  // register access decode
  assign req = i_ct_valid && !ready_r;
  assign entry_window = i_ct_addr[15];
  assign reg_window = (i_ct_addr[15:8] == PAGE_CODE_REGS);
  assign req_code = entry_window ? i_ct_addr[14:12] : i_ct_addr[7:5];
  assign req_index = i_ct_addr[11:2];
  assign req_reg = i_ct_addr[4:2];
  assign req_busy = enabled_r[req_code] || loading_r[req_code] || (inuse_r[req_code] != '0);

  always_comb begin
    req_err   = 1'b1;
    req_rdata = '0;
    if (i_ct_addr[1:0] == 2'b00) begin
      if (entry_window) begin
        req_err = (32'(req_index) >= MAX_CIRC) || (i_ct_write && req_busy);
      end else if (reg_window && (req_reg == REG_DIMS)) begin
        req_err = i_ct_write && req_busy;
        req_rdata[4:0] = dims_r[req_code].mb;
        req_rdata[15:8] = dims_r[req_code].nb;
        req_rdata[25:16] = dims_r[req_code].count;
      end else if (reg_window && (req_reg == REG_CTRL)) begin
        req_err = i_ct_write && i_ct_wdata[0] && loading_r[req_code];
        req_rdata[0] = enabled_r[req_code];
        req_rdata[1] = loading_r[req_code];
        req_rdata[2] = refused_r[req_code];
        req_rdata[7:4] = reason_r[req_code];
        req_rdata[15:8] = version_r[req_code];
        req_rdata[24:16] = inuse_r[req_code];
      end else if (reg_window && (req_reg == REG_ECC)) begin
        req_err = 1'b0;
        req_rdata[7:0] = corrected_r[req_code];
        req_rdata[15:8] = uncorrectable_r[req_code];
      end
    end
  end

  assign req_entry = req && entry_window && !req_err;
  assign write_dims = req && !req_err && i_ct_write && reg_window && (req_reg == REG_DIMS);
  assign write_ctrl = req && !req_err && i_ct_write && reg_window && (req_reg == REG_CTRL);
  assign write_ecc = req && !req_err && i_ct_write && reg_window && (req_reg == REG_ECC);

  assign o_ct_ready = ready_r;
  assign o_ct_err = err_r || (entry_read_r && sram_uncorrectable);
  assign o_ct_rdata = entry_read_r ? APB_DATA_W'(sram_rdata) : rdata_r;

  // master copy, register access before the broadcast
  assign issue = (state_r == ST_ENTRY) && (read_index_r != dims_r[code_r].count) && !req_entry;
  assign sram_en = req_entry || issue;
  assign sram_we = req_entry && i_ct_write;
  assign sram_addr = req_entry ? {req_code, req_index} : {code_r, read_index_r};

  cel_sram_secded_1rw #(
      .WIDTH  (ENTRY_W),
      .DEPTH  (SRAM_DEPTH),
      .OUT_REG(1'b0)
  ) u_master (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_en           (sram_en),
      .i_we           (sram_we),
      .i_addr         (sram_addr),
      .i_wdata        (i_ct_wdata[ENTRY_W-1:0]),
      .o_rdata        (sram_rdata),
      .o_corrected    (sram_corrected),
      .o_uncorrectable(sram_uncorrectable)
  );

  // code of the entry being read, for its error counts
  always_ff @(posedge i_clk) begin
    if (sram_en && !sram_we) begin
      sram_read_code_r <= sram_addr[SRAM_ADDR_W-1:ENTRY_IDX_W];
    end
  end

  assign entry_shift = sram_rdata[SHIFT_W-1:0];
  assign entry_col = sram_rdata[SHIFT_W+:COL_W];
  assign entry_row = sram_rdata[SHIFT_W+COL_W+:ROW_W];

  // entry checks
  assign check_start = (state_r == ST_START);
  assign check_valid = (state_r == ST_ENTRY) && data_valid_r;
  assign check_finish = (state_r == ST_END);

  cel_code_check u_check (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (check_start),
      .i_dims  (dims_r[code_r]),
      .i_valid (check_valid),
      .i_row   (entry_row),
      .i_col   (entry_col),
      .i_shift (entry_shift),
      .i_finish(check_finish),
      .o_fail  (check_fail),
      .o_reason(check_reason)
  );

  // next code to broadcast, lowest index first
  always_comb begin
    pick = 1'b0;
    pick_code = '0;
    for (int c = NUM_CODES - 1; c >= 0; c--) begin
      if (pending_r[c]) begin
        pick = (state_r == ST_IDLE);
        pick_code = CODE_W'(c);
      end
    end
  end

  // a write of 0 to the code on the wire ends its broadcast without enabling it
  assign apb_cancel = write_ctrl && !i_ct_wdata[0] && loading_r[req_code]
      && (((state_r != ST_IDLE) && (req_code == code_r)) || (pick && (req_code == pick_code)));
  assign cancel_now = cancel_r || apb_cancel;
  assign acks = ack_r | i_bcast_ack;

  always_comb begin
    state_nxt = state_r;
    code_nxt = code_r;
    read_index_nxt = read_index_r;
    data_valid_nxt = 1'b0;
    cancel_nxt = cancel_now;
    ack_nxt = ack_r;
    bcast_valid_nxt = 1'b0;
    bcast_nxt = '0;
    bcast_nxt.code = code_r;
    bcast_nxt.mb = dims_r[code_r].mb;
    bcast_nxt.nb = dims_r[code_r].nb;
    bcast_nxt.count = dims_r[code_r].count;
    finish = 1'b0;
    finish_enable = 1'b0;
    finish_refuse = 1'b0;
    finish_reason = check_reason;

    unique case (state_r)
      ST_IDLE: begin
        if (pick) begin
          code_nxt   = pick_code;
          cancel_nxt = apb_cancel;
          state_nxt  = ST_START;
        end
      end
      ST_START: begin
        if (cancel_now || check_fail) begin
          finish = 1'b1;
          finish_refuse = check_fail;
          state_nxt = ST_IDLE;
        end else begin
          bcast_valid_nxt = 1'b1;
          bcast_nxt.kind = BC_HEADER;
          read_index_nxt = '0;
          state_nxt = ST_ENTRY;
        end
      end
      ST_ENTRY: begin
        if (issue) begin
          read_index_nxt = read_index_r + 1'b1;
        end
        if (data_valid_r) begin
          bcast_valid_nxt = 1'b1;
          // an entry that cannot be corrected ends the broadcast before it reaches a reader
          if (sram_uncorrectable) begin
            bcast_nxt.kind = BC_CANCEL;
            finish = 1'b1;
            finish_refuse = 1'b1;
            finish_reason = REASON_ECC;
            state_nxt = ST_IDLE;
          end else if (check_fail) begin
            bcast_nxt.kind = BC_CANCEL;
            finish = 1'b1;
            finish_refuse = 1'b1;
            state_nxt = ST_IDLE;
          end else begin
            bcast_nxt.kind  = BC_ENTRY;
            bcast_nxt.row   = entry_row;
            bcast_nxt.col   = entry_col;
            bcast_nxt.shift = entry_shift;
            data_valid_nxt  = issue;
          end
        end else begin
          data_valid_nxt = issue;
          if (read_index_r == dims_r[code_r].count) begin
            state_nxt = ST_END;
          end
        end
      end
      ST_END: begin
        bcast_valid_nxt = 1'b1;
        if (cancel_now || check_fail) begin
          bcast_nxt.kind = BC_CANCEL;
          finish = 1'b1;
          finish_refuse = check_fail;
          state_nxt = ST_IDLE;
        end else begin
          bcast_nxt.kind = BC_COMMIT;
          ack_nxt = '0;
          state_nxt = ST_ACK;
        end
      end
      ST_ACK: begin
        ack_nxt = acks;
        if (acks == '1) begin
          finish = 1'b1;
          finish_enable = !cancel_now;
          state_nxt = ST_IDLE;
        end
      end
      default: state_nxt = ST_IDLE;
    endcase

    // a cancelled load is not reported as refused
    if (cancel_now) begin
      finish_refuse = 1'b0;
    end
  end

  assign refused_pulse_nxt = finish_refuse;

  // per-code state
  always_comb begin
    dims_nxt = dims_r;
    enabled_nxt = enabled_r;
    loading_nxt = loading_r;
    pending_nxt = pending_r;
    refused_nxt = refused_r;
    reason_nxt = reason_r;
    version_nxt = version_r;
    inuse_nxt = inuse_r;
    corrected_nxt = corrected_r;
    uncorrectable_nxt = uncorrectable_r;

    if (pick) begin
      pending_nxt[pick_code] = 1'b0;
    end

    if (finish) begin
      loading_nxt[code_r] = 1'b0;
      if (finish_enable) begin
        enabled_nxt[code_r] = 1'b1;
        version_nxt[code_r] = version_r[code_r] + 1'b1;
      end
      if (finish_refuse) begin
        refused_nxt[code_r] = 1'b1;
        reason_nxt[code_r]  = finish_reason;
      end
    end

    if (write_dims) begin
      dims_nxt[req_code].mb = i_ct_wdata[4:0];
      dims_nxt[req_code].nb = i_ct_wdata[15:8];
      dims_nxt[req_code].count = i_ct_wdata[25:16];
    end

    if (write_ctrl) begin
      refused_nxt[req_code] = 1'b0;
      reason_nxt[req_code]  = '0;
      if (!i_ct_wdata[0]) begin
        enabled_nxt[req_code] = 1'b0;
        if (pending_r[req_code] && !apb_cancel) begin
          pending_nxt[req_code] = 1'b0;
          loading_nxt[req_code] = 1'b0;
        end
      end else if (!enabled_r[req_code]) begin
        // copies of a code still in use are intact, so it is enabled again without a broadcast
        if (inuse_r[req_code] != '0) begin
          enabled_nxt[req_code] = 1'b1;
          version_nxt[req_code] = version_r[req_code] + 1'b1;
        end else begin
          loading_nxt[req_code] = 1'b1;
          pending_nxt[req_code] = 1'b1;
        end
      end
    end

    // error counts saturate, and a write clears them
    if (sram_corrected && (corrected_r[sram_read_code_r] != '1)) begin
      corrected_nxt[sram_read_code_r] = corrected_r[sram_read_code_r] + 1'b1;
    end
    if (sram_uncorrectable && (uncorrectable_r[sram_read_code_r] != '1)) begin
      uncorrectable_nxt[sram_read_code_r] = uncorrectable_r[sram_read_code_r] + 1'b1;
    end
    if (write_ecc) begin
      corrected_nxt[req_code] = '0;
      uncorrectable_nxt[req_code] = '0;
    end

    for (int c = 0; c < NUM_CODES; c++) begin
      if (i_inuse_inc && (i_inuse_inc_code == CODE_W'(c))) begin
        inuse_nxt[c] = inuse_nxt[c] + 1'b1;
      end
      if (i_inuse_dec && (i_inuse_dec_code == CODE_W'(c))) begin
        inuse_nxt[c] = inuse_nxt[c] - 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < NUM_CODES; c++) begin
        dims_r[c] <= '0;
        reason_r[c] <= '0;
        version_r[c] <= '0;
        inuse_r[c] <= '0;
        corrected_r[c] <= '0;
        uncorrectable_r[c] <= '0;
      end
      enabled_r <= '0;
      loading_r <= '0;
      pending_r <= '0;
      refused_r <= '0;
      ready_r <= 1'b0;
      err_r <= 1'b0;
      rdata_r <= '0;
      entry_read_r <= 1'b0;
      state_r <= ST_IDLE;
      code_r <= '0;
      read_index_r <= '0;
      data_valid_r <= 1'b0;
      cancel_r <= 1'b0;
      ack_r <= '0;
      bcast_valid_r <= 1'b0;
      bcast_r <= '0;
      refused_pulse_r <= 1'b0;
    end else begin
      dims_r <= dims_nxt;
      enabled_r <= enabled_nxt;
      loading_r <= loading_nxt;
      pending_r <= pending_nxt;
      refused_r <= refused_nxt;
      reason_r <= reason_nxt;
      version_r <= version_nxt;
      inuse_r <= inuse_nxt;
      corrected_r <= corrected_nxt;
      uncorrectable_r <= uncorrectable_nxt;
      ready_r <= req;
      err_r <= req && req_err;
      rdata_r <= (req && !req_err && !i_ct_write && !entry_window) ? req_rdata : '0;
      entry_read_r <= req_entry && !i_ct_write;
      state_r <= state_nxt;
      code_r <= code_nxt;
      read_index_r <= read_index_nxt;
      data_valid_r <= data_valid_nxt;
      cancel_r <= cancel_nxt;
      ack_r <= ack_nxt;
      bcast_valid_r <= bcast_valid_nxt;
      bcast_r <= bcast_nxt;
      refused_pulse_r <= refused_pulse_nxt;
    end
  end

  assign o_bcast_valid = bcast_valid_r;
  assign o_bcast = bcast_r;
  assign o_code_enabled = enabled_r;
  assign o_code_dims = dims_r;
  assign o_refused = refused_pulse_r;

  // entry-read events, with the code of the entry
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_ecc_corrected <= 1'b0;
      o_ecc_failed    <= 1'b0;
    end else begin
      o_ecc_corrected <= sram_corrected;
      o_ecc_failed    <= sram_uncorrectable;
    end
  end

  always_ff @(posedge i_clk) begin
    o_ecc_code <= sram_read_code_r;
  end

  a_ready_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ct_ready |=> !o_ct_ready);

  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ct_ready |-> i_ct_valid);

  a_ack_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bcast_ack != '0) |-> state_r == ST_ACK);

  a_ack_once :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (i_bcast_ack & ack_r) == '0);

  a_inc_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inuse_inc |-> enabled_r[i_inuse_inc_code]);

  a_inc_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inuse_inc |-> inuse_r[i_inuse_inc_code] != '1);

  a_dec_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_inuse_dec && !(i_inuse_inc && (i_inuse_inc_code == i_inuse_dec_code))
      |-> inuse_r[i_inuse_dec_code] != '0);

  a_enabled_not_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (enabled_r & loading_r) == '0);

  a_pending_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (pending_r & ~loading_r) == '0);

endmodule
