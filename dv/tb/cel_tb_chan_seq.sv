module cel_tb_chan_seq
  import cel_pkg::*;
  import cel_tb_pkg::*;
#(
    parameter int CHANNEL = 0
) (
    input  logic                   i_clk,
    input  logic                   i_rst_n,
    input  logic                   i_rreq_valid,
    output logic                   o_rreq_ready,
    input  logic [   REQ_ID_W-1:0] i_rreq_id,
    input  logic [      DIE_W-1:0] i_rreq_die,
    input  logic [           31:0] i_rreq_page,
    input  logic [   OFFSET_W-1:0] i_rreq_offset,
    input  logic [     SOFT_W-1:0] i_rreq_soft,
    output logic                   o_rd_tvalid,
    input  logic                   i_rd_tready,
    output logic [CHAN_DATA_W-1:0] o_rd_tdata,
    output logic                   o_rd_tlast,
    output logic [   REQ_ID_W-1:0] o_rd_tid,
    output logic [  RD_USER_W-1:0] o_rd_tuser,
    input  logic                   i_wr_tvalid,
    output logic                   o_wr_tready,
    input  logic [CHAN_DATA_W-1:0] i_wr_tdata,
    input  logic [CHAN_KEEP_W-1:0] i_wr_tkeep,
    input  logic                   i_wr_tlast,
    input  logic [  WR_USER_W-1:0] i_wr_tuser
);

  typedef struct {
    int id;
    int die;
    bit [31:0] page;
    int offset;
    int soft_count;
    longint unsigned accepted;
    longint unsigned ready_at;
  } request_t;

  // write side
  cel_tb_packet packet;
  bit packet_presented;
  bit [WR_USER_W-1:0] packet_user;
  int stall_left;
  int packets_done;

  // read side
  request_t requests[$];
  longint unsigned die_free[DIES_PER_CHANNEL];
  bit plane_active;
  int plane_index;
  int plane_beat;
  int plane_beats;
  bit plane_error;
  bit plane_bits[];
  int requests_seen;
  int planes_sent;
  int outstanding;

  initial begin
    o_rreq_ready = 0;
    o_rd_tvalid = 0;
    o_rd_tdata = '0;
    o_rd_tlast = 0;
    o_rd_tid = '0;
    o_rd_tuser = '0;
    o_wr_tready = 0;
    packet = null;
    packet_presented = 0;
    stall_left = 0;
    packets_done = 0;
    plane_active = 0;
    plane_index = 0;
    requests_seen = 0;
    planes_sent = 0;
    outstanding = 0;
    outstanding_max[CHANNEL] = 0;
    foreach (die_free[d]) die_free[d] = 0;
  end

  function automatic int plane_offset(request_t request, int plane);
    if (plane == 0) return request.offset;
    if (request.soft_count == 2 && plane == 1) return request.offset - cfg.soft_delta;
    return request.offset + cfg.soft_delta;
  endfunction

  function automatic void start_plane();
    request_t request = requests[0];
    int offset = plane_offset(request, plane_index);
    int count = flash[CHANNEL].programmed_bits(request.die, request.page);
    if (count == 0) count = cfg.erased_bits;
    flash[CHANNEL].sense(request.die, request.page, offset, count, plane_bits);
    plane_beats = (count + CHAN_DATA_W - 1) / CHAN_DATA_W;
    plane_beat  = 0;
    plane_error = rng.chance(cfg.rd_error_pct[CHANNEL]);
    if (cfg.rd_error_next[CHANNEL] > 0) begin
      cfg.rd_error_next[CHANNEL]--;
      plane_error = 1;
    end
    flash[CHANNEL].log_read(request.id, request.die, request.page, offset, request.soft_count,
                            plane_index, plane_error, plane_bits);
    plane_active = 1;
  endfunction

  function automatic logic [CHAN_DATA_W-1:0] plane_word(int beat);
    logic [CHAN_DATA_W-1:0] word = '0;
    for (int i = 0; i < CHAN_DATA_W; i++) begin
      int n = beat * CHAN_DATA_W + i;
      if (n < plane_bits.size()) word[i] = plane_bits[n];
    end
    return word;
  endfunction

  function automatic void close_packet();
    bit bits[];
    int count = packet.data.size() * CHAN_DATA_W;
    if (packet.keep.size() != 0 && packet.keep[packet.keep.size()-1] == 8'h0F) count -= 32;
    bits = new[count];
    foreach (bits[n]) bits[n] = packet.data[n/CHAN_DATA_W][n%CHAN_DATA_W];
    sb.packet_done(packet);
    if (!packet.poison) flash[CHANNEL].write_page(packet.die, packet.page, bits, count);
    packets_done++;
    packet = null;
    packet_presented = 0;
  endfunction

  // encoded-data stream with backpressure
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      if (packet_presented) sb.packet_cut(CHANNEL, int'(packet_user[34:32]), packet_user[31:0]);
      packet = null;
      packet_presented = 0;
      stall_left = 0;
      o_wr_tready <= 1'b0;
    end else begin
      if (i_wr_tvalid && !packet_presented) begin
        packet_presented = 1;
        packet_user = i_wr_tuser;
        packet = new;
        packet.channel = CHANNEL;
        packet.die = int'(i_wr_tuser[34:32]);
        packet.page = i_wr_tuser[31:0];
        packet.start = cycle;
        sb.packet_presented(CHANNEL, packet.die, packet.page);
      end
      if (i_wr_tvalid && o_wr_tready) begin
        // poison may be set on the last beat only
        if (i_wr_tuser[WR_USER_W-2:0] != packet_user[WR_USER_W-2:0] ||
            (i_wr_tuser[WR_USER_W-1] && !i_wr_tlast))
          tb_error($sformatf(
                   "channel %0d: tuser %h changed to %h inside a packet",
                   CHANNEL,
                   packet_user,
                   i_wr_tuser
                   ));
        if (!i_wr_tlast && i_wr_tkeep != 8'hFF)
          tb_error($sformatf("channel %0d: tkeep %02x before the last beat", CHANNEL, i_wr_tkeep));
        packet.data.push_back(i_wr_tdata);
        packet.keep.push_back(i_wr_tkeep);
        if (i_wr_tlast) begin
          packet.poison = i_wr_tuser[WR_USER_W-1];
          packet.finish = cycle;
          close_packet();
        end
      end
      if (stall_left > 0) begin
        stall_left--;
        o_wr_tready <= 1'b0;
      end else if (cfg.wr_stall_pct[CHANNEL] != 0 && rng.chance(cfg.wr_stall_pct[CHANNEL])) begin
        stall_left = rng.range(1, cfg.wr_stall_max[CHANNEL]);
        o_wr_tready <= 1'b0;
      end else begin
        o_wr_tready <= rng.chance(cfg.wr_ready_pct[CHANNEL]);
      end
    end
  end

  // requests the block still counts against its credits
  // a channel reset retires every request taken before it; requests taken in the few cycles
  // while the register write reaches the port are left out of the count
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      automatic int count = 0;
      foreach (requests[i])
        if (requests[i].accepted > chan_reset_cycle[CHANNEL] + CHAN_RESET_SLACK) count++;
      outstanding = count;
      if (count > outstanding_max[CHANNEL]) outstanding_max[CHANNEL] = count;
      if (count > chan_credits)
        tb_error($sformatf("channel %0d: %0d read requests outstanding, CHAN_CREDITS %0d", CHANNEL,
                           count, chan_credits));
    end
  end

  // read requests, sensed after tR of the die, returned in request order
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      requests.delete();
      plane_active = 0;
      plane_index  = 0;
      foreach (die_free[d]) die_free[d] = 0;
      o_rreq_ready <= 1'b0;
      o_rd_tvalid  <= 1'b0;
    end else begin
      if (i_rreq_valid && o_rreq_ready) begin
        request_t request;
        longint unsigned start;
        request.id = int'(i_rreq_id);
        request.die = int'(i_rreq_die);
        request.page = i_rreq_page;
        request.offset = int'($signed(i_rreq_offset));
        request.soft_count = int'(i_rreq_soft);
        request.accepted = cycle;
        if (request.soft_count > 2) tb_error($sformatf("channel %0d: soft-read count 3", CHANNEL));
        start = (cfg.die_serial[CHANNEL] && die_free[request.die] > cycle) ?
            die_free[request.die] : cycle;
        request.ready_at = start + cfg.tr_cycles[CHANNEL][request.die] * (1 + request.soft_count);
        die_free[request.die] = request.ready_at;
        requests.push_back(request);
        requests_seen++;
      end
      o_rreq_ready <= rng.chance(cfg.rreq_ready_pct[CHANNEL]);

      if (o_rd_tvalid && i_rd_tready) begin
        if (plane_beat == 0) begin
          plane_started[CHANNEL].id = requests[0].id;
          plane_started[CHANNEL].die = requests[0].die;
          plane_started[CHANNEL].page = requests[0].page;
          plane_started[CHANNEL].plane = plane_index;
          plane_started[CHANNEL].soft_count = requests[0].soft_count;
          plane_started[CHANNEL].cycle = cycle;
        end
        plane_beat++;
        if (plane_beat == plane_beats) begin
          plane_active = 0;
          planes_sent++;
          plane_index++;
          if (plane_index > requests[0].soft_count) begin
            void'(requests.pop_front());
            plane_index = 0;
          end
        end
      end
      // a dead channel keeps taking requests and returns nothing
      if (!o_rd_tvalid || i_rd_tready) begin
        if (!plane_active && !cfg.dead[CHANNEL] && requests.size() != 0 &&
            requests[0].ready_at <= cycle)
          start_plane();
        if (plane_active && plane_beat != cfg.rd_hold_after[CHANNEL] &&
            !rng.chance(cfg.rd_gap_pct[CHANNEL])) begin
          o_rd_tvalid <= 1'b1;
          o_rd_tdata <= plane_word(plane_beat);
          o_rd_tlast <= (plane_beat == plane_beats - 1);
          o_rd_tid <= REQ_ID_W'(requests[0].id);
          o_rd_tuser <= {plane_error, PLANE_W'(plane_index)};
        end else begin
          o_rd_tvalid <= 1'b0;
        end
      end
    end
  end

endmodule
