module crc32c_check #(
    parameter int unsigned W = 64,
    parameter int unsigned SEED = 1,
    parameter int unsigned MESSAGES = 200
) (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_start,
    output logic o_done,
    output int   o_errors
);

  localparam int unsigned BYTES = W / 8;
  localparam int unsigned BYTES_W = $clog2(BYTES + 1);

  logic               init;
  logic               valid;
  logic [      W-1:0] data;
  logic [BYTES_W-1:0] bytes;
  logic [       31:0] crc;

  cel_crc32c #(
      .W(W)
  ) dut (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_init (init),
      .i_valid(valid),
      .i_data (data),
      .i_bytes(bytes),
      .o_crc  (crc)
  );

  // bit by bit, reflected, from the definition
  function automatic logic [31:0] reference(byte unsigned message[$]);
    logic [31:0] state;
    state = 32'hFFFF_FFFF;
    foreach (message[i]) begin
      for (int b = 0; b < 8; b++) begin
        logic feedback;
        feedback = state[0] ^ message[i][b];
        state = state >> 1;
        if (feedback) state ^= 32'h82F6_3B78;
      end
    end
    return ~state;
  endfunction

  int unsigned rng;

  function automatic int unsigned next_rand(ref int unsigned state);
    state ^= state << 13;
    state ^= state >> 17;
    state ^= state << 5;
    return state;
  endfunction

  task automatic send(byte unsigned message[$], bit random_split);
    int unsigned position;
    bit first;
    position = 0;
    first = 1'b1;
    // init alone, or with the first beat
    if ((next_rand(rng) % 2) == 0) begin
      @(negedge i_clk);
      init  = 1'b1;
      valid = 1'b0;
      @(negedge i_clk);
      init  = 1'b0;
      first = 1'b0;
    end else begin
      @(negedge i_clk);
    end
    while (position < message.size() || first) begin
      int unsigned take;
      int unsigned left;
      left = message.size() - position;
      if (random_split) begin
        take = next_rand(rng) % (BYTES + 1);
      end else begin
        take = BYTES;
      end
      if (take > left) take = left;
      data = '0;
      for (int unsigned i = 0; i < BYTES; i++) begin
        // bytes past the count carry garbage
        data[8*i+:8] = (i < take) ? message[position+i] : 8'(next_rand(rng));
      end
      bytes = BYTES_W'(take);
      valid = 1'b1;
      init  = first;
      first = 1'b0;
      position += take;
      @(negedge i_clk);
      valid = 1'b0;
      init  = 1'b0;
      // idle cycles between beats
      while ((next_rand(rng) % 4) == 0) @(negedge i_clk);
    end
  endtask

  initial begin
    byte unsigned message[$];
    logic [31:0] expected;
    rng = SEED;
    o_errors = 0;
    o_done = 1'b0;
    init = 1'b0;
    valid = 1'b0;
    data = '0;
    bytes = '0;
    wait (i_start);

    // check value
    message = {};
    for (int i = 0; i < 9; i++) message.push_back(8'(8'h31 + i));
    if (reference(message) != 32'hE306_9283) begin
      $display("crc32c: reference model check value %h", reference(message));
      o_errors++;
    end
    send(message, 1'b0);
    @(posedge i_clk);
    if (crc != 32'hE306_9283) begin
      $display("crc32c W%0d: check value %h", W, crc);
      o_errors++;
    end

    // random lengths, random beat splits
    for (int m = 0; m < MESSAGES; m++) begin
      int unsigned length;
      length  = (m % 5 == 0) ? (next_rand(rng) % 8) : (next_rand(rng) % 300);
      message = {};
      for (int unsigned i = 0; i < length; i++) message.push_back(8'(next_rand(rng)));
      expected = reference(message);
      send(message, m % 3 != 0);
      @(posedge i_clk);
      if (crc != expected) begin
        if (o_errors < 5)
          $display("crc32c W%0d: length %0d got %h expected %h", W, length, crc, expected);
        o_errors++;
      end
    end
    o_done = 1'b1;
  end

endmodule

module tb_crc32c;

  logic i_clk = 1'b0;
  logic i_rst_n = 1'b0;
  logic start = 1'b0;
  logic [2:0] done;
  int errors[3];

  always #5 i_clk = ~i_clk;

  crc32c_check #(
      .W   (64),
      .SEED(3)
  ) u_w64 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (start),
      .o_done  (done[0]),
      .o_errors(errors[0])
  );

  crc32c_check #(
      .W   (128),
      .SEED(5)
  ) u_w128 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (start),
      .o_done  (done[1]),
      .o_errors(errors[1])
  );

  crc32c_check #(
      .W   (256),
      .SEED(7)
  ) u_w256 (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_start (start),
      .o_done  (done[2]),
      .o_errors(errors[2])
  );

  initial begin
    repeat (3) @(posedge i_clk);
    i_rst_n = 1'b1;
    start   = 1'b1;
    fork
      wait (&done);
      begin
        repeat (200000) @(posedge i_clk);
        $display("FAIL: crc32c: timeout");
        $fatal(1);
      end
    join_any
    if (errors[0] + errors[1] + errors[2] != 0) begin
      $display("FAIL: crc32c: %0d mismatches", errors[0] + errors[1] + errors[2]);
      $fatal(1);
    end
    $display("PASS: crc32c");
    $finish;
  end

endmodule
