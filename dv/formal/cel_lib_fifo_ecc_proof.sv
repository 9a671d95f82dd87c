module cel_lib_fifo_ecc_proof #(
    parameter  int unsigned WIDTH   = 8,
    localparam int unsigned DEPTH   = 4,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic i_clk,
    output logic o_ok
);

  typedef struct packed {
    logic [1:0]       flips;
    logic [WIDTH-1:0] data;
  } entry_t;

  // left undriven, so that the proof takes them as free inputs
  logic               valid;
  logic [  WIDTH-1:0] data;
  logic               ready;

  logic               started_r = 1'b0;
  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic               corrected;
  logic               uncorrectable;
  logic [COUNT_W-1:0] count;
  logic               push;
  logic               pop;
  logic [        1:0] push_flips;
  entry_t             queue_r   [DEPTH] = '{default: '0};
  logic [COUNT_W-1:0] queued_r = '0;
  entry_t             head;
  logic               head_ok;

  // reset in the first cycle
  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // held in the RAM at any size
  cel_fifo_ecc #(
      .WIDTH        (WIDTH),
      .DEPTH        (DEPTH),
      .FLOP_MAX_BITS(0)
  ) u_fifo (
      .i_clk          (i_clk),
      .i_rst_n        (started_r),
      .i_valid        (valid),
      .o_ready        (in_ready),
      .i_data         (data),
      .o_valid        (out_valid),
      .i_ready        (ready),
      .o_data         (out_data),
      .o_corrected    (corrected),
      .o_uncorrectable(uncorrectable),
      .o_count        (count)
  );

  assign push = valid && in_ready;
  assign pop  = out_valid && ready;

  // flips that the RAM model placed in a word written now, none when the word bypasses it
  assign push_flips = u_fifo.g_ram.ram_we ? 2'($countones(u_fifo.g_ram.u_ram.u_ram.flips)) : 2'd0;

  // reference queue in push order
  always_ff @(posedge i_clk) begin
    if (!started_r) begin
      queued_r <= '0;
    end else begin
      if (pop) begin
        for (int unsigned i = 0; i + 1 < DEPTH; i++) begin
          queue_r[i] <= queue_r[i+1];
        end
      end
      if (push) begin
        queue_r[32'(queued_r)-32'(pop)] <= '{flips: push_flips, data: data};
      end
      queued_r <= queued_r + COUNT_W'(push) - COUNT_W'(pop);
    end
  end

  assign head = queue_r[0];

  // the head carries its word and the flags of the flips placed in it
  always_comb begin
    case (head.flips)
      2'd0: head_ok = (out_data == head.data) && !corrected && !uncorrectable;
      2'd1: head_ok = (out_data == head.data) && corrected && !uncorrectable;
      default: head_ok = uncorrectable && !corrected;
    endcase
  end

  assign o_ok = !started_r || ((out_valid == (queued_r != '0)) && (count == queued_r)
      && (!out_valid || head_ok));

endmodule
