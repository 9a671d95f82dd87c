module cel_tb_fb_fault
  import cel_pkg::*;
  import cel_macro_pkg::*;
  import cel_tb_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n
);

  // frame-buffer bank geometry, as the bank derives it
  localparam int unsigned ROWS_PER_PLANE = (FB_PLANE_WORDS + FB_BANKS - 2) / FB_BANKS + 1;
  localparam int unsigned DEPTH = FB_PLANES * ROWS_PER_PLANE;
  localparam int unsigned ECC_GROUPS = Z / 64;
  localparam int unsigned SRAM_W = Z + 8 * ECC_GROUPS;

  // macro tiling of the bank RAM, as the RAM wrapper chooses it
`ifdef CEL_SRAM_BEHAVIOURAL
  localparam bit FLOPS = 1'b1;
`else
  localparam bit FLOPS = (SRAM_W * DEPTH <= 4096);
`endif
  localparam macro_e MACRO = cheapest_macro(1'b0, SRAM_W, DEPTH);
  localparam int unsigned TILE_W = MACRO_WIDTH[MACRO];
  localparam int unsigned TILE_D = MACRO_DEPTH[MACRO];
  localparam int unsigned TILE_COLS = tile_cols(MACRO, SRAM_W);
  localparam int unsigned TILE_ROWS = tile_rows(MACRO, DEPTH);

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

  // bit flips due on a falling edge, by channel
  longint unsigned flip_due[NUM_CHANNELS][MAX_FLIPS];
  int flip_bank[NUM_CHANNELS][MAX_FLIPS];
  int flip_row[NUM_CHANNELS][MAX_FLIPS];
  int flip_bit[NUM_CHANNELS][MAX_FLIPS];
  int flips_queued = 0;
  int flips_applied = 0;
  bit unsupported = 0;

  initial begin
    foreach (armed_count[c]) begin
      armed_bits[c]  = 0;
      armed_count[c] = 0;
      armed_tag[c]   = -1;
      armed_frame[c] = -1;
      target_col[c]  = 0;
      hit_plane[c]   = '1;
    end
    foreach (flip_due[c, i]) flip_due[c][i] = '1;
  end

  task automatic arm(int channel, int bits, int count, int tag, int frame);
    if (unsupported) begin
      tb_error("fb_fault_arm: the frame-buffer RAM macro of this build has no fault path");
      return;
    end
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
    if (flips_applied != flips_queued)
      tb_error($sformatf("fb fault: %0d bit flips queued, %0d applied", flips_queued,
                         flips_applied));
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
    for (int i = 0; i < armed_bits[channel]; i++) begin
      flip_due[channel][i] = cycle + 2;
      flip_bank[channel][i] = bank;
      flip_row[channel][i] = row;
      flip_bit[channel][i] = 64 * group + (i == 0 ? first : second);
      flips_queued++;
    end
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

  // The bank registers its request, so the word is written on the rising edge after its grant. Its
  // bits are flipped in the RAM model's array on the falling edge after that write, before any
  // read of the plane.
  for (genvar b = 0; b < FB_BANKS; b++) begin : g_bank
    if (FLOPS) begin : g_flops
      always @(negedge i_clk)
        foreach (flip_due[c, i])
          if (flip_due[c][i] == cycle && flip_bank[c][i] == b) begin
            cel_tb_top.u_dut.u_frame_buf.g_bank[b].u_bank.u_ram.g_flops.mem_r[flip_row[c][i]][flip_bit[c][i]] ^= 1'b1;
            flips_applied++;
          end
    end else begin : g_macros
      for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row
        for (genvar t = 0; t < TILE_COLS; t++) begin : g_col
          case (MACRO)
            RAM_128X64: begin : g_128x64
              always @(negedge i_clk)
                foreach (flip_due[c, i])
                  if (flip_due[c][i] == cycle && flip_bank[c][i] == b &&
                      flip_row[c][i] / TILE_D == r && flip_bit[c][i] / TILE_W == t) begin
                    cel_tb_top.u_dut.u_frame_buf.g_bank[b].u_bank.u_ram.g_macros.g_row[r].g_col[t].g_128x64.u_macro.mem_r[flip_row[c][i]%TILE_D][flip_bit[c][i]%TILE_W] ^= 1'b1;
                    flips_applied++;
                  end
            end
            RAM_256X32: begin : g_256x32
              always @(negedge i_clk)
                foreach (flip_due[c, i])
                  if (flip_due[c][i] == cycle && flip_bank[c][i] == b &&
                      flip_row[c][i] / TILE_D == r && flip_bit[c][i] / TILE_W == t) begin
                    cel_tb_top.u_dut.u_frame_buf.g_bank[b].u_bank.u_ram.g_macros.g_row[r].g_col[t].g_256x32.u_macro.mem_r[flip_row[c][i]%TILE_D][flip_bit[c][i]%TILE_W] ^= 1'b1;
                    flips_applied++;
                  end
            end
            default: begin : g_other
              initial unsupported = 1;
            end
          endcase
        end
      end
    end
  end

endmodule
