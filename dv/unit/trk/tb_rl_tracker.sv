module tb_rl_tracker;
  import cel_pkg::*;
  import cel_trk_pkg::*;

`ifdef CEL_SMALL
  localparam string TEST_NAME = "unit-trk-small";
`else
  localparam string TEST_NAME = "unit-trk-large";
`endif
  localparam int unsigned DIES = NUM_CHANNELS * DIES_PER_CHANNEL;
  localparam int unsigned LATENCY = 2;

  localparam int unsigned INPUTS = 26;

  typedef struct {
    int offset[DIES];
    int disparity[DIES];
    int epoch[DIES];
  } state_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  cel_trk_cfg_t cfg;
  logic write_valid;
  logic [CHAN_W-1:0] write_channel;
  logic [DIE_W-1:0] write_die;
  logic [OFFSET_W-1:0] write_offset;
  logic read_valid;
  cel_trk_read_t read;
  logic success_valid;
  cel_trk_success_t success;
  logic [OFFSET_W-1:0] rl_offset[NUM_CHANNELS][DIES_PER_CHANNEL];
  logic [TRK_EPOCH_W-1:0] rl_epoch[NUM_CHANNELS][DIES_PER_CHANNEL];

  state_t expected[$];
  int errors = 0;
  int checks = 0;
  int moves = 0;
  int lines = 0;
  int fd;
  string path;

  always #5 clk = ~clk;

  cel_rl_tracker dut (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_cfg          (cfg),
      .i_write_valid  (write_valid),
      .i_write_channel(write_channel),
      .i_write_die    (write_die),
      .i_write_offset (write_offset),
      .i_read_valid   (read_valid),
      .i_read         (read),
      .i_success_valid(success_valid),
      .i_success      (success),
      .o_rl_offset    (rl_offset),
      .o_rl_epoch     (rl_epoch)
  );

  // one vector line: the inputs of a cycle, then the model state after them
  function automatic bit load_line(output state_t after);
    int v[INPUTS];
    for (int i = 0; i < INPUTS; i++) begin
      if ($fscanf(fd, "%d", v[i]) != 1) return 1'b0;
    end
    cfg = {v[3], v[2], v[1], v[0][27:0]};
    write_valid = v[4][0];
    write_channel = CHAN_W'(v[5]);
    write_die = DIE_W'(v[6]);
    write_offset = OFFSET_W'(v[7]);
    read_valid = v[8][0];
    read.channel = CHAN_W'(v[9]);
    read.die = DIE_W'(v[10]);
    read.page_type = 2'(v[11]);
    read.offset = OFFSET_W'(v[12]);
    read.ones = 16'(v[13]);
    read.bits = 16'(v[14]);
    read.erased = v[15][0];
    read.failed = v[16][0];
    success_valid = v[17][0];
    success.channel = CHAN_W'(v[18]);
    success.die = DIE_W'(v[19]);
    success.page_type = 2'(v[20]);
    success.offset = OFFSET_W'(v[21]);
    success.retry = v[22][0];
    success.epoch = TRK_EPOCH_W'(v[23]);
    success.corrected_0to1 = 16'(v[24]);
    success.corrected_1to0 = 16'(v[25]);
    for (int d = 0; d < DIES; d++) begin
      if ($fscanf(fd, "%d", after.offset[d]) != 1) return 1'b0;
    end
    for (int d = 0; d < DIES; d++) begin
      if ($fscanf(fd, "%d", after.disparity[d]) != 1) return 1'b0;
    end
    for (int d = 0; d < DIES; d++) begin
      if ($fscanf(fd, "%d", after.epoch[d]) != 1) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic compare(state_t want);
    for (int c = 0; c < NUM_CHANNELS; c++) begin
      for (int d = 0; d < DIES_PER_CHANNEL; d++) begin
        int index = c * DIES_PER_CHANNEL + d;
        int offset = int'($signed(rl_offset[c][d]));
        int disparity = int'(dut.disparity_r[c][d]);
        int epoch = int'(rl_epoch[c][d]);
        checks++;
        if (offset != want.offset[index] || disparity != want.disparity[index]
            || epoch != want.epoch[index]) begin
          if (errors < 10)
            $display(
                "line %0d channel %0d die %0d: offset %0d disparity %0d epoch %0d, model %0d %0d %0d",
                lines - LATENCY,
                c,
                d,
                offset,
                disparity,
                epoch,
                want.offset[index],
                want.disparity[index],
                want.epoch[index]
            );
          errors++;
        end
      end
    end
  endtask

  initial begin
    state_t after;
    state_t previous;
    if (!$value$plusargs("vectors=%s", path)) begin
      $display("FAIL: %s: no +vectors", TEST_NAME);
      $fatal(1);
    end
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("FAIL: %s: cannot open %s", TEST_NAME, path);
      $fatal(1);
    end
    cfg = '0;
    write_valid = 1'b0;
    read_valid = 1'b0;
    success_valid = 1'b0;
    read = '0;
    success = '0;
    write_channel = '0;
    write_die = '0;
    write_offset = '0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int d = 0; d < DIES; d++) begin
      previous.offset[d] = 0;
      previous.disparity[d] = 0;
      previous.epoch[d] = 0;
    end
    for (int i = 0; i < LATENCY; i++) expected.push_back(previous);

    // inputs after each rising edge, outputs checked previous the next
    while (load_line(after)) begin
      lines++;
      expected.push_back(after);
      @(negedge clk);
      compare(expected.pop_front());
      @(posedge clk);
      #1;
      for (int d = 0; d < DIES; d++) moves += (after.offset[d] != previous.offset[d]);
      previous = after;
    end
    write_valid = 1'b0;
    read_valid = 1'b0;
    success_valid = 1'b0;
    while (expected.size() > 0) begin
      @(negedge clk);
      compare(expected.pop_front());
      @(posedge clk);
      #1;
    end

    if (lines < 1000 || moves < 100) begin
      $display("FAIL: %s: only %0d lines and %0d offset changes", TEST_NAME, lines, moves);
      $fatal(1);
    end
    if (errors != 0) begin
      $display("FAIL: %s: %0d of %0d checks", TEST_NAME, errors, checks);
      $fatal(1);
    end
    $display("PASS: %s: %0d cycles, %0d checks, %0d offset changes", TEST_NAME, lines, checks,
             moves);
    $finish;
  end

endmodule
