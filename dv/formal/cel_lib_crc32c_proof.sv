module cel_lib_crc32c_proof #(
    parameter  int unsigned W       = 256,
    localparam int unsigned BYTES   = W / 8,
    localparam int unsigned BYTES_W = $clog2(BYTES + 1),
    localparam int unsigned VEC_W   = 32 + W
) (
    input  logic i_clk,
    output logic o_ok
);

  localparam logic [31:0] POLY_REFLECTED = 32'h82F6_3B78;

  typedef logic [31:0][VEC_W-1:0] rows_t;

  // bit-serial definition, least significant bit first
  function automatic logic [31:0] serial(logic [31:0] state, logic [W-1:0] data);
    for (int unsigned b = 0; b < W; b++) begin
      state = (state >> 1) ^ ((state[0] ^ data[b]) ? POLY_REFLECTED : 32'h0);
    end
    return state;
  endfunction

  // The serial update is linear in state and data, so it is run once on each unit vector while
  // the harness is elaborated, giving the rows of its matrix. Expanding the serial loop on free
  // inputs instead gives an XOR miter that SAT does not close within the time-out.
  function automatic rows_t serial_rows();
    rows_t rows;
    for (int unsigned v = 0; v < VEC_W; v++) begin
      logic [VEC_W-1:0] unit_vector;
      logic [     31:0] column;
      unit_vector = '0;
      unit_vector[v] = 1'b1;
      column = serial(unit_vector[31:0], unit_vector[VEC_W-1:32]);
      for (int unsigned i = 0; i < 32; i++) begin
        rows[i][v] = column[i];
      end
    end
    return rows;
  endfunction

  localparam rows_t ROWS = serial_rows();

  // left undriven, so that the proof takes them as free inputs
  logic               init;
  logic               valid;
  logic [      W-1:0] data;
  logic [BYTES_W-1:0] bytes;
  logic [       31:0] crc;
  logic [      W-1:0] data_masked;
  logic [       31:0] state;
  logic [       31:0] expected;
  logic               vector_ok;
  logic               update_ok;

  cel_crc32c #(
      .W(W)
  ) u_crc (
      .i_clk  (i_clk),
      .i_rst_n(1'b1),
      .i_init (init),
      .i_valid(valid),
      .i_data (data),
      .i_bytes(bytes),
      .o_crc  (crc)
  );

  // the beat's bytes past the count are zero, and a beat on init starts from all ones
  always_comb begin
    for (int unsigned b = 0; b < W; b++) begin
      data_masked[b] = data[b] && (b / 8 < 32'(bytes));
    end
  end

  assign state = init ? 32'hFFFF_FFFF : u_crc.sum_r;
  assign vector_ok = (u_crc.vector == {data_masked, state});

  // word update from every state, a short beat padded with zeros
  for (genvar i = 0; i < 32; i++) begin : g_expected
    assign expected[i] = ^(ROWS[i] & u_crc.vector);
  end

  assign update_ok = (u_crc.sum_nxt == expected);

  assign o_ok = !(valid && 32'(bytes) <= BYTES) || (vector_ok && update_ok);

endmodule
