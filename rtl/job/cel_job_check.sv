module cel_job_check
  import cel_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic                           i_valid,
    output logic                           o_ready,
    input  cel_desc_t                      i_desc,
    input  logic                           i_gc,
    input  logic           [NUM_CODES-1:0] i_code_enabled,
    input  cel_code_dims_t                 i_code_dims   [NUM_CODES],
    output logic                           o_valid,
    input  logic                           i_ready,
    output cel_desc_t                      o_desc,
    output logic                           o_gc,
    output cel_status_e                    o_status
);

  localparam int unsigned ALIGN_LOG2 = 5;
  localparam int unsigned BITS_W = 18;
  localparam int unsigned META_SHIFT = 3 - $clog2(FRAMES_PER_SECTOR);
  localparam logic [BITS_W-1:0] FIXED_BITS = BITS_W'(8 * (FRAME_DATA_BYTES + CRC_BYTES));

  logic                        field_ok;
  logic                        code_in_range;
  logic           [CODE_W-1:0] code;
  cel_code_dims_t              dims;
  logic           [ COL_W-1:0] kb;
  logic           [BITS_W-1:0] need_bits;
  logic           [BITS_W-1:0] have_bits;
  cel_status_e                 status;

  logic                        valid_r;
  cel_desc_t                   desc_r;
  logic                        gc_r;
  cel_status_e                 status_r;
  logic                        unused_reserved;

  // field checks
  assign code_in_range = (i_desc.code_id < 8'(NUM_CODES));
  assign code = i_desc.code_id[CODE_W-1:0];

  always_comb begin
    field_ok = (i_desc.opcode == OP_WRITE) || (i_desc.opcode == OP_READ);
    field_ok = field_ok && code_in_range;
    field_ok = field_ok && (i_desc.channel < 8'(NUM_CHANNELS));
    field_ok = field_ok && (i_desc.die < 8'(DIES_PER_CHANNEL));
    field_ok = field_ok && (i_desc.meta_len <= 8'(META_MAX_BYTES)) && (i_desc.meta_len[2:0] == '0);
    field_ok = field_ok && (i_desc.data_addr[ALIGN_LOG2-1:0] == '0);
    if (i_desc.meta_len != '0) begin
      field_ok = field_ok && (i_desc.meta_addr[ALIGN_LOG2-1:0] == '0);
    end
    if (i_desc.opcode == OP_READ) begin
      field_ok = field_ok && (i_desc.soft_addr[ALIGN_LOG2-1:0] == '0);
    end
  end

  // payload bits of a frame against kb * Z
  assign dims = i_code_dims[code];
  assign kb = (dims.nb > COL_W'(dims.mb)) ? dims.nb - COL_W'(dims.mb) : '0;
  assign have_bits = BITS_W'(kb) << Z_W;
  assign need_bits = FIXED_BITS + (BITS_W'(i_desc.meta_len) << META_SHIFT);

  always_comb begin
    status = ST_OK;
    if (!field_ok) begin
      status = ST_BAD_DESCRIPTOR;
    end else if (!i_code_enabled[code]) begin
      status = ST_BAD_CODE;
    end else if (need_bits > have_bits) begin
      status = ST_BAD_DESCRIPTOR;
    end
  end

  // one register stage
  assign o_ready = (!valid_r || i_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else if (o_ready) begin
      valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && o_ready) begin
      desc_r   <= i_desc;
      gc_r     <= i_gc;
      status_r <= status;
    end
  end

  // flags and reserved bytes are not checked
  assign unused_reserved = ^{i_desc.reserved, i_desc.reserved_w3, i_desc.flags, dims.count};

  assign o_valid         = valid_r;
  assign o_desc          = desc_r;
  assign o_gc            = gc_r;
  assign o_status        = status_r;

  a_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_desc
  ) && $stable(
      o_status
  ));

endmodule
