module cel_seq_fields
  import cel_pkg::*;
  import cel_oc_pkg::*;
  import cel_t2_pkg::*;
  import cel_seq_pkg::*;
(
    input logic           [            SLOT_W-1:0] i_slot,
    input logic                                    i_recovery,
    input logic           [FB_RECOVERY_SLOT_W-1:0] i_recovery_slot,
    input logic           [    FB_HARD_SLOT_W-1:0] i_buffer,
    input cel_seq_state_t                          i_state,
    input cel_seq_frame_t                          i_entry,
    input logic                                    i_index,
    input cel_seq_ctx_t                            i_ctx,
    input cel_code_dims_t                          i_dims,
    input logic           [          OFFSET_W-1:0] i_rl_offset,
    input logic           [          OFFSET_W-1:0] i_retry_table  [16],

    output cel_chan_req_t    o_req,
    output cel_pc_job_t      o_pc_job,
    output cel_fb_rd_req_t   o_plane_req,
    output cel_t1_job_t      o_t1_job,
    output cel_fb_soft_req_t o_t2_req,
    output cel_t2_job_t      o_t2_job,
    output cel_oc_job_t      o_grant_job
);

  localparam int unsigned FRAMES = FRAMES_PER_SECTOR;

  logic         [      15:0] payload_bits;
  logic         [ COL_W-1:0] kb;
  logic         [RUNG_W-1:0] soft_rung;
  logic         [RUNG_W-1:0] relaxed_rung;
  cel_page_t                 page;
  cel_fb_slot_t              frame_buffer;
  logic                      unused_fields;

  assign payload_bits = seq_payload_bits(i_ctx.meta_len);
  assign kb = i_dims.nb - COL_W'(i_dims.mb);
  assign soft_rung = RUNG_W'(i_state.retries) + RUNG_W'(1);
  assign relaxed_rung = RUNG_W'(i_state.retries) + RUNG_W'(2);
  assign unused_fields = ^{i_state, i_entry, i_ctx.gc, i_ctx.soft_addr, i_ctx.page.frame,
                           i_dims.count};

  // frame, buffer and plane stream of the frame
  always_comb begin
    page = i_ctx.page;
    page.frame = (FRAMES > 1) ? i_index : 1'b0;
    frame_buffer.recovery = i_entry.hold.recovery_valid;
    frame_buffer.index = i_entry.hold.recovery_valid ? FB_SLOT_W'(i_entry.hold.recovery_slot) :
        FB_SLOT_W'(i_entry.hold.hard_slot);
    o_plane_req.buffer = frame_buffer;
    o_plane_req.plane = '0;
    o_plane_req.payload_bits = payload_bits;
    o_plane_req.kb = kb;
    o_plane_req.mb = i_dims.mb;
    o_plane_req.free_at_end = 1'b1;
  end

  // requests and contexts that the event can send
  always_comb begin
    o_req.slot = i_slot;
    o_req.die = i_ctx.die;
    o_req.page = page;
    o_req.offset = i_state.base_valid ? i_state.base : i_rl_offset;
    o_req.soft_count = '0;
    o_req.payload_bits = payload_bits;
    o_req.kb = kb;
    o_req.mb = i_dims.mb;

    // offset of the rung: base, base plus its retry entry, or the best hard rung for the soft read
    if (i_recovery && (i_entry.hold.rung != '0)) begin
      if (i_entry.hold.rung == soft_rung) begin
        o_req.offset = i_entry.best_valid ? i_entry.best_offset : i_state.base;
        o_req.soft_count = i_state.soft_count;
      end else begin
        o_req.offset =
            seq_offset_add(i_state.base, i_retry_table[4'(i_entry.hold.rung-RUNG_W'(1))]);
      end
    end

    o_pc_job.slot = i_slot;
    o_pc_job.code = i_ctx.code;
    o_pc_job.buffer.recovery = i_recovery;
    o_pc_job.buffer.index = i_recovery ? FB_SLOT_W'(i_recovery_slot) : FB_SLOT_W'(i_buffer);
    o_pc_job.plane = '0;
    o_pc_job.payload_bits = payload_bits;


    o_t1_job.slot = i_slot;
    o_t1_job.code = i_ctx.code;
    o_t1_job.die = i_ctx.die;
    o_t1_job.page = page;
    o_t1_job.attempt = 8'(i_entry.hold.rung);
    o_t1_job.payload_bits = payload_bits;

    o_t2_req.buffer = frame_buffer;
    o_t2_req.planes = i_entry.soft_valid ? (2'(i_state.soft_count) + 2'd1) : 2'd1;
    o_t2_req.payload_bits = payload_bits;
    o_t2_req.kb = kb;
    o_t2_req.mb = i_dims.mb;
    o_t2_req.channel = i_ctx.channel;
    o_t2_req.die = i_ctx.die;
    o_t2_req.free_at_end = 1'b1;

    o_t2_job.slot = i_slot;
    o_t2_job.code = i_ctx.code;
    o_t2_job.payload_bits = payload_bits;
    o_t2_job.relaxed = (i_entry.hold.rung == relaxed_rung);

    o_grant_job.slot = i_slot;
    o_grant_job.attempt = 8'(i_entry.hold.rung);
    o_grant_job.converged = 1'b1;
    o_grant_job.code = i_ctx.code;
    o_grant_job.die = i_ctx.die;
    o_grant_job.page = page;
    o_grant_job.meta_len = i_ctx.meta_len;
    o_grant_job.data_addr = i_ctx.data_addr;
    o_grant_job.meta_addr = i_ctx.meta_addr;
  end

endmodule
