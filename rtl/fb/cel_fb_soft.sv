module cel_fb_soft
  import cel_pkg::*;
#(
    localparam int unsigned SOFT_PLANES = 3,
    localparam int unsigned LLR_ENTRIES = 8
) (
    input logic i_clk,
    input logic i_rst_n,

    input  logic                    i_req_valid,
    output logic                    o_req_ready,
    input  cel_fb_soft_req_t        i_req,
    input  logic             [31:0] i_llr_table[NUM_CHANNELS][8],

    output logic           [SOFT_PLANES-1:0] o_lane_req_valid,
    input  logic           [SOFT_PLANES-1:0] i_lane_req_ready,
    output cel_fb_rd_req_t [SOFT_PLANES-1:0] o_lane_req,
    input  logic           [SOFT_PLANES-1:0] i_lane_valid,
    output logic           [SOFT_PLANES-1:0] o_lane_ready,
    input  cel_fb_word_t   [SOFT_PLANES-1:0] i_lane_word,

    output logic             o_valid,
    input  logic             i_ready,
    output cel_fb_llr_word_t o_word
);

  logic                                        busy_r;
  logic                                        busy_nxt;
  logic             [         SOFT_PLANES-1:0] planes_r;
  logic             [         SOFT_PLANES-1:0] planes_nxt;
  logic             [LLR_ENTRIES*FB_LLR_W-1:0] table_r;
  logic             [LLR_ENTRIES*FB_LLR_W-1:0] table_nxt;
  logic                                        out_valid_r;
  logic                                        out_valid_nxt;
  cel_fb_llr_word_t                            out_r;
  cel_fb_llr_word_t                            out_nxt;

  logic             [         SOFT_PLANES-1:0] req_planes;
  logic                                        take;
  logic                                        lanes_ready;
  logic                                        out_free;
  logic                                        step;
  logic             [         SOFT_PLANES-1:0] llr_index;

  // plane mask of the request: one, two or three planes
  always_comb begin
    req_planes = '0;
    for (int unsigned p = 0; p < SOFT_PLANES; p++) begin
      req_planes[p] = (32'(i_req.planes) > p);
    end
  end

  assign o_req_ready = !busy_r && (&i_lane_req_ready);
  assign take = i_req_valid && o_req_ready;

  for (genvar p = 0; p < SOFT_PLANES; p++) begin : g_lane_req
    always_comb begin
      o_lane_req[p]              = '0;
      o_lane_req[p].buffer       = i_req.buffer;
      o_lane_req[p].plane        = PLANE_W'(p);
      o_lane_req[p].payload_bits = i_req.payload_bits;
      o_lane_req[p].kb           = i_req.kb;
      o_lane_req[p].mb           = i_req.mb;
      o_lane_req[p].free_at_end  = (p == 0) && i_req.free_at_end;
    end
    assign o_lane_req_valid[p] = take && req_planes[p];
  end

  // one column once every plane of the stream has its word
  assign lanes_ready = ((i_lane_valid & planes_r) == planes_r);
  assign out_free = !out_valid_r || i_ready;
  assign step = busy_r && lanes_ready && out_free;
  assign o_lane_ready = step ? planes_r : '0;

  always_comb begin
    busy_nxt      = busy_r;
    planes_nxt    = planes_r;
    table_nxt     = table_r;
    out_valid_nxt = out_valid_r && !i_ready;
    out_nxt       = out_r;
    llr_index     = '0;

    if (take) begin
      busy_nxt   = 1'b1;
      planes_nxt = req_planes;
      table_nxt  = i_llr_table[i_req.channel][i_req.die];
    end

    if (step) begin
      out_valid_nxt    = 1'b1;
      out_nxt.col      = i_lane_word[0].col;
      out_nxt.last     = i_lane_word[0].last;
      out_nxt.ecc_fail = 1'b0;
      for (int unsigned p = 0; p < SOFT_PLANES; p++) begin
        out_nxt.ecc_fail = out_nxt.ecc_fail || (planes_r[p] && i_lane_word[p].ecc_fail);
      end
      // read bits index the table, plane p in bit p, absent planes as zero
      for (int unsigned lane = 0; lane < Z; lane++) begin
        for (int unsigned p = 0; p < SOFT_PLANES; p++) begin
          llr_index[p] = planes_r[p] && i_lane_word[p].data[lane];
        end
        out_nxt.llr[lane] = table_r[FB_LLR_W*llr_index+:FB_LLR_W];
      end
      if (i_lane_word[0].last) begin
        busy_nxt = 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r      <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      busy_r      <= busy_nxt;
      out_valid_r <= out_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    planes_r <= planes_nxt;
    table_r  <= table_nxt;
    out_r    <= out_nxt;
  end

  assign o_valid = out_valid_r;
  assign o_word  = out_r;

  a_planes_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (i_req.planes != '0) && (!i_req.buffer.recovery -> i_req.planes == 2'd1));

  a_lanes_in_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      step |-> (i_lane_word[0].col == i_lane_word[1].col || !planes_r[1])
      && (i_lane_word[0].last == i_lane_word[2].last || !planes_r[2]));

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_word
  ));

endmodule
