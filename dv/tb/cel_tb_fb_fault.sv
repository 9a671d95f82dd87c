module cel_tb_fb_fault
  import cel_pkg::*;
  import cel_tb_pkg::*;
  import cel_tb_ram_fault_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n
);

  localparam int unsigned ECC_GROUPS = Z / 64;

  localparam int MAX_FLIPS = 2;
  localparam int FAULT_COLS = 16;

  // armed faults per channel
  int armed_bits[NUM_CHANNELS];
  int armed_count[NUM_CHANNELS];
  int armed_tag[NUM_CHANNELS];
  int armed_frame[NUM_CHANNELS];
  int target_col[NUM_CHANNELS];
  longint unsigned hit_plane[NUM_CHANNELS];
  int hits = 0;

  // every RAM wrapper of the design carries a fault hook, which flips stored bits by name
  bind cel_sram_1rw cel_tb_ram_fault_1rw #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_tb_fault (
      .i_clk  (i_clk),
      .i_read (i_en && !i_we),
      .i_raddr(i_addr)
  );

  bind cel_sram_1r1w cel_tb_ram_fault_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_tb_fault (
      .i_clk  (i_clk),
      .i_read (i_re),
      .i_raddr(i_raddr)
  );

  // The hooks inside hierarchical blocks cannot see the bench's cycle count, so the fault queue
  // keeps its own copy. The count advances on this edge, so the new value is given.
  always @(posedge i_clk) begin
    cel_ram_fault_set_cycle(longint'(cycle + 1));
  end

  initial begin
    foreach (armed_count[c]) begin
      armed_bits[c]  = 0;
      armed_count[c] = 0;
      armed_tag[c]   = -1;
      armed_frame[c] = -1;
      target_col[c]  = 0;
      hit_plane[c]   = '1;
    end
  end

  task automatic arm(int channel, int bits, int count, int tag, int frame);
    if (channel < 0 || channel >= NUM_CHANNELS || bits < 1 || bits > MAX_FLIPS || count < 1) begin
      tb_error($sformatf("fb_fault_arm: channel %0d, %0d bits, count %0d", channel, bits, count));
      return;
    end
    armed_bits[channel] = bits;
    armed_count[channel] = count;
    armed_tag[channel] = tag;
    armed_frame[channel] = frame;
    target_col[channel] = rng.range(0, FAULT_COLS - 1);
  endtask

  function automatic int left(int channel);
    return armed_count[channel];
  endfunction

  function automatic void check_applied();
    ram_faults_check();
  endfunction

  // picks the word and bits, queues the flips and logs the hit
  function automatic void hit(int channel, int bank, int row, int col, cel_tb_job job,
                              logic [SLOT_W-1:0] slot, bit recovery, int buffer);
    int group = rng.range(0, ECC_GROUPS - 1);
    int first = rng.range(0, 63);
    int second = (first + rng.range(1, 63)) % 64;
    string positions = $sformatf("%0d", first);
    if (armed_bits[channel] == 2) positions = $sformatf("%0d %0d", first, second);
    // cycle advances on this edge, and the RAM writes on the edge after
    void'(ram_flip_at($sformatf("u_dut.u_frame_buf.g_bank[%0d].u_bank.u_ram", bank), row,
                      64 * group + first, (armed_bits[channel] == 2) ? 64 * group + second : -1,
                      cycle + 2));
    hits++;
    $display("fb fault: [%0d] %s frame %0d, column %0d word %0d bits %s, job slot %0d %s buffer %0d",
             cycle, job.describe(), plane_started[channel].page[31], col, group, positions, slot,
             recovery ? "recovery" : "hard", buffer);
    if (job_fd != 0)
      $fwrite(job_fd, "fbfault tag %0d frame %0d ch %0d die %0d page %08x col %0d word %0d bits %s cycle %0d\n",
              job.tag, plane_started[channel].page[31], channel, plane_started[channel].die,
              plane_started[channel].page, col, group, positions, cycle);
    hit_plane[channel] = plane_started[channel].cycle;
    armed_count[channel]--;
    if (armed_count[channel] != 0) target_col[channel] = rng.range(0, FAULT_COLS - 1);
  endfunction

  // hard-read planes entering the frame buffer
  for (genvar c = 0; c < NUM_CHANNELS; c++) begin : g_chan
    always @(posedge i_clk) begin
      if (i_rst_n && armed_count[c] != 0 &&
          cel_tb_top.u_dut.u_frame_buf.g_chan[c].u_port.o_bank_valid &&
          cel_tb_top.u_dut.u_frame_buf.g_chan[c].u_port.i_bank_grant &&
          cel_tb_top.u_dut.u_frame_buf.g_chan[c].u_port.i_wr.plane == 0 &&
          int'(cel_tb_top.u_dut.u_frame_buf.g_chan[c].u_port.i_wr.col) == target_col[c] &&
          plane_started[c].plane == 0 && plane_started[c].soft_count == 0 &&
          plane_started[c].cycle != hit_plane[c]) begin
        cel_tb_job job;
        job = sb.find_read(c, plane_started[c].die, plane_started[c].page);
        if (job == null)
          tb_error($sformatf("fb fault: channel %0d plane of die %0d page %08x has no read job", c,
                             plane_started[c].die, plane_started[c].page));
        else if ((armed_tag[c] < 0 || job.tag == armed_tag[c]) &&
                 (armed_frame[c] < 0 || plane_started[c].page[31] == armed_frame[c][0]))
          hit(c, int'(cel_tb_top.u_dut.u_frame_buf.g_chan[c].u_port.o_bank),
              int'(cel_tb_top.u_dut.u_frame_buf.g_chan[c].u_port.o_row),
              int'(cel_tb_top.u_dut.u_frame_buf.g_chan[c].u_port.i_wr.col), job,
              cel_tb_top.u_dut.u_frame_buf.g_chan[c].u_port.i_wr.slot,
              cel_tb_top.u_dut.u_frame_buf.g_chan[c].u_port.i_wr_target.recovery,
              cel_tb_top.u_dut.u_frame_buf.g_chan[c].u_port.i_wr_target.recovery ?
                  int'(cel_tb_top.u_dut.u_frame_buf.g_chan[c].u_port.i_wr_target.slot) :
                  int'(cel_tb_top.u_dut.u_frame_buf.g_chan[c].u_port.hard_slot_r));
      end
    end
  end

endmodule
