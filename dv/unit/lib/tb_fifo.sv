module fifo_check #(
    parameter int unsigned WIDTH         = 8,
    parameter int unsigned DEPTH         = 4,
    parameter int unsigned FLOP_MAX_BITS = 4096,
    parameter int unsigned SEED          = 1,
    parameter bit          FLAGS         = 1'b1
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_run,
    output int   o_errors,
    output int   o_popped
);

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  logic                      in_valid;
  logic                      in_ready;
  logic        [  WIDTH-1:0] in_data;
  logic                      out_valid;
  logic                      out_ready;
  logic        [  WIDTH-1:0] out_data;
  logic        [COUNT_W-1:0] count;
  logic                      corrected;
  logic                      uncorrectable;
  logic        [  WIDTH-1:0] model         [$];
  int unsigned               rng;
  int unsigned               phase;

  // the plain FIFO has the same behaviour, without the flags
  if (FLAGS) begin : g_flags
    cel_fifo_ecc #(
        .WIDTH        (WIDTH),
        .DEPTH        (DEPTH),
        .FLOP_MAX_BITS(FLOP_MAX_BITS)
    ) dut (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_valid        (in_valid),
        .o_ready        (in_ready),
        .i_data         (in_data),
        .o_valid        (out_valid),
        .i_ready        (out_ready),
        .o_data         (out_data),
        .o_corrected    (corrected),
        .o_uncorrectable(uncorrectable),
        .o_count        (count)
    );
  end else begin : g_plain
    cel_fifo #(
        .WIDTH        (WIDTH),
        .DEPTH        (DEPTH),
        .FLOP_MAX_BITS(FLOP_MAX_BITS)
    ) dut (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(in_valid),
        .o_ready(in_ready),
        .i_data (in_data),
        .o_valid(out_valid),
        .i_ready(out_ready),
        .o_data (out_data),
        .o_count(count)
    );

    assign corrected = 1'b0;
    assign uncorrectable = 1'b0;
  end

  // no word is flipped here, so no flag may rise
  always @(posedge i_clk) begin
    if (i_rst_n && out_valid && (corrected || uncorrectable)) begin
      o_errors++;
      $display("fifo %0dx%0d: ECC flag on an unflipped word", WIDTH, DEPTH);
    end
  end

  function automatic int unsigned next_rand(ref int unsigned s);
    s ^= s << 13;
    s ^= s >> 17;
    s ^= s << 5;
    return s;
  endfunction

  initial begin
    rng = SEED;
    o_errors = 0;
    o_popped = 0;
    phase = 0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
  end

  // the push and pop rates move through phases so that the fifo also fills and drains
  always @(negedge i_clk) begin
    int unsigned push_rate;
    int unsigned pop_rate;
    phase++;
    case ((phase / 200) % 4)
      0: begin
        push_rate = 3;
        pop_rate  = 1;
      end
      1: begin
        push_rate = 1;
        pop_rate  = 3;
      end
      2: begin
        push_rate = 4;
        pop_rate  = 4;
      end
      default: begin
        push_rate = 2;
        pop_rate  = 2;
      end
    endcase
    in_valid  <= i_run && (next_rand(rng) % 4 < push_rate);
    out_ready <= (next_rand(rng) % 4 < pop_rate);
    in_data   <= WIDTH'(next_rand(rng));
  end

  // the output is empty from the first edge in reset on
  logic reset_edge_seen = 1'b0;

  always @(posedge i_clk) begin
    reset_edge_seen <= !i_rst_n;
    if (!i_rst_n) begin
      model.delete();
      if (reset_edge_seen && out_valid !== 1'b0) begin
        $display("fifo %0dx%0d: valid in reset", WIDTH, DEPTH);
        o_errors++;
      end
    end else begin
      if (count !== COUNT_W'(model.size()) || in_ready !== (model.size() < DEPTH)) begin
        if (o_errors < 5)
          $display(
              "fifo %0dx%0d: count %0d ready %b, model %0d",
              WIDTH,
              DEPTH,
              count,
              in_ready,
              model.size()
          );
        o_errors++;
      end
      if (out_valid !== (model.size() != 0)) begin
        if (o_errors < 5)
          $display(
              "%0t fifo %0dx%0d: valid %b, model %0d", $time, WIDTH, DEPTH, out_valid, model.size()
          );
        o_errors++;
      end
      if (out_valid && out_ready) begin
        if (model.size() == 0 || out_data !== model[0]) begin
          if (o_errors < 5) $display("fifo %0dx%0d: data %h", WIDTH, DEPTH, out_data);
          o_errors++;
        end
        if (model.size() != 0) void'(model.pop_front());
        o_popped++;
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
      end
    end
  end

endmodule

// Words held in the RAM get one and two flipped bits in their stored form. The head word must
// come out corrected with its flag, or flagged uncorrectable, and every other word clean.
module fifo_fault (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_start,
    output int   o_errors,
    output bit   o_done
);

  localparam int unsigned WIDTH = 12;
  localparam int unsigned DEPTH = 7;

  logic             in_valid;
  logic             in_ready;
  logic [WIDTH-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [WIDTH-1:0] out_data;
  logic             corrected;
  logic             uncorrectable;
  logic [      2:0] count;

  cel_fifo_ecc #(
      .WIDTH        (WIDTH),
      .DEPTH        (DEPTH),
      .FLOP_MAX_BITS(0)
  ) dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_valid        (in_valid),
      .o_ready        (in_ready),
      .i_data         (in_data),
      .o_valid        (out_valid),
      .i_ready        (out_ready),
      .o_data         (out_data),
      .o_corrected    (corrected),
      .o_uncorrectable(uncorrectable),
      .o_count        (count)
  );

  initial begin
    int flips[DEPTH];
    o_errors = 0;
    o_done = 0;
    in_valid = 1'b0;
    out_ready = 1'b0;
    in_data = '0;
    wait (i_start);
    @(posedge i_clk);
    // the first two words go to the output registers, the rest to RAM addresses 0 to 4
    for (int w = 0; w < DEPTH; w++) begin
      in_valid <= 1'b1;
      in_data  <= WIDTH'(12'h5a0 + w);
      @(posedge i_clk);
    end
    in_valid <= 1'b0;
    @(posedge i_clk);
    @(negedge i_clk);
    flips = '{0, 0, 0, 1, 2, 0, 1};
    for (int w = 2; w < DEPTH; w++) begin
      for (int b = 0; b < flips[w]; b++) begin
        dut.g_ram.u_ram.u_ram.g_flops.mem_r[w-2][3+b] = !dut.g_ram.u_ram.u_ram.g_flops.mem_r[w-2][3+b];
      end
    end
    for (int w = 0; w < DEPTH; w++) begin
      @(negedge i_clk);
      while (!out_valid) @(negedge i_clk);
      if ((flips[w] < 2 && out_data != WIDTH'(12'h5a0 + w)) || corrected != (flips[w] == 1) ||
          uncorrectable != (flips[w] == 2)) begin
        o_errors++;
        $display("fifo fault: word %0d with %0d flips read %h, flags %b %b", w, flips[w], out_data,
                 corrected, uncorrectable);
      end
      out_ready = 1'b1;
      @(posedge i_clk);
      #1 out_ready = 1'b0;
    end
    o_done = 1;
  end

endmodule

module tb_fifo;

  localparam int unsigned NUM_CHECKS = 8;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic run = 1'b0;
  int errors[NUM_CHECKS];
  int popped[NUM_CHECKS];

  always #5 i_clk = ~i_clk;

  fifo_check #(
      .WIDTH(8),
      .DEPTH(2),
      .SEED (3),
      .FLAGS(1'b0)
  ) u_flop2 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_run(run),
      .o_errors(errors[0]),
      .o_popped(popped[0])
  );
  fifo_check #(
      .WIDTH(9),
      .DEPTH(3),
      .SEED (5)
  ) u_flop3 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_run(run),
      .o_errors(errors[1]),
      .o_popped(popped[1])
  );
  fifo_check #(
      .WIDTH(16),
      .DEPTH(17),
      .SEED (7)
  ) u_flop17 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_run(run),
      .o_errors(errors[2]),
      .o_popped(popped[2])
  );
  fifo_check #(
      .WIDTH(8),
      .DEPTH(2),
      .FLOP_MAX_BITS(0),
      .SEED(11)
  ) u_ram2 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_run(run),
      .o_errors(errors[3]),
      .o_popped(popped[3])
  );
  fifo_check #(
      .WIDTH(8),
      .DEPTH(3),
      .FLOP_MAX_BITS(0),
      .SEED(13),
      .FLAGS(1'b0)
  ) u_ram3 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_run(run),
      .o_errors(errors[4]),
      .o_popped(popped[4])
  );
  fifo_check #(
      .WIDTH(12),
      .DEPTH(7),
      .FLOP_MAX_BITS(0),
      .SEED(17)
  ) u_ram7 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_run(run),
      .o_errors(errors[5]),
      .o_popped(popped[5])
  );
  fifo_check #(
      .WIDTH(32),
      .DEPTH(160),
      .SEED (19)
  ) u_ram160 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_run(run),
      .o_errors(errors[6]),
      .o_popped(popped[6])
  );
  fifo_check #(
      .WIDTH(5),
      .DEPTH(64),
      .FLOP_MAX_BITS(320),
      .SEED(23)
  ) u_flop64 (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_run(run),
      .o_errors(errors[7]),
      .o_popped(popped[7])
  );

  int   fault_errors;
  bit   fault_done;
  logic fault_start = 1'b0;

  fifo_fault u_fault (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (fault_start),
      .o_errors(fault_errors),
      .o_done  (fault_done)
  );

  initial begin
    int total;
    // reset in the middle of traffic, then traffic again
    repeat (3) @(posedge i_clk);
    i_rst_n = 1'b1;
    run = 1'b1;
    repeat (3000) @(posedge i_clk);
    i_rst_n = 1'b0;
    repeat (2) @(posedge i_clk);
    i_rst_n = 1'b1;
    repeat (3000) @(posedge i_clk);
    run = 1'b0;
    fault_start = 1'b1;
    repeat (400) @(posedge i_clk);
    if (!fault_done) begin
      $display("FAIL: fifo: the fault case did not finish");
      $fatal(1);
    end
    total = fault_errors;
    for (int i = 0; i < NUM_CHECKS; i++) begin
      total += errors[i];
      if (popped[i] < 1000) begin
        $display("FAIL: fifo: check %0d popped only %0d", i, popped[i]);
        $fatal(1);
      end
    end
    if (total != 0) begin
      $display("FAIL: fifo: %0d errors", total);
      $fatal(1);
    end
    $display("PASS: fifo");
    $finish;
  end

endmodule
