module cel_seq_engine_port
  import cel_pkg::*;
  import cel_seq_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    input  logic i_reserve,
    input  logic i_cancel,
    input  logic i_result_taken,
    output logic o_available,
    output logic o_idle,

    input logic           i_dispatch,
    input cel_fb_rd_req_t i_dispatch_req,
    input cel_t1_job_t    i_dispatch_job,

    output logic o_loaded_valid,
    output logic o_loaded_frame,
    output logic o_loaded_ecc,

    output logic           o_fb_req_valid,
    input  logic           i_fb_req_ready,
    output cel_fb_rd_req_t o_fb_req,
    input  logic           i_fb_valid,
    output logic           o_fb_ready,
    input  cel_fb_word_t   i_fb,

    output logic                o_load_valid,
    input  logic                i_load_ready,
    output cel_t1_job_t         o_load_job,
    output logic        [  7:0] o_load_col,
    output logic        [Z-1:0] o_load_data,
    output logic                o_load_last
);

  localparam int unsigned FIFO_COUNT_W = $clog2(ENGINE_FRAMES + 1);
  localparam int unsigned LOADED_W = 2;

  logic [ENGINE_COUNT_W-1:0] count_r;
  logic [ENGINE_COUNT_W-1:0] count_nxt;
  logic                      ecc_seen_r;
  logic                      ecc_seen_nxt;
  logic                      word_taken;
  logic                      frame_loaded;
  logic                      job_valid;
  logic                      req_in_ready;
  logic                      job_in_ready;
  logic                      loaded_in_ready;
  logic [  FIFO_COUNT_W-1:0] req_count;
  logic [  FIFO_COUNT_W-1:0] job_count;
  logic [  FIFO_COUNT_W-1:0] loaded_count;
  logic [      LOADED_W-1:0] loaded_in;
  logic [      LOADED_W-1:0] loaded_out;

  assign o_available = (count_r < ENGINE_COUNT_W'(ENGINE_FRAMES));
  assign o_idle = (count_r == '0);

  // frames handed to the engine and not yet reported
  always_comb begin
    count_nxt = count_r + ENGINE_COUNT_W'(i_reserve) - ENGINE_COUNT_W'(i_cancel) -
        ENGINE_COUNT_W'(i_result_taken);
  end

  cel_fifo #(
      .WIDTH($bits(cel_fb_rd_req_t)),
      .DEPTH(ENGINE_FRAMES)
  ) u_req (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_dispatch),
      .o_ready(req_in_ready),
      .i_data (i_dispatch_req),
      .o_valid(o_fb_req_valid),
      .i_ready(i_fb_req_ready),
      .o_data (o_fb_req),
      .o_count(req_count)
  );

  // context of the frame being loaded, held over the frame
  cel_fifo #(
      .WIDTH($bits(cel_t1_job_t)),
      .DEPTH(ENGINE_FRAMES)
  ) u_job (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(i_dispatch),
      .o_ready(job_in_ready),
      .i_data (i_dispatch_job),
      .o_valid(job_valid),
      .i_ready(frame_loaded),
      .o_data (o_load_job),
      .o_count(job_count)
  );

  // load words pass straight through
  assign o_load_valid = i_fb_valid;
  assign o_fb_ready   = i_load_ready;
  assign o_load_col   = i_fb.col;
  assign o_load_data  = i_fb.data;
  assign o_load_last  = i_fb.last;

  assign word_taken   = o_load_valid && i_load_ready;
  assign frame_loaded = word_taken && i_fb.last;

  // an uncorrectable buffer word fails the decode of its frame
  always_comb begin
    ecc_seen_nxt = ecc_seen_r;
    if (word_taken) begin
      ecc_seen_nxt = frame_loaded ? 1'b0 : (ecc_seen_r || i_fb.ecc_fail);
    end
  end

  assign loaded_in = {o_load_job.page.frame, ecc_seen_r || i_fb.ecc_fail};

  // frames loaded and waiting for their result, in load order
  cel_fifo #(
      .WIDTH(LOADED_W),
      .DEPTH(ENGINE_FRAMES)
  ) u_loaded (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(frame_loaded),
      .o_ready(loaded_in_ready),
      .i_data (loaded_in),
      .o_valid(o_loaded_valid),
      .i_ready(i_result_taken),
      .o_data (loaded_out),
      .o_count(loaded_count)
  );

  assign o_loaded_frame = loaded_out[1];
  assign o_loaded_ecc   = loaded_out[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      count_r    <= '0;
      ecc_seen_r <= 1'b0;
    end else begin
      count_r    <= count_nxt;
      ecc_seen_r <= ecc_seen_nxt;
    end
  end

  a_count_bound :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(count_r) <= ENGINE_FRAMES);

  a_reserve_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_reserve |-> o_available);

  a_cancel_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_cancel || i_result_taken |-> count_r != '0);

  a_dispatch_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_dispatch |-> req_in_ready && job_in_ready);

  a_load_has_job :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fb_valid |-> job_valid);

  a_loaded_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_loaded |-> loaded_in_ready);

  a_result_loaded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_result_taken |-> o_loaded_valid);

  a_frames_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      32'(job_count) + 32'(loaded_count) <= 32'(count_r) && req_count <= job_count);

endmodule
