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
  localparam int unsigned LATENCY = 2;
  localparam longint unsigned NEVER = 64'hFFFF_FFFF_FFFF_FFFF;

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

  // Message m is expected on o_crc from cycle ready[m] to cycle expires[m], counted in rising
  // edges. ready is LATENCY cycles after the cycle of its last data beat, or of its init when it
  // has no data, and expires is the cycle before the next message's init takes effect.
  longint unsigned cycle = 0;
  logic [31:0] expected[MESSAGES+1];
  longint unsigned ready[MESSAGES+1];
  longint unsigned expires[MESSAGES+1];
  int unsigned seen[MESSAGES+1];
  int unsigned recorded;
  int unsigned current;
  longint unsigned last_taken;

  always @(posedge i_clk) cycle <= cycle + 1;

  // sampled at the falling edge, half a cycle clear of the flops
  always @(negedge i_clk) begin
    while (current + 1 < recorded && cycle >= ready[current+1]) current++;
    if (current < recorded && cycle >= ready[current] && cycle <= expires[current]) begin
      seen[current]++;
      if (crc !== expected[current]) begin
        if (o_errors < 5)
          $display("crc32c W%0d message %0d: %h, expected %h", W, current, crc, expected[current]);
        o_errors++;
      end
    end
  end

  // one beat, driven at the falling edge and taken at the next rising edge
  task automatic beat(bit beat_init, bit beat_valid, int unsigned take,
                      const ref byte unsigned message[$], input int unsigned position);
    data = '0;
    for (int unsigned i = 0; i < BYTES; i++) begin
      // bytes past the count carry garbage
      data[8*i+:8] = (i < take) ? message[position+i] : 8'(next_rand(rng));
    end
    init  = beat_init;
    valid = beat_valid;
    if (beat_init || (beat_valid && take != 0)) last_taken = cycle;
    bytes = beat_valid ? BYTES_W'(take) : BYTES_W'(next_rand(rng) % (BYTES + 1));
    @(negedge i_clk);
    init  = 1'b0;
    valid = 1'b0;
  endtask

  task automatic idle();
    int unsigned draw;
    draw = next_rand(rng);
    while ((draw % 4) == 0) begin
      // empty beats and idle cycles between beats
      if ((next_rand(rng) % 2) == 0) begin
        data  = W'({W / 32{next_rand(rng)}});
        bytes = '0;
        valid = 1'b1;
      end
      @(negedge i_clk);
      valid = 1'b0;
      draw  = next_rand(rng);
    end
  endtask

  // Whole beats and then one short beat for the rest. With record cleared the message is dropped
  // before its end and the next init restarts the crc.
  task automatic send(byte unsigned message[$], bit record);
    int unsigned position;
    int unsigned mode;
    bit pending_init;
    position = 0;
    pending_init = 1'b1;

    if (recorded > 0 && expires[recorded-1] == NEVER) expires[recorded-1] = cycle + LATENCY - 1;

    // init alone, with an empty beat, or with the first data beat
    mode = next_rand(rng) % 3;
    if (mode != 2 || message.size() == 0) begin
      beat(1'b1, mode == 1, 0, message, 0);
      pending_init = 1'b0;
      if (message.size() != 0) idle();
    end

    while (position < message.size()) begin
      int unsigned take;
      take = message.size() - position;
      if (take > BYTES) take = BYTES;
      beat(pending_init, 1'b1, take, message, position);
      pending_init = 1'b0;
      position += take;
      if (position < message.size()) idle();
    end

    if (record) begin
      expected[recorded] = reference(message);
      ready[recorded] = last_taken + LATENCY;
      expires[recorded] = NEVER;
      seen[recorded] = 0;
      recorded++;
    end

    // the next message follows at once in a third of the cases
    if (!record || (next_rand(rng) % 3) != 0) idle();
  endtask

  task automatic random_message(int unsigned m, output byte unsigned message[$]);
    int unsigned length;
    case (m % 6)
      0: length = next_rand(rng) % 8;
      1: length = BYTES * (1 + next_rand(rng) % 8);
      default: length = next_rand(rng) % 300;
    endcase
    message = {};
    for (int unsigned i = 0; i < length; i++) message.push_back(8'(next_rand(rng)));
  endtask

  initial begin
    byte unsigned message[$];
    rng = SEED;
    recorded = 0;
    current = 0;
    o_errors = 0;
    o_done = 1'b0;
    init = 1'b0;
    valid = 1'b0;
    data = '0;
    bytes = '0;
    wait (i_start);
    @(negedge i_clk);

    // check value
    message = {};
    for (int i = 0; i < 9; i++) message.push_back(8'(8'h31 + i));
    if (reference(message) != 32'hE306_9283) begin
      $display("crc32c: reference model check value %h", reference(message));
      o_errors++;
    end
    send(message, 1'b1);

    // random lengths, back to back or apart, some dropped before their end
    for (int unsigned m = 1; m < MESSAGES; m++) begin
      random_message(m, message);
      if ((next_rand(rng) % 8) == 0 && message.size() > BYTES) begin
        message = message[0:BYTES*(message.size()/BYTES)-1];
        send(message, 1'b0);
        random_message(m, message);
      end
      send(message, 1'b1);
    end
    expires[recorded-1] = cycle + 4;
    repeat (LATENCY + 4) @(negedge i_clk);

    foreach (seen[m]) begin
      if (m < recorded && seen[m] == 0) begin
        $display("crc32c W%0d: message %0d never checked", W, m);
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
